rtl/wr/bs_wr.sv
