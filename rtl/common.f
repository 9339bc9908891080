rtl/common/dcf_secded_pkg.sv
rtl/common/dcf_secded_enc.sv
rtl/common/dcf_secded_dec.sv
rtl/common/dcf_ram_sp.sv
rtl/common/dcf_ram_1r1w.sv
rtl/common/dcf_fifo.sv
rtl/common/dcf_ram_fifo.sv
rtl/common/dcf_rr_arb.sv
