// Distance pipeline of the compare engine: radius and sign test of each visited entry
// against the query, and the sum of the 64 squared int8 differences in a six-level adder
// tree. It has a fixed latency of eight cycles and never stalls.
module bs_match_dist
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    localparam int LIM_W = COORD_FRAC_W + MATCH_SHIFT_MAX + 1,
    localparam int LIM_SQ_W = 2 * LIM_W - 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic                          in_last,
    // The walker follows the links, the distance needs the rest of the row
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_row_t                    in_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [     COORD_W-1:0] own_x,
    input  logic       [     COORD_W-1:0] own_y,
    input  logic                          own_sign,
    input  logic       [     DESC8_W-1:0] own_desc,
    input  logic                          sign_en,
    input  logic       [       LIM_W-1:0] lim,
    input  logic       [    LIM_SQ_W-1:0] lim_sq,
    output logic                          out_valid,
    output logic                          out_last,
    output logic                          out_cand,
    output logic       [MATCH_DIST_W-1:0] out_dist,
    output logic       [  RING_IDX_W-1:0] out_idx
);
  localparam int STAGES = 8;
  localparam int DIFF_W = MATCH_DESC_W + 1;
  localparam int SQ_W = 2 * MATCH_DESC_W;
  localparam int DELTA_W = COORD_W + 1;
  localparam int MAG_W = LIM_W;
  localparam int MAG_SQ_W = 2 * MAG_W;
  localparam int RAD_SQ_W = MAG_SQ_W + 1;

  // Valid, last and index of every stage
  logic        [      STAGES:1] valid;
  logic        [      STAGES:1] last;
  logic        [RING_IDX_W-1:0] idx       [1:STAGES];
  logic        [      STAGES:1] sign_ok;
  logic        [      STAGES:5] in_radius;

  // Stage 1: differences
  logic signed [    DIFF_W-1:0] diff      [DESC_DIM];
  logic        [   DELTA_W-1:0] dx_pos;
  logic        [   DELTA_W-1:0] dx_neg;
  logic        [   DELTA_W-1:0] dy_pos;
  logic        [   DELTA_W-1:0] dy_neg;
  logic        [     LIM_W-1:0] lim_1;
  logic        [  LIM_SQ_W-1:0] lim_sq_1;

  // Stage 2: squares and magnitudes
  logic        [      SQ_W-1:0] sq        [DESC_DIM];
  logic        [     MAG_W-1:0] mag_x;
  logic        [     MAG_W-1:0] mag_y;
  logic                         far_2;
  logic        [  LIM_SQ_W-1:0] lim_sq_2;

  // Stages 3 to 8: adder tree, squared radius
  logic        [      SQ_W+0:0] sum_3     [      32];
  logic        [      SQ_W+1:0] sum_4     [      16];
  logic        [      SQ_W+2:0] sum_5     [       8];
  logic        [      SQ_W+3:0] sum_6     [       4];
  logic        [      SQ_W+4:0] sum_7     [       2];
  logic        [      SQ_W+5:0] sum_8;
  logic        [  MAG_SQ_W-1:0] mag_x_sq;
  logic        [  MAG_SQ_W-1:0] mag_y_sq;
  logic                         far_3;
  logic                         far_4;
  logic        [  LIM_SQ_W-1:0] lim_sq_3;
  logic        [  LIM_SQ_W-1:0] lim_sq_4;
  logic        [  RAD_SQ_W-1:0] rad_sq;

  // Flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      last  <= '0;
    end else begin
      valid <= {valid[STAGES-1:1], in_valid};
      last  <= {last[STAGES-1:1], in_last};
    end
  end

  always_ff @(posedge clk) begin
    idx[1] <= in_entry.ring_idx;
    sign_ok[1] <= !sign_en || (in_entry.sign == own_sign);
    for (int s = 2; s <= STAGES; s++) begin
      idx[s] <= idx[s-1];
      sign_ok[s] <= sign_ok[s-1];
    end
    for (int s = 6; s <= STAGES; s++) begin
      in_radius[s] <= in_radius[s-1];
    end
  end

  // Stage 1
  always_ff @(posedge clk) begin
    for (int i = 0; i < DESC_DIM; i++) begin
      diff[i] <= DIFF_W'($signed(own_desc[MATCH_DESC_W*i+:MATCH_DESC_W])) -
          DIFF_W'($signed(in_entry.desc[MATCH_DESC_W*i+:MATCH_DESC_W]));
    end
    dx_pos   <= DELTA_W'(own_x) - DELTA_W'(in_entry.x);
    dx_neg   <= DELTA_W'(in_entry.x) - DELTA_W'(own_x);
    dy_pos   <= DELTA_W'(own_y) - DELTA_W'(in_entry.y);
    dy_neg   <= DELTA_W'(in_entry.y) - DELTA_W'(own_y);
    lim_1    <= lim;
    lim_sq_1 <= lim_sq;
  end

  // Stage 2. A difference over the radius on either axis is out at once, so the squares
  // below need only LIM_W bits per axis.
  always_ff @(posedge clk) begin
    logic [DELTA_W-1:0] abs_x;
    logic [DELTA_W-1:0] abs_y;
    for (int i = 0; i < DESC_DIM; i++) sq[i] <= SQ_W'(diff[i] * diff[i]);
    abs_x = dx_pos[DELTA_W-1] ? dx_neg : dx_pos;
    abs_y = dy_pos[DELTA_W-1] ? dy_neg : dy_pos;
    mag_x <= MAG_W'(abs_x);
    mag_y <= MAG_W'(abs_y);
    far_2 <= (abs_x > DELTA_W'(lim_1)) || (abs_y > DELTA_W'(lim_1));
    lim_sq_2 <= lim_sq_1;
  end

  // Stage 3
  always_ff @(posedge clk) begin
    for (int i = 0; i < 32; i++) sum_3[i] <= (SQ_W + 1)'(sq[2*i]) + (SQ_W + 1)'(sq[2*i+1]);
    mag_x_sq <= MAG_SQ_W'(mag_x) * MAG_SQ_W'(mag_x);
    mag_y_sq <= MAG_SQ_W'(mag_y) * MAG_SQ_W'(mag_y);
    far_3 <= far_2;
    lim_sq_3 <= lim_sq_2;
  end

  // Stage 4
  always_ff @(posedge clk) begin
    for (int i = 0; i < 16; i++) sum_4[i] <= (SQ_W + 2)'(sum_3[2*i]) + (SQ_W + 2)'(sum_3[2*i+1]);
    rad_sq   <= RAD_SQ_W'(mag_x_sq) + RAD_SQ_W'(mag_y_sq);
    far_4    <= far_3;
    lim_sq_4 <= lim_sq_3;
  end

  // Stage 5
  always_ff @(posedge clk) begin
    for (int i = 0; i < 8; i++) sum_5[i] <= (SQ_W + 3)'(sum_4[2*i]) + (SQ_W + 3)'(sum_4[2*i+1]);
    in_radius[5] <= !far_4 && (rad_sq <= RAD_SQ_W'(lim_sq_4));
  end

  // Stages 6 to 8
  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) sum_6[i] <= (SQ_W + 4)'(sum_5[2*i]) + (SQ_W + 4)'(sum_5[2*i+1]);
    for (int i = 0; i < 2; i++) sum_7[i] <= (SQ_W + 5)'(sum_6[2*i]) + (SQ_W + 5)'(sum_6[2*i+1]);
    sum_8 <= (SQ_W + 6)'(sum_7[0]) + (SQ_W + 6)'(sum_7[1]);
  end

  assign out_valid = valid[STAGES];
  assign out_last  = last[STAGES];
  assign out_cand  = valid[STAGES] && in_radius[STAGES] && sign_ok[STAGES];
  assign out_dist  = MATCH_DIST_W'(sum_8);
  assign out_idx   = idx[STAGES];

endmodule
