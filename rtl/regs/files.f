rtl/regs/bs_regs_pkg.sv
rtl/regs/bs_regs_stats.sv
rtl/regs/bs_regs_stream.sv
rtl/regs/bs_regs.sv
