// Two-stage multiplier: the second operand is split in halves, the first stage forms the
// two partial products and the second adds them. A rounding constant rides in the low
// partial product's adder tree.
module bs_desc_mul #(
    parameter int A_W = 16,
    parameter bit A_SIGNED = 1'b1,
    parameter int B_W = 16,
    parameter bit B_SIGNED = 1'b0,
    parameter int P_W = A_W + B_W,
    parameter int ROUND = 0
) (
    input  logic           clk,
    input  logic [A_W-1:0] a,
    input  logic [B_W-1:0] b,
    output logic [P_W-1:0] p
);
  localparam int LO_W = B_W / 2;
  localparam int HI_W = B_W - LO_W;
  localparam int PL_W = A_W + LO_W + 2;
  localparam int PH_W = A_W + HI_W + 2;
  localparam int SUM_W = P_W - LO_W;

  // The top bits of the partial products and their sum only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [   A_W:0] a_ext;
  logic signed [  LO_W:0] b_low;
  logic signed [  HI_W:0] b_high;
  logic signed [PL_W-1:0] part_low;
  logic signed [PH_W-1:0] part_high;
  logic signed [PL_W-1:0] low_shifted;
  logic signed [ SUM_W:0] upper;
  /* verilator lint_on UNUSEDSIGNAL */

  assign a_ext  = A_SIGNED ? $signed({a[A_W-1], a}) : $signed({1'b0, a});
  assign b_low  = $signed({1'b0, b[LO_W-1:0]});
  assign b_high = B_SIGNED ? $signed({b[B_W-1], b[B_W-1:LO_W]}) : $signed({1'b0, b[B_W-1:LO_W]});

  // Partial products
  always_ff @(posedge clk) begin
    part_low  <= PL_W'(a_ext) * PL_W'(b_low) + PL_W'(ROUND);
    part_high <= PH_W'(a_ext) * PH_W'(b_high);
  end

  // Sum
  assign low_shifted = part_low >>> LO_W;
  assign upper = (SUM_W + 1)'(part_high) + (SUM_W + 1)'(low_shifted);

  always_ff @(posedge clk) begin
    p <= {upper[SUM_W-1:0], part_low[LO_W-1:0]};
  end
endmodule
