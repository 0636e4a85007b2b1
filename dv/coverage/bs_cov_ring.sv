// Test plan cover points of one output ring
module bs_cov_ring
  import bs_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  commit,
    input logic                  switching,
    input logic                  ring_moved,
    input logic [RING_IDX_W-1:0] ring_size,
    input logic [RING_IDX_W-1:0] prod_slot,
    input logic                  full_evt,
    input logic                  cons_wr,
    input logic [   EPOCH_W-1:0] cons_wr_epoch,
    input logic [   EPOCH_W-1:0] ring_epoch_next
);

  // The producer slot steps from N - 1 back to 0
  cp_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit && !switching && ring_size != '0 && ({1'b0, prod_slot} + 1'b1 == {1'b0, ring_size}));

  cp_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) full_evt);

  cp_stale_epoch :
  cover property (@(posedge clk) disable iff (!rst_n) cons_wr && cons_wr_epoch != ring_epoch_next);

  // The first arm after reset also moves the ring, so a move counts only from a used ring
  cp_ring_moved :
  cover property (@(posedge clk) disable iff (!rst_n) ring_moved && ring_size != '0);

  cp_ring_kept :
  cover property (@(posedge clk) disable iff (!rst_n) switching && !ring_moved);

endmodule

bind bs_wr_ring bs_cov_ring u_cov_ring (
    .clk(clk),
    .rst_n(rst_n),
    .commit(commit),
    .switching(switching),
    .ring_moved(ring_moved),
    .ring_size(ring_size),
    .prod_slot(prod_slot),
    .full_evt(full_evt),
    .cons_wr(cons_wr),
    .cons_wr_epoch(cons_wr_epoch),
    .ring_epoch_next(ring_epoch_next)
);
