rtl/det/bs_det_sva.sv
rtl/det/bs_det_read_sva.sv
