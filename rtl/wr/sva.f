rtl/wr/bs_wr_fifo_sva.sv
rtl/wr/bs_wr_sva.sv
