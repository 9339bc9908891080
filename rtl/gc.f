rtl/gc/dcf_victim_tables_pkg.sv
rtl/gc/dcf_victim_pkg.sv
rtl/gc/dcf_victim_lists.sv
rtl/gc/dcf_victim_select.sv
