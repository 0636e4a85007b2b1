// Test plan cover points of the record writer
module bs_cov_wr (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic aw_second
);

  // Second burst of a record split at a 4 KB boundary
  cp_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n) awvalid && awready && aw_second);

endmodule

bind bs_wr bs_cov_wr u_cov_wr (
    .clk(clk),
    .rst_n(rst_n),
    .awvalid(awvalid),
    .awready(awready),
    .aw_second(aw_second)
);
