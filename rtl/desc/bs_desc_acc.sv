// Response datapath of the descriptor unit. Each Haar pair is rotated into the point's
// frame, weighted for the (at most four) subregions that hold its sample and added into
// their sums. The sums sit in four slots by subregion row and column parity, because
// one sample never falls in two subregions of the same parity, so each slot needs one
// adder per sum.
module bs_desc_acc
  import bs_pkg::*;
  import bs_desc_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         in_valid,
    input  logic        [ 2*HAARI_W-1:0]                 in_data,
    input  logic        [DESC_POS_W-1:0]                 in_row,
    input  logic        [DESC_POS_W-1:0]                 in_col,
    input  logic signed [    TRIG_W-1:0]                 in_cos,
    input  logic signed [    TRIG_W-1:0]                 in_sin,
    input  logic        [           3:0]                 read_region,
    output logic        [           3:0][DESC_SUM_W-1:0] read_sums,
    output logic                                         last_add,
    output logic                                         busy
);
  localparam int SLOTS = 4;
  localparam int PROD_W = 2 * TRIG_W;
  localparam int ROT_SUM_W = PROD_W + 1;
  localparam int WPROD_W = 2 * DESC_AXIS_W_W;
  localparam int CPROD_W = DESC_ROT_W + DESC_WEIGHT_W;
  localparam int MUL_LAT = 2;
  localparam logic [DESC_POS_W-1:0] POS_LAST = DESC_POS_W'(DESC_GRID - 1);

  // Per-slot sample bookkeeping: slot s = {row parity, column parity}
  typedef struct packed {
    logic active;
    logic row_high;
    logic col_high;
    logic first;
  } slot_meta_t;

  // Stage 0: response and axis lookups
  logic                                             s0_valid;
  logic                                             s0_last;
  logic signed [   HAARI_W-1:0]                     s0_hx;
  logic signed [   HAARI_W-1:0]                     s0_hy;
  desc_axis_t                                       s0_row_axis;
  desc_axis_t                                       s0_col_axis;

  // Stage 1: rotation and weight products
  logic                                             s1_valid;
  logic                                             s1_last;
  logic signed [    PROD_W-1:0]                     s1_xc;
  logic signed [    PROD_W-1:0]                     s1_ys;
  logic signed [    PROD_W-1:0]                     s1_yc;
  logic signed [    PROD_W-1:0]                     s1_xs;
  logic        [     SLOTS-1:0][       WPROD_W-1:0] s1_wprod;
  slot_meta_t  [     SLOTS-1:0]                     s1_meta;

  // Stage 2: rotated pair, rounded weights
  logic                                             s2_valid;
  logic                                             s2_last;
  logic signed [ ROT_SUM_W-1:0]                     s2_px;
  logic signed [ ROT_SUM_W-1:0]                     s2_py;
  logic        [     SLOTS-1:0][ DESC_WEIGHT_W-1:0] s2_weight;
  slot_meta_t  [     SLOTS-1:0]                     s2_meta;

  // Stage 3: saturated pair
  logic                                             s3_valid;
  logic                                             s3_last;
  logic signed [DESC_ROT_W-1:0]                     s3_rx;
  logic signed [DESC_ROT_W-1:0]                     s3_ry;
  logic        [     SLOTS-1:0][ DESC_WEIGHT_W-1:0] s3_weight;
  slot_meta_t  [     SLOTS-1:0]                     s3_meta;

  // Stages 4 and 5: weighted products
  logic        [   MUL_LAT-1:0]                     mul_valid;
  logic        [   MUL_LAT-1:0]                     mul_last;
  slot_meta_t  [   MUL_LAT-1:0][         SLOTS-1:0] mul_meta;
  logic        [     SLOTS-1:0][       CPROD_W-1:0] prod_x;
  logic        [     SLOTS-1:0][       CPROD_W-1:0] prod_y;

  // Stage 6: rounded contributions
  logic                                             s6_valid;
  logic                                             s6_last;
  logic signed [     SLOTS-1:0][DESC_CONTRIB_W-1:0] s6_cx;
  logic signed [     SLOTS-1:0][DESC_CONTRIB_W-1:0] s6_cy;
  slot_meta_t  [     SLOTS-1:0]                     s6_meta;

  // Sums: slot, region within the slot {row high, column high}, component
  logic signed [DESC_SUM_W-1:0]                     sums        [SLOTS][4][4];

  function automatic logic signed [DESC_ROT_W-1:0] rot_round(
      input logic signed [ROT_SUM_W-1:0] value);
    logic signed [ROT_SUM_W-1:0] shifted;
    shifted = value >>> DESC_ROT_SHIFT;
    if (shifted > ROT_SUM_W'((1 <<< (DESC_ROT_W - 1)) - 1))
      return {1'b0, {(DESC_ROT_W - 1) {1'b1}}};
    if (shifted < -ROT_SUM_W'(1 <<< (DESC_ROT_W - 1))) return {1'b1, {(DESC_ROT_W - 1) {1'b0}}};
    return shifted[DESC_ROT_W-1:0];
  endfunction

  // Valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid  <= 1'b0;
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      mul_valid <= '0;
      s6_valid  <= 1'b0;
    end else begin
      s0_valid  <= in_valid;
      s1_valid  <= s0_valid;
      s2_valid  <= s1_valid;
      s3_valid  <= s2_valid;
      mul_valid <= {mul_valid[MUL_LAT-2:0], s3_valid};
      s6_valid  <= mul_valid[MUL_LAT-1];
    end
  end

  // Stage 0
  always_ff @(posedge clk) begin
    s0_last <= (in_row == POS_LAST) && (in_col == POS_LAST);
    s0_hx <= in_data[HAARI_W-1:0];
    s0_hy <= in_data[2*HAARI_W-1:HAARI_W];
    s0_row_axis <= desc_axis(in_row);
    s0_col_axis <= desc_axis(in_col);
  end

  // Stage 1
  always_ff @(posedge clk) begin
    s1_last <= s0_last;
    s1_xc   <= PROD_W'(s0_hx) * PROD_W'(in_cos);
    s1_ys   <= PROD_W'(s0_hy) * PROD_W'(in_sin);
    s1_yc   <= PROD_W'(s0_hy) * PROD_W'(in_cos);
    s1_xs   <= PROD_W'(s0_hx) * PROD_W'(in_sin);
    for (int s = 0; s < SLOTS; s++) begin
      logic [DESC_AXIS_W_W-1:0] row_weight;
      logic [DESC_AXIS_W_W-1:0] col_weight;
      row_weight = s[1] ? s0_row_axis.odd_weight : s0_row_axis.even_weight;
      col_weight = s[0] ? s0_col_axis.odd_weight : s0_col_axis.even_weight;
      s1_wprod[s] <= WPROD_W'(row_weight) * WPROD_W'(col_weight);
      s1_meta[s].active <= (s[1] ? s0_row_axis.odd_active : s0_row_axis.even_active) &&
          (s[0] ? s0_col_axis.odd_active : s0_col_axis.even_active);
      s1_meta[s].row_high <= s[1] ? s0_row_axis.odd_high : s0_row_axis.even_high;
      s1_meta[s].col_high <= s[0] ? s0_col_axis.odd_high : s0_col_axis.even_high;
      s1_meta[s].first <= (s[1] ? s0_row_axis.odd_first : s0_row_axis.even_first) &&
          (s[0] ? s0_col_axis.odd_first : s0_col_axis.even_first);
    end
  end

  // Stage 2
  always_ff @(posedge clk) begin
    s2_last <= s1_last;
    s2_px   <= ROT_SUM_W'(s1_xc) + ROT_SUM_W'(s1_ys) + ROT_SUM_W'(1 <<< (DESC_ROT_SHIFT - 1));
    s2_py   <= ROT_SUM_W'(s1_yc) - ROT_SUM_W'(s1_xs) + ROT_SUM_W'(1 <<< (DESC_ROT_SHIFT - 1));
    for (int s = 0; s < SLOTS; s++) begin
      s2_weight[s] <= DESC_WEIGHT_W'((s1_wprod[s] + WPROD_W'(128)) >> 8);
    end
    s2_meta <= s1_meta;
  end

  // Stage 3
  always_ff @(posedge clk) begin
    s3_last <= s2_last;
    s3_rx <= rot_round(s2_px);
    s3_ry <= rot_round(s2_py);
    s3_weight <= s2_weight;
    s3_meta <= s2_meta;
  end

  // Stages 4 and 5
  for (genvar s = 0; s < SLOTS; s++) begin : g_mul
    bs_desc_mul #(
        .A_W     (DESC_ROT_W),
        .A_SIGNED(1'b1),
        .B_W     (DESC_WEIGHT_W),
        .B_SIGNED(1'b0),
        .P_W     (CPROD_W)
    ) u_mul_x (
        .clk(clk),
        .a  (s3_rx),
        .b  (s3_weight[s]),
        .p  (prod_x[s])
    );

    bs_desc_mul #(
        .A_W     (DESC_ROT_W),
        .A_SIGNED(1'b1),
        .B_W     (DESC_WEIGHT_W),
        .B_SIGNED(1'b0),
        .P_W     (CPROD_W)
    ) u_mul_y (
        .clk(clk),
        .a  (s3_ry),
        .b  (s3_weight[s]),
        .p  (prod_y[s])
    );
  end

  always_ff @(posedge clk) begin
    mul_last <= {mul_last[MUL_LAT-2:0], s3_last};
    mul_meta <= {mul_meta[MUL_LAT-2:0], s3_meta};
  end

  // Stage 6
  always_ff @(posedge clk) begin
    s6_last <= mul_last[MUL_LAT-1];
    s6_meta <= mul_meta[MUL_LAT-1];
    for (int s = 0; s < SLOTS; s++) begin
      s6_cx[s] <= DESC_CONTRIB_W'(($signed(
          prod_x[s]
      ) + CPROD_W'(1 <<< (DESC_CONTRIB_SHIFT - 1))) >>> DESC_CONTRIB_SHIFT);
      s6_cy[s] <= DESC_CONTRIB_W'(($signed(
          prod_y[s]
      ) + CPROD_W'(1 <<< (DESC_CONTRIB_SHIFT - 1))) >>> DESC_CONTRIB_SHIFT);
    end
  end

  // Accumulation. The first sample of a subregion loads its sums, so a new point needs
  // no clearing cycle and the previous point's sums stay readable until overwritten.
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (s6_valid && s6_meta[s].active) begin
        logic        [           1:0] region;
        logic                         neg_x;
        logic                         neg_y;
        logic signed [DESC_SUM_W-1:0] cx;
        logic signed [DESC_SUM_W-1:0] cy;
        logic signed [DESC_SUM_W-1:0] base   [4];
        region = {s6_meta[s].row_high, s6_meta[s].col_high};
        cx = DESC_SUM_W'($signed(s6_cx[s]));
        cy = DESC_SUM_W'($signed(s6_cy[s]));
        neg_x = cx[DESC_SUM_W-1];
        neg_y = cy[DESC_SUM_W-1];
        for (int k = 0; k < 4; k++) begin
          base[k] = s6_meta[s].first ? '0 : sums[s][region][k];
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

  assign last_add = s6_valid && s6_last;
  assign busy = s0_valid || s1_valid || s2_valid || s3_valid || (|mul_valid) || s6_valid;
endmodule
