rtl/det/bs_det.sv
