rtl/wr/bs_wr_pkg.sv
rtl/wr/bs_wr_fifo.sv
rtl/wr/bs_wr_ring.sv
rtl/wr/bs_wr_wch.sv
rtl/wr/bs_wr_slots.sv
rtl/wr/bs_wr_arb.sv
rtl/wr/bs_wr_resp.sv
rtl/wr/bs_wr_entry.sv
rtl/wr/bs_wr_tap.sv
rtl/wr/bs_wr.sv
