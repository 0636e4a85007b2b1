// Bilinear interpolation of HaarX and HaarY in two stages, rounded half up to
// HAARI_FRAC_W fraction bits.
module bs_sri_haar_interp
  import bs_pkg::*;
  import bs_sri_pkg::*;
(
    input  logic                                    clk,
    input  logic [   FRAC_W-1:0]                    fu,
    input  logic [   FRAC_W-1:0]                    fv,
    input  logic [          1:0][1:0][2*HAAR_W-1:0] block,
    output logic [2*HAARI_W-1:0]                    value
);

  // Row sums carry 8 fraction bits, column sums 16
  localparam int ROW_W = HAAR_W + FRAC_W + 1;
  localparam int COL_W = ROW_W + FRAC_W + 1;
  localparam int OUT_SHIFT = 2 * FRAC_W - HAARI_FRAC_W;
  localparam logic signed [COL_W-1:0] HALF = COL_W'(1 << (OUT_SHIFT - 1));

  logic signed [ ROW_W-1:0] left_weight;
  logic signed [ ROW_W-1:0] right_weight;
  logic signed [ COL_W-1:0] top_weight;
  logic signed [ COL_W-1:0] bottom_weight;
  logic        [FRAC_W-1:0] fv_q;

  assign left_weight   = ROW_W'(9'd256 - {1'b0, fu});
  assign right_weight  = ROW_W'(fu);
  assign top_weight    = COL_W'(9'd256 - {1'b0, fv_q});
  assign bottom_weight = COL_W'(fv_q);

  always_ff @(posedge clk) begin
    fv_q <= fv;
  end

  // HaarX in component 0, HaarY in component 1
  for (genvar c = 0; c < 2; c++) begin : g_comp
    logic signed [ROW_W-1:0] top_left;
    logic signed [ROW_W-1:0] top_right;
    logic signed [ROW_W-1:0] bottom_left;
    logic signed [ROW_W-1:0] bottom_right;
    logic signed [ROW_W-1:0] top_q;
    logic signed [ROW_W-1:0] bottom_q;
    logic signed [COL_W-1:0] col_sum;

    assign top_left     = ROW_W'($signed(block[0][0][c*HAAR_W+:HAAR_W]));
    assign top_right    = ROW_W'($signed(block[0][1][c*HAAR_W+:HAAR_W]));
    assign bottom_left  = ROW_W'($signed(block[1][0][c*HAAR_W+:HAAR_W]));
    assign bottom_right = ROW_W'($signed(block[1][1][c*HAAR_W+:HAAR_W]));

    always_ff @(posedge clk) begin
      top_q <= left_weight * top_left + right_weight * top_right;
      bottom_q <= left_weight * bottom_left + right_weight * bottom_right;
    end

    assign col_sum = top_weight * COL_W'(top_q) + bottom_weight * COL_W'(bottom_q) + HALF;

    always_ff @(posedge clk) begin
      value[c*HAARI_W+:HAARI_W] <= HAARI_W'(col_sum >>> OUT_SHIFT);
    end
  end

endmodule
