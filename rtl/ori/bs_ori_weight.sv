// Gaussian weighting of one Haar pair, rounded half up, in two stages. Each 33x16 product
// is split at bit 16 of the response so that a stage holds one 17x16 multiply.
module bs_ori_weight
  import bs_ori_pkg::*;
(
    input  logic                      clk,
    input  logic signed [HRESP_W-1:0] hx,
    input  logic signed [HRESP_W-1:0] hy,
    input  logic        [GAUSS_W-1:0] gauss,
    output logic signed [WRESP_W-1:0] dx,
    output logic signed [WRESP_W-1:0] dy
);

  localparam int LOW_W = 16;
  localparam int HIGH_W = HRESP_W - LOW_W;
  localparam int HIGH_PROD_W = HIGH_W + GAUSS_W;
  localparam int LOW_PROD_W = LOW_W + GAUSS_W;
  localparam int SUM_SHIFT = 27 - LOW_W;
  localparam int ROUND = 1 << (SUM_SHIFT - 1);

  logic signed [GAUSS_W:0] weight;
  logic signed [HIGH_PROD_W:0] x_high;
  logic signed [HIGH_PROD_W:0] y_high;
  logic [LOW_PROD_W-1:0] x_low;
  logic [LOW_PROD_W-1:0] y_low;

  assign weight = $signed({1'b0, gauss});

  // Partial products
  always_ff @(posedge clk) begin
    x_high <= (HIGH_PROD_W + 1)'($signed(hx[HRESP_W-1:LOW_W])) * (HIGH_PROD_W + 1)'(weight);
    y_high <= (HIGH_PROD_W + 1)'($signed(hy[HRESP_W-1:LOW_W])) * (HIGH_PROD_W + 1)'(weight);
    x_low  <= LOW_PROD_W'(hx[LOW_W-1:0]) * LOW_PROD_W'(gauss);
    y_low  <= LOW_PROD_W'(hy[LOW_W-1:0]) * LOW_PROD_W'(gauss);
  end

  // Sum and round
  logic signed [HIGH_PROD_W+1:0] x_sum;
  logic signed [HIGH_PROD_W+1:0] y_sum;

  assign x_sum = (HIGH_PROD_W + 2)'(x_high) + (HIGH_PROD_W + 2)'(x_low >> LOW_W)
      + (HIGH_PROD_W + 2)'(ROUND);
  assign y_sum = (HIGH_PROD_W + 2)'(y_high) + (HIGH_PROD_W + 2)'(y_low >> LOW_W)
      + (HIGH_PROD_W + 2)'(ROUND);

  always_ff @(posedge clk) begin
    dx <= WRESP_W'(x_sum >>> SUM_SHIFT);
    dy <= WRESP_W'(y_sum >>> SUM_SHIFT);
  end

endmodule
