rtl/norm/bs_norm_tab_pkg.sv
rtl/norm/bs_norm.sv
