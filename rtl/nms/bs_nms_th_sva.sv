// Checks on the threshold wait of the suppression stage.
module bs_nms_th_sva (
    input logic clk,
    input logic rst_n,
    input logic th_wait,
    input logic head_valid
);

  // Nothing enters the solve while the queue waits for a threshold update, including the
  // two entries that were already read when the end token came out
  assert property (@(posedge clk) disable iff (!rst_n) th_wait |-> !head_valid);

endmodule

bind bs_nms bs_nms_th_sva u_th_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .th_wait   (th_wait),
    .head_valid(head_valid)
);
