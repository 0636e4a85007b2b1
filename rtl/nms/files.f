rtl/nms/bs_nms_pkg.sv
rtl/nms/bs_nms_rows.sv
rtl/nms/bs_nms_fifo.sv
rtl/nms/bs_nms_solve_cof.sv
rtl/nms/bs_nms_solve_quot.sv
rtl/nms/bs_nms_solve.sv
rtl/nms/bs_nms.sv
