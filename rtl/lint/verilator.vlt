`verilator_config

// A package serves many modules, and a lint run with one of them as top leaves some constants unused.
lint_off -rule UNUSEDPARAM -file "*/*_pkg.sv"
