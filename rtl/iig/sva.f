rtl/iig/bs_iig_sva.sv
