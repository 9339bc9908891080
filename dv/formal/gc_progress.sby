[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dcf_pkg.sv dcf_secded_pkg.sv dcf_secded_enc.sv dcf_secded_dec.sv dcf_ram_sp.sv dcf_ram_1r1w.sv dcf_fifo.sv dcf_rr_arb.sv dcf_victim_tables_pkg.sv dcf_victim_pkg.sv dcf_victim_lists.sv dcf_victim_select.sv dcf_gc_pkg.sv dcf_gc_walk.sv dcf_gc_move.sv dcf_gc_engine.sv dcf_gc_progress_formal.sv --top dcf_gc_progress_formal
prep -top dcf_gc_progress_formal

[files]
rtl/dcf_pkg.sv
rtl/common/dcf_secded_pkg.sv
rtl/common/dcf_secded_enc.sv
rtl/common/dcf_secded_dec.sv
rtl/common/dcf_ram_sp.sv
rtl/common/dcf_ram_1r1w.sv
rtl/common/dcf_fifo.sv
rtl/common/dcf_rr_arb.sv
rtl/gc/dcf_victim_tables_pkg.sv
rtl/gc/dcf_victim_pkg.sv
rtl/gc/dcf_victim_lists.sv
rtl/gc/dcf_victim_select.sv
rtl/gc/dcf_gc_pkg.sv
rtl/gc/dcf_gc_walk.sv
rtl/gc/dcf_gc_move.sv
rtl/gc/dcf_gc_engine.sv
dv/formal/dcf_gc_progress_formal.sv
