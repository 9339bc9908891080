rtl/journal/dcf_checkpoint_die.sv
rtl/journal/dcf_checkpoint_dram.sv
rtl/journal/dcf_checkpoint.sv
