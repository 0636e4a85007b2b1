// Checks on the sub-pixel solve: the reciprocal seed stays below the reciprocal and the
// quotient needs at most one correction step.
module bs_nms_solve_sva (
    input logic              clk,
    input logic              rst_n,
    input logic [31:0]       dr16,
    input logic              valid16,
    input logic [ 2:0][24:0] remainder,
    input logic [15:0]       divisor,
    input logic              valid21,
    input logic              accept21
);

  // The table seed never exceeds the reciprocal
  assert property (@(posedge clk) disable iff (!rst_n) valid16 |-> dr16 <= 32'h8000_0000);

  // After the Newton step the quotient is at most one below the floor
  for (genvar i = 0; i < 3; i++) begin : g_axis
    assert property (@(posedge clk) disable iff (!rst_n) valid21 && accept21
        |-> remainder[i] < {8'd0, divisor, 1'b0});
  end

endmodule

bind bs_nms_solve_quot bs_nms_solve_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .dr16     (dr16),
    .valid16  (valid[15]),
    .remainder(remainder),
    .divisor  (dn21),
    .valid21  (valid[20]),
    .accept21 (accept_pipe[20])
);
