// Test plan cover point of the matcher's walker
module bs_cov_match_walk (
    input logic clk,
    input logic rst_n,
    input logic ctx_valid,
    input logic ctx_capped
);

  // A walk that ends with entries left in its buckets
  cp_match_capped :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_valid && ctx_capped);

endmodule

bind bs_match_walk bs_cov_match_walk u_cov_match_walk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_valid (ctx_valid),
    .ctx_capped(ctx_capped)
);
