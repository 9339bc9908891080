`verilator_config
// The testbench drives and reads the shell's ports only. With the block's own signals private, the
// simulator keeps their combinational logic out of the input region that it evaluates on every call.
public_flat_rw -module "dcf_tb_top" -var "*"
