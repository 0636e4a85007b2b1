// Test plan cover point of the matcher's best stage
module bs_cov_match_best
  import bs_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    in_cand,
    input logic                    has_best,
    input logic [MATCH_DIST_W-1:0] in_dist,
    input logic [MATCH_DIST_W-1:0] best
);

  // A candidate at the distance of the best so far, which stays best
  cp_match_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_cand && has_best && in_dist == best);

endmodule

bind bs_match_best bs_cov_match_best u_cov_match_best (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .in_cand (in_cand),
    .has_best(has_best),
    .in_dist (in_dist),
    .best    (best)
);
