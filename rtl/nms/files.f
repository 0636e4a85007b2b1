rtl/nms/bs_nms.sv
