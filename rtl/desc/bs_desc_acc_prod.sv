// Products of the descriptor's response datapath. Each Haar pair is rotated into the
// point's frame and saturated, and the Gaussian weight of every subregion that holds its
// sample is formed. The weighted pairs leave as rounded contributions, one per slot of
// subregion row and column parity, with the slot's region and first-sample flag.
module bs_desc_acc_prod
  import bs_pkg::*;
  import bs_desc_pkg::*;
#(
    localparam int SLOTS = 4
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             in_valid,
    input  logic        [ 2*HAARI_W-1:0]                     in_data,
    input  logic        [DESC_POS_W-1:0]                     in_row,
    input  logic        [DESC_POS_W-1:0]                     in_col,
    input  logic signed [    TRIG_W-1:0]                     in_cos,
    input  logic signed [    TRIG_W-1:0]                     in_sin,
    output logic                                             out_valid,
    output logic                                             out_last,
    output logic        [     SLOTS-1:0][DESC_CONTRIB_W-1:0] out_x,
    output logic        [     SLOTS-1:0][DESC_CONTRIB_W-1:0] out_y,
    output logic        [     SLOTS-1:0]                     out_active,
    output logic        [     SLOTS-1:0]                     out_row_high,
    output logic        [     SLOTS-1:0]                     out_col_high,
    output logic        [     SLOTS-1:0]                     out_first,
    output logic                                             busy
);
  localparam int PROD_W = HAARI_W + TRIG_W;
  localparam int KEPT_W = PROD_W - DESC_ROT_DROP;
  localparam int ROT_SUM_W = KEPT_W + 1;
  localparam int WPROD_W = 2 * DESC_AXIS_W_W;
  localparam int CPROD_W = DESC_ROT_W + DESC_WEIGHT_W;
  localparam int MUL_LAT = 2;
  localparam int ROT_ROUND = 1 << (DESC_ROT_SHIFT - 1 + DESC_ROT_DROP);
  localparam int CONTRIB_ROUND = 1 << (DESC_CONTRIB_SHIFT - 1);
  localparam int ROT_LAT = 2;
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

  // Stages 1 and 2: rotation products, weight products and rounded weights
  logic        [   ROT_LAT-1:0]                     rot_valid;
  logic        [   ROT_LAT-1:0]                     rot_last;
  // The low DESC_ROT_DROP bits of each rotation product are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [    PROD_W-1:0]                     rot_xc;
  logic        [    PROD_W-1:0]                     rot_ys;
  logic        [    PROD_W-1:0]                     rot_yc;
  logic        [    PROD_W-1:0]                     rot_xs;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     SLOTS-1:0][       WPROD_W-1:0] s1_wprod;
  slot_meta_t  [     SLOTS-1:0]                     s1_meta;
  logic        [     SLOTS-1:0][ DESC_WEIGHT_W-1:0] s2_weight;
  slot_meta_t  [     SLOTS-1:0]                     s2_meta;

  // Stage 3: rotated pair
  logic                                             s3_valid;
  logic                                             s3_last;
  logic signed [ ROT_SUM_W-1:0]                     s3_px;
  logic signed [ ROT_SUM_W-1:0]                     s3_py;
  logic        [     SLOTS-1:0][ DESC_WEIGHT_W-1:0] s3_weight;
  slot_meta_t  [     SLOTS-1:0]                     s3_meta;

  // Stage 4: saturated pair
  logic                                             s4_valid;
  logic                                             s4_last;
  logic signed [DESC_ROT_W-1:0]                     s4_rx;
  logic signed [DESC_ROT_W-1:0]                     s4_ry;
  logic        [     SLOTS-1:0][ DESC_WEIGHT_W-1:0] s4_weight;
  slot_meta_t  [     SLOTS-1:0]                     s4_meta;

  // Stages 5 and 6: weighted products
  logic        [   MUL_LAT-1:0]                     mul_valid;
  logic        [   MUL_LAT-1:0]                     mul_last;
  slot_meta_t  [   MUL_LAT-1:0][         SLOTS-1:0] mul_meta;
  logic        [     SLOTS-1:0][       CPROD_W-1:0] prod_x;
  logic        [     SLOTS-1:0][       CPROD_W-1:0] prod_y;

  // Stage 7: rounded contributions
  logic                                             s7_valid;
  logic                                             s7_last;
  logic signed [     SLOTS-1:0][DESC_CONTRIB_W-1:0] s7_cx;
  logic signed [     SLOTS-1:0][DESC_CONTRIB_W-1:0] s7_cy;
  slot_meta_t  [     SLOTS-1:0]                     s7_meta;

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
      rot_valid <= '0;
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      mul_valid <= '0;
      s7_valid  <= 1'b0;
    end else begin
      s0_valid  <= in_valid;
      rot_valid <= {rot_valid[ROT_LAT-2:0], s0_valid};
      s3_valid  <= rot_valid[ROT_LAT-1];
      s4_valid  <= s3_valid;
      mul_valid <= {mul_valid[MUL_LAT-2:0], s4_valid};
      s7_valid  <= mul_valid[MUL_LAT-1];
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

  // Stages 1 and 2. The Haar values carry fraction bits, so each rotation product is
  // wider than 16x16 and takes two stages.
  bs_desc_mul #(
      .A_W     (TRIG_W),
      .A_SIGNED(1'b1),
      .B_W     (HAARI_W),
      .B_SIGNED(1'b1),
      .P_W     (PROD_W),
      .ROUND   (ROT_ROUND)
  ) u_mul_xc (
      .clk(clk),
      .a  (in_cos),
      .b  (s0_hx),
      .p  (rot_xc)
  );

  bs_desc_mul #(
      .A_W     (TRIG_W),
      .A_SIGNED(1'b1),
      .B_W     (HAARI_W),
      .B_SIGNED(1'b1),
      .P_W     (PROD_W)
  ) u_mul_ys (
      .clk(clk),
      .a  (in_sin),
      .b  (s0_hy),
      .p  (rot_ys)
  );

  bs_desc_mul #(
      .A_W     (TRIG_W),
      .A_SIGNED(1'b1),
      .B_W     (HAARI_W),
      .B_SIGNED(1'b1),
      .P_W     (PROD_W),
      .ROUND   (ROT_ROUND)
  ) u_mul_yc (
      .clk(clk),
      .a  (in_cos),
      .b  (s0_hy),
      .p  (rot_yc)
  );

  bs_desc_mul #(
      .A_W     (TRIG_W),
      .A_SIGNED(1'b1),
      .B_W     (HAARI_W),
      .B_SIGNED(1'b1),
      .P_W     (PROD_W)
  ) u_mul_xs (
      .clk(clk),
      .a  (in_sin),
      .b  (s0_hx),
      .p  (rot_xs)
  );

  always_ff @(posedge clk) begin
    rot_last <= {rot_last[ROT_LAT-2:0], s0_last};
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

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      s2_weight[s] <= DESC_WEIGHT_W'((s1_wprod[s] + WPROD_W'(128)) >> 8);
    end
    s2_meta <= s1_meta;
  end

  // Stage 3. Each product drops its low DESC_ROT_DROP bits (floor) before the sum, which
  // keeps the adder at 33 bits. The rounding half came in with the cosine products, below
  // the dropped bits, so it reaches the sum unchanged.
  always_ff @(posedge clk) begin
    s3_last <= rot_last[ROT_LAT-1];
    s3_px <= ROT_SUM_W'($signed(
        rot_xc[PROD_W-1:DESC_ROT_DROP]
    )) + ROT_SUM_W'($signed(
        rot_ys[PROD_W-1:DESC_ROT_DROP]
    ));
    s3_py <= ROT_SUM_W'($signed(
        rot_yc[PROD_W-1:DESC_ROT_DROP]
    )) - ROT_SUM_W'($signed(
        rot_xs[PROD_W-1:DESC_ROT_DROP]
    ));
    s3_weight <= s2_weight;
    s3_meta <= s2_meta;
  end

  // Stage 4
  always_ff @(posedge clk) begin
    s4_last <= s3_last;
    s4_rx <= rot_round(s3_px);
    s4_ry <= rot_round(s3_py);
    s4_weight <= s3_weight;
    s4_meta <= s3_meta;
  end

  // Stages 5 and 6
  for (genvar s = 0; s < SLOTS; s++) begin : g_mul
    bs_desc_mul #(
        .A_W     (DESC_WEIGHT_W),
        .A_SIGNED(1'b0),
        .B_W     (DESC_ROT_W),
        .B_SIGNED(1'b1),
        .P_W     (CPROD_W),
        .ROUND   (CONTRIB_ROUND)
    ) u_mul_x (
        .clk(clk),
        .a  (s4_weight[s]),
        .b  (s4_rx),
        .p  (prod_x[s])
    );

    bs_desc_mul #(
        .A_W     (DESC_WEIGHT_W),
        .A_SIGNED(1'b0),
        .B_W     (DESC_ROT_W),
        .B_SIGNED(1'b1),
        .P_W     (CPROD_W),
        .ROUND   (CONTRIB_ROUND)
    ) u_mul_y (
        .clk(clk),
        .a  (s4_weight[s]),
        .b  (s4_ry),
        .p  (prod_y[s])
    );
  end

  always_ff @(posedge clk) begin
    mul_last <= {mul_last[MUL_LAT-2:0], s4_last};
    mul_meta <= {mul_meta[MUL_LAT-2:0], s4_meta};
  end

  // Stage 7: the products already hold the rounding half, so the shift is wiring
  always_ff @(posedge clk) begin
    s7_last <= mul_last[MUL_LAT-1];
    s7_meta <= mul_meta[MUL_LAT-1];
    for (int s = 0; s < SLOTS; s++) begin
      s7_cx[s] <= DESC_CONTRIB_W'($signed(prod_x[s]) >>> DESC_CONTRIB_SHIFT);
      s7_cy[s] <= DESC_CONTRIB_W'($signed(prod_y[s]) >>> DESC_CONTRIB_SHIFT);
    end
  end

  // Outputs
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      out_active[s] = s7_meta[s].active;
      out_row_high[s] = s7_meta[s].row_high;
      out_col_high[s] = s7_meta[s].col_high;
      out_first[s] = s7_meta[s].first;
    end
  end

  assign out_valid = s7_valid;
  assign out_last = s7_last;
  assign out_x = s7_cx;
  assign out_y = s7_cy;
  assign busy = s0_valid || (|rot_valid) || s3_valid || s4_valid || (|mul_valid) || s7_valid;
endmodule
