// Test plan cover points of the record writer
module bs_cov_wr (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic aw_second,
    input logic entry_drop_full,
    input logic entry_drop_window,
    input logic entry_fail
);

  // Second burst of a record split at a 4 KB boundary
  cp_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && awready && aw_second);

  // Match entries dropped by a full match ring or the window, and an error response
  cp_match_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) entry_drop_full);

  cp_match_window :
  cover property (@(posedge clk) disable iff (!rst_n) entry_drop_window);

  cp_match_bus_error :
  cover property (@(posedge clk) disable iff (!rst_n) entry_fail);

endmodule

bind bs_wr bs_cov_wr u_cov_wr (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(awvalid),
    .awready(awready),
    .aw_second(aw_second),
    .entry_drop_full(|entry_drop_full),
    .entry_drop_window(|entry_drop_window),
    .entry_fail(|entry_fail)
);
