rtl/regs/bs_regs.sv
