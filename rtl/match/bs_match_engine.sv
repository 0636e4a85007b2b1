// Compare engine of the matcher: walker, distance pipeline and best stage. One query walks
// at a time and visits one stored keypoint per clock, and its entry leaves through a
// four-place FIFO. A query is taken only while the FIFO has a place for it and for every
// query already in the engine.
module bs_match_engine
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter  int NUM_STREAMS = 4,
    parameter  int MAX_WIDTH   = 1280,
    parameter  int MAX_HEIGHT  = 800,
    parameter  int MATCH_PTS   = 2560,
    localparam int ER_ADDR_W   = $clog2(MATCH_REGIONS * MATCH_PTS),
    localparam int HR_ADDR_W   = MREGION_W + bucket_y_w(MAX_HEIGHT) + bucket_x_w(MAX_WIDTH)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  bs_cfg_t         [NUM_STREAMS-1:0][1:0] cfg,
    input  logic                                   q_valid,
    output logic                                   q_ready,
    input  query_t                                 q,
    output logic                                   er_en,
    output logic            [   STREAM_W-1:0]      er_stream,
    output logic            [  ER_ADDR_W-1:0]      er_addr,
    input  entry_row_t                             er_data,
    output logic                                   hr_en,
    output logic            [   STREAM_W-1:0]      hr_stream,
    output logic            [  HR_ADDR_W-1:0]      hr_addr,
    input  head_row_t                              hr_data,
           bs_mentry_if.src                        entry,
    output logic                                   walking,
    output logic                                   idle
);
  localparam int LIM_W = COORD_FRAC_W + MATCH_SHIFT_MAX + 1;
  localparam int LIM_SQ_W = 2 * LIM_W - 1;

  logic                     room;
  logic                     accept;
  logic [      COORD_W-1:0] own_x;
  logic [      COORD_W-1:0] own_y;
  logic                     own_sign;
  logic [      DESC8_W-1:0] own_desc;
  logic                     cmp_sign_en;
  logic [        LIM_W-1:0] cmp_lim;
  logic [     LIM_SQ_W-1:0] cmp_lim_sq;
  logic                     vis_valid;
  logic                     vis_last;
  logic                     ctx_valid;
  logic [     STREAM_W-1:0] ctx_stream;
  logic [   RING_IDX_W-1:0] ctx_ring_idx;
  logic [  FRAME_NUM_W-1:0] ctx_frame_num;
  logic                     ctx_no_prev;
  logic                     ctx_prev_cut;
  logic                     ctx_capped;
  logic [MATCH_RATIO_W-1:0] ctx_ratio;
  logic                     dist_valid;
  logic                     dist_last;
  logic                     dist_cand;
  logic [ MATCH_DIST_W-1:0] dist_value;
  logic [   RING_IDX_W-1:0] dist_idx;

  bs_match_walk #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .MATCH_PTS  (MATCH_PTS)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .q_valid      (q_valid),
      .q_ready      (q_ready),
      .q            (q),
      .room         (room),
      .er_en        (er_en),
      .er_stream    (er_stream),
      .er_addr      (er_addr),
      .er_data      (er_data),
      .hr_en        (hr_en),
      .hr_stream    (hr_stream),
      .hr_addr      (hr_addr),
      .hr_data      (hr_data),
      .own_x        (own_x),
      .own_y        (own_y),
      .own_sign     (own_sign),
      .own_desc     (own_desc),
      .cmp_sign_en  (cmp_sign_en),
      .cmp_lim      (cmp_lim),
      .cmp_lim_sq   (cmp_lim_sq),
      .vis_valid    (vis_valid),
      .vis_last     (vis_last),
      .ctx_valid    (ctx_valid),
      .ctx_stream   (ctx_stream),
      .ctx_ring_idx (ctx_ring_idx),
      .ctx_frame_num(ctx_frame_num),
      .ctx_no_prev  (ctx_no_prev),
      .ctx_prev_cut (ctx_prev_cut),
      .ctx_capped   (ctx_capped),
      .ctx_ratio    (ctx_ratio),
      .accept       (accept),
      .walking      (walking)
  );

  bs_match_dist u_dist (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vis_valid),
      .in_last  (vis_last),
      .in_entry (er_data),
      .own_x    (own_x),
      .own_y    (own_y),
      .own_sign (own_sign),
      .own_desc (own_desc),
      .sign_en  (cmp_sign_en),
      .lim      (cmp_lim),
      .lim_sq   (cmp_lim_sq),
      .out_valid(dist_valid),
      .out_last (dist_last),
      .out_cand (dist_cand),
      .out_dist (dist_value),
      .out_idx  (dist_idx)
  );

  bs_match_best u_best (
      .clk          (clk),
      .rst_n        (rst_n),
      .take         (accept),
      .room         (room),
      .idle         (idle),
      .in_valid     (dist_valid),
      .in_last      (dist_last),
      .in_cand      (dist_cand),
      .in_dist      (dist_value),
      .in_idx       (dist_idx),
      .ctx_valid    (ctx_valid),
      .ctx_stream   (ctx_stream),
      .ctx_ring_idx (ctx_ring_idx),
      .ctx_frame_num(ctx_frame_num),
      .ctx_no_prev  (ctx_no_prev),
      .ctx_prev_cut (ctx_prev_cut),
      .ctx_capped   (ctx_capped),
      .ctx_ratio    (ctx_ratio),
      .entry        (entry)
  );

endmodule
