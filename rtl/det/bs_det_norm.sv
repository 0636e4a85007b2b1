// Area normalization of one second derivative, a 20x15 constant product taken as two
// partial products in one stage and summed with rounding in the next.
module bs_det_norm #(
    parameter int MULT  = 25891,
    parameter int SHIFT = 13
) (
    input  logic               clk,
    input  logic signed [19:0] d,
    output logic signed [15:0] n
);

  localparam int LO_W = 10;
  localparam int PROD_W = 36;

  logic        [ LO_W+15:0] prod_lo;
  logic signed [PROD_W-1:0] prod_hi;
  logic signed [PROD_W-1:0] sum;

  always_ff @(posedge clk) begin
    prod_lo <= d[LO_W-1:0] * 16'(MULT);
    prod_hi <= PROD_W'($signed(d[19:LO_W])) * $signed(PROD_W'(MULT));
  end

  assign sum = (prod_hi <<< LO_W) + PROD_W'(prod_lo) + PROD_W'(1 << (SHIFT - 1));

  always_ff @(posedge clk) begin
    n <= 16'(sum >>> SHIFT);
  end

endmodule
