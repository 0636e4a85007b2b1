// Checks on the maxima search: at most one maximum per octave and beat.
module bs_nms_rows_sva #(
    parameter int DET_LANES = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [DET_LANES-1:0][1:0] peak1,
    input logic [          1:0]      peak2
);

  // Neighbouring centres exclude each other as maxima
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(peak1));
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(peak2));

endmodule

bind bs_nms_rows bs_nms_rows_sva #(
    .DET_LANES(DET_LANES)
) u_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .peak1(peak1),
    .peak2(peak2)
);
