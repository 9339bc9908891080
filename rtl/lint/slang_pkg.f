// A package is also checked on its own, where no module is the top.
-Wno-missing-top
