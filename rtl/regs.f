rtl/regs/dcf_regs_counters.sv
rtl/regs/dcf_regs_irq.sv
rtl/regs/dcf_apb_regs.sv
