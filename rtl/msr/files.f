rtl/msr/bs_msr_pkg.sv
rtl/msr/bs_msr_rd.sv
rtl/msr/bs_msr_ring.sv
rtl/msr/bs_msr_haar.sv
rtl/msr/bs_msr_hold.sv
rtl/msr/bs_msr_frames.sv
rtl/msr/bs_msr_haar_end.sv
rtl/msr/bs_msr_scale.sv
rtl/msr/bs_msr.sv
