rtl/norm/bs_norm.sv
