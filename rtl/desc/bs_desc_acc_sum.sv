// Sums of the descriptor's response datapath. Every slot of subregion row and column
// parity adds its contribution into the four sums (dx, dy, |dx|, |dy|) of the region it
// names, so each slot needs one adder per sum. The sums of any subregion can be read at
// any time.
module bs_desc_acc_sum
  import bs_pkg::*;
  import bs_desc_pkg::*;
#(
    localparam int SLOTS = 4
) (
    input  logic                                 clk,
    input  logic                                 in_valid,
    input  logic                                 in_last,
    input  logic [SLOTS-1:0][DESC_CONTRIB_W-1:0] in_x,
    input  logic [SLOTS-1:0][DESC_CONTRIB_W-1:0] in_y,
    input  logic [SLOTS-1:0]                     in_active,
    input  logic [SLOTS-1:0]                     in_row_high,
    input  logic [SLOTS-1:0]                     in_col_high,
    input  logic [SLOTS-1:0]                     in_first,
    input  logic [      3:0]                     read_region,
    output logic [      3:0][    DESC_SUM_W-1:0] read_sums,
    output logic                                 last_add
);

  // Sums: slot, region within the slot {row high, column high}, component
  logic signed [DESC_SUM_W-1:0] sums[SLOTS][4][4];

  // Accumulation. The first sample of a subregion loads its sums, so a new point needs
  // no clearing cycle and the previous point's sums stay readable until overwritten.
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (in_valid && in_active[s]) begin
        logic        [           1:0] region;
        logic                         neg_x;
        logic                         neg_y;
        logic signed [DESC_SUM_W-1:0] cx;
        logic signed [DESC_SUM_W-1:0] cy;
        logic signed [DESC_SUM_W-1:0] base   [4];
        region = {in_row_high[s], in_col_high[s]};
        cx = DESC_SUM_W'($signed(in_x[s]));
        cy = DESC_SUM_W'($signed(in_y[s]));
        neg_x = cx[DESC_SUM_W-1];
        neg_y = cy[DESC_SUM_W-1];
        for (int k = 0; k < 4; k++) begin
          base[k] = in_first[s] ? '0 : sums[s][region][k];
        end
        sums[s][region][0] <= base[0] + cx;
        sums[s][region][1] <= base[1] + cy;
        sums[s][region][2] <= base[2] + (cx ^ {DESC_SUM_W{neg_x}}) + DESC_SUM_W'(neg_x);
        sums[s][region][3] <= base[3] + (cy ^ {DESC_SUM_W{neg_y}}) + DESC_SUM_W'(neg_y);
      end
    end
  end

  // Readout of subregion (i, j) = (read_region / 4, read_region mod 4)
  always_comb begin
    logic [1:0] slot;
    logic [1:0] region;
    slot   = {read_region[2], read_region[0]};
    region = {read_region[3], read_region[1]};
    for (int k = 0; k < 4; k++) read_sums[k] = sums[slot][region][k];
  end

  assign last_add = in_valid && in_last;
endmodule
