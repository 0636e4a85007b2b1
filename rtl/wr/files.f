rtl/wr/bs_wr_fifo.sv
rtl/wr/bs_wr_ring.sv
rtl/wr/bs_wr_wch.sv
rtl/wr/bs_wr.sv
