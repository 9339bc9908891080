rtl/frontend/dcf_frontend_pkg.sv
rtl/frontend/dcf_cmd_table.sv
rtl/frontend/dcf_cmd_conflict.sv
rtl/frontend/dcf_read_tracker.sv
rtl/frontend/dcf_cmd_frontend.sv
