rtl/regs/bs_regs_sva.sv
