rtl/mount/dcf_format.sv
