rtl/alloc/dcf_alloc_merge.sv
rtl/alloc/dcf_sb_opener.sv
rtl/alloc/dcf_slot_table.sv
rtl/alloc/dcf_stream.sv
rtl/alloc/dcf_holding.sv
rtl/alloc/dcf_write_alloc.sv
