// Bilinear interpolation of HaarX and HaarY in four stages, rounded half up to
// HAARI_FRAC_W fraction bits.
module bs_sri_haar_interp
  import bs_pkg::*;
  import bs_sri_pkg::*;
(
    input  logic                                     clk,
    input  logic [SMP_FRAC_W-1:0]                    fu,
    input  logic [SMP_FRAC_W-1:0]                    fv,
    input  logic [           1:0][1:0][2*HAAR_W-1:0] block,
    output logic [ 2*HAARI_W-1:0]                    value
);

  // Row sums carry SMP_FRAC_W fraction bits, column sums twice that
  localparam int ROW_W = HAAR_W + BLEND_W;
  localparam int COL_W = ROW_W + BLEND_W;
  localparam int OUT_SHIFT = 2 * SMP_FRAC_W - HAARI_FRAC_W;
  localparam logic signed [COL_W-1:0] HALF = COL_W'(1 << (OUT_SHIFT - 1));
  localparam logic [BLEND_W-1:0] ONE = BLEND_W'(1 << SMP_FRAC_W);

  logic signed [     ROW_W-1:0] left_weight;
  logic signed [     ROW_W-1:0] right_weight;
  logic signed [     COL_W-1:0] top_weight;
  logic signed [     COL_W-1:0] bottom_weight;
  logic        [SMP_FRAC_W-1:0] fv_prod;
  logic        [SMP_FRAC_W-1:0] fv_row;

  assign left_weight   = ROW_W'(ONE - BLEND_W'(fu));
  assign right_weight  = ROW_W'(fu);
  assign top_weight    = COL_W'(ONE - BLEND_W'(fv_row));
  assign bottom_weight = COL_W'(fv_row);

  always_ff @(posedge clk) begin
    fv_prod <= fv;
    fv_row  <= fv_prod;
  end

  // HaarX in component 0, HaarY in component 1
  for (genvar c = 0; c < 2; c++) begin : g_comp
    logic signed [ROW_W-1:0] top_left;
    logic signed [ROW_W-1:0] top_right;
    logic signed [ROW_W-1:0] bottom_left;
    logic signed [ROW_W-1:0] bottom_right;
    logic signed [ROW_W-1:0] prod_top_left;
    logic signed [ROW_W-1:0] prod_top_right;
    logic signed [ROW_W-1:0] prod_bottom_left;
    logic signed [ROW_W-1:0] prod_bottom_right;
    logic signed [ROW_W-1:0] top_sum;
    logic signed [ROW_W-1:0] bottom_sum;
    logic signed [COL_W-1:0] top_prod;
    logic signed [COL_W-1:0] bottom_prod;
    logic signed [COL_W-1:0] col_sum;

    assign top_left     = ROW_W'($signed(block[0][0][c*HAAR_W+:HAAR_W]));
    assign top_right    = ROW_W'($signed(block[0][1][c*HAAR_W+:HAAR_W]));
    assign bottom_left  = ROW_W'($signed(block[1][0][c*HAAR_W+:HAAR_W]));
    assign bottom_right = ROW_W'($signed(block[1][1][c*HAAR_W+:HAAR_W]));

    // Row products
    always_ff @(posedge clk) begin
      prod_top_left     <= left_weight * top_left;
      prod_top_right    <= right_weight * top_right;
      prod_bottom_left  <= left_weight * bottom_left;
      prod_bottom_right <= right_weight * bottom_right;
    end

    // Row sums
    always_ff @(posedge clk) begin
      top_sum    <= prod_top_left + prod_top_right;
      bottom_sum <= prod_bottom_left + prod_bottom_right;
    end

    // Column products. The rounding half rides in the top product's adder tree, so the
    // last stage adds two terms.
    always_ff @(posedge clk) begin
      top_prod    <= top_weight * COL_W'(top_sum) + HALF;
      bottom_prod <= bottom_weight * COL_W'(bottom_sum);
    end

    // Column sum
    assign col_sum = top_prod + bottom_prod;

    always_ff @(posedge clk) begin
      value[c*HAARI_W+:HAARI_W] <= HAARI_W'(col_sum >>> OUT_SHIFT);
    end
  end

endmodule
