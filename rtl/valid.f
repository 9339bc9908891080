rtl/valid/dcf_free_pool.sv
rtl/valid/dcf_sb_state.sv
rtl/valid/dcf_bitmap_buffer.sv
rtl/valid/dcf_valid_tracker.sv
rtl/valid/dcf_erase_gate.sv
