`verilator_config

// A package serves many modules, and a lint run with one of them as top leaves some constants unused.
lint_off -rule UNUSEDPARAM -file "*/*_pkg.sv"

// The RAM models' reset check starts disarmed, as a simulation-only checker flop with no reset of its own.
lint_off -rule PROCASSINIT -file "*/common/dcf_ram_*.sv" -match "*check_armed_r*"
