rtl/det/bs_det_pkg.sv
rtl/det/bs_det_norm.sv
rtl/det/bs_det_filter.sv
rtl/det/bs_det_sched.sv
rtl/det/bs_det_read.sv
rtl/det/bs_det.sv
