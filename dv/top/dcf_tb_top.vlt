`verilator_config
// The testbench drives and reads the shell's ports, and the map error cases write the RAM models'
// arrays to inject bit errors. With the block's other signals private, the simulator keeps their
// combinational logic out of the input region that it evaluates on every call.
public_flat_rw -module "dcf_tb_top" -var "*"
public_flat_rw -module "dcf_ram_sp" -var "mem"
public_flat_rw -module "dcf_ram_1r1w" -var "mem"
