// Exact bilinear interpolation of four scaled integrals, modulo 2**SII_IW, in four stages.
module bs_sri_sii_interp
  import bs_pkg::*;
  import bs_sri_pkg::*;
(
    input  logic                                  clk,
    input  logic [SMP_FRAC_W-1:0]                 fu,
    input  logic [SMP_FRAC_W-1:0]                 fv,
    input  logic [           1:0][1:0][SII_W-1:0] block,
    output logic [    SII_IW-1:0]                 value
);

  localparam logic [BLEND_W-1:0] ONE = BLEND_W'(1 << SMP_FRAC_W);

  // Row products
  logic [   BLEND_W-1:0]             left_weight;
  logic [   BLEND_W-1:0]             right_weight;
  logic [           1:0][SII_IW-1:0] left_prod;
  logic [           1:0][SII_IW-1:0] right_prod;
  logic [SMP_FRAC_W-1:0]             fv_prod;

  assign left_weight  = ONE - BLEND_W'(fu);
  assign right_weight = BLEND_W'(fu);

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      left_prod[r]  <= SII_IW'(left_weight) * SII_IW'(block[r][0]);
      right_prod[r] <= SII_IW'(right_weight) * SII_IW'(block[r][1]);
    end
    fv_prod <= fv;
  end

  // Row sums
  logic [           1:0][SII_IW-1:0] row_sum;
  logic [SMP_FRAC_W-1:0]             fv_row;

  always_ff @(posedge clk) begin
    for (int r = 0; r < 2; r++) begin
      row_sum[r] <= left_prod[r] + right_prod[r];
    end
    fv_row <= fv_prod;
  end

  // Column products
  logic [BLEND_W-1:0] top_weight;
  logic [BLEND_W-1:0] bottom_weight;
  logic [ SII_IW-1:0] top_prod;
  logic [ SII_IW-1:0] bottom_prod;

  assign top_weight    = ONE - BLEND_W'(fv_row);
  assign bottom_weight = BLEND_W'(fv_row);

  always_ff @(posedge clk) begin
    top_prod    <= SII_IW'(top_weight) * row_sum[0];
    bottom_prod <= SII_IW'(bottom_weight) * row_sum[1];
  end

  // Column sum
  always_ff @(posedge clk) begin
    value <= top_prod + bottom_prod;
  end

endmodule
