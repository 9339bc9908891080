rtl/gc/dcf_victim_tables_pkg.sv
rtl/gc/dcf_victim_pkg.sv
rtl/gc/dcf_victim_lists.sv
rtl/gc/dcf_victim_select.sv
rtl/gc/dcf_gc_pkg.sv
rtl/gc/dcf_gc_walk.sv
rtl/gc/dcf_gc_move.sv
rtl/gc/dcf_gc_engine.sv
