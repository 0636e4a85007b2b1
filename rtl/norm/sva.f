rtl/norm/bs_norm_sva.sv
rtl/norm/bs_norm_bind.sv
