rtl/port/dcf_dram_port.sv
rtl/port/dcf_die_port.sv
