-Weverything
-Werror

// Each module of a file list is linted as top in turn, so the others are unused there.
-Wno-unused-def

// A package serves many modules, and one build uses only part of it.
-Wno-unused-package-parameter
-Wno-unused-package-typedef
-Wno-unused-package-subroutine

// Width casts in parameterized code match the type only for some parameter values.
-Wno-useless-cast

// The top level leaves open the outputs of units whose consumers are not built yet.
-Wno-empty-output-connection
