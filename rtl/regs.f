rtl/regs/dcf_apb_regs.sv
