// Exact bilinear interpolation of four scaled integrals, modulo 2**SII_IW, in two stages.
module bs_sri_sii_interp
  import bs_pkg::*;
  import bs_sri_pkg::*;
(
    input  logic                              clk,
    input  logic [FRAC_W-1:0]                 fu,
    input  logic [FRAC_W-1:0]                 fv,
    input  logic [       1:0][1:0][SII_W-1:0] block,
    output logic [SII_IW-1:0]                 value
);

  // Along the rows
  logic [BLEND_W-1:0]             left_weight;
  logic [BLEND_W-1:0]             right_weight;
  logic [        1:0][SII_IW-1:0] row_sum;
  logic [        1:0][SII_IW-1:0] row_q;
  logic [ FRAC_W-1:0]             fv_q;

  assign left_weight  = BLEND_W'(9'd256 - {1'b0, fu});
  assign right_weight = BLEND_W'(fu);

  for (genvar r = 0; r < 2; r++) begin : g_row
    assign row_sum[r] = SII_IW'(SII_IW'(left_weight) * SII_IW'(block[r][0]))
        + SII_IW'(SII_IW'(right_weight) * SII_IW'(block[r][1]));
  end

  always_ff @(posedge clk) begin
    row_q <= row_sum;
    fv_q  <= fv;
  end

  // Down the column
  logic [BLEND_W-1:0] top_weight;
  logic [BLEND_W-1:0] bottom_weight;

  assign top_weight    = BLEND_W'(9'd256 - {1'b0, fv_q});
  assign bottom_weight = BLEND_W'(fv_q);

  always_ff @(posedge clk) begin
    value <= SII_IW'(SII_IW'(top_weight) * row_q[0]) + SII_IW'(SII_IW'(bottom_weight) * row_q[1]);
  end

endmodule
