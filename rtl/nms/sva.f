rtl/nms/bs_nms_sva.sv
rtl/nms/bs_nms_rows_sva.sv
rtl/nms/bs_nms_solve_sva.sv
rtl/nms/bs_nms_th_sva.sv
