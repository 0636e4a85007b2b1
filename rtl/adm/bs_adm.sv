// Admission of one stream's candidates. A candidate passes a six-stage pipeline that finds
// its grid cell and its window rows, then is admitted if its cell and frame are under their
// caps and its scale's queue has room. Frame tokens travel the same pipeline, so each frame
// is judged by its own epoch's settings, and an end of frame steps the threshold loop. While
// the grid of a new epoch is derived, whatever follows its start token waits in a short queue.
/* verilator lint_off UNUSEDPARAM */
// Frame limits come in through the configuration, and the scale queues are built for
// every scale, so these parameters are kept only for the common port list.
module bs_adm
  import bs_pkg::*;
  import bs_adm_pkg::*;
#(
    parameter int STREAM_ID   = 0,
    parameter int MAX_WIDTH   = 1280,
    parameter int MAX_HEIGHT  = 800,
    parameter bit OCTAVE2_EN  = 1'b1,
    parameter int QUEUE_DEPTH = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  bs_cfg_t       [       1:0] cfg,
           bs_cand_if.dst              cand,
           bs_th_if.src                th,
           bs_wm_if.mon                wm,
           bs_q_if.src                 q,
    output bs_adm_evt_t                evt,
    output logic          [RESP_W-1:0] threshold
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_CELLS = 16;
  localparam int BOUND_W = POS_W + 1;
  localparam int CAP_W = PTS_W + 1;
  localparam int CELL_IDX_W = 8;
  localparam int PROD_W = 35;
  localparam int QUOT_W = 20;
  localparam int TH_SUM_W = RESP_W + 2;
  localparam int DIFF_W = PTS_W + 1;
  localparam int HOLD_COUNT_W = $clog2(ADM_HOLD_DEPTH + 1);

  // Frame context
  logic                                        ctx_open;
  logic                                        ctx_any;
  logic     [        EPOCH_W-1:0]              ctx_epoch;
  logic     [    FRAME_NUM_W-1:0]              ctx_frame_num;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the admission and threshold fields of the frame's bank are used here
  bs_cfg_t                                     ctx_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Holding queue and the epoch seen at its output
  logic                                        feed_valid;
  bs_cand_t                                    feed_cand;
  logic                                        feed_tok_valid;
  bs_tok_t                                     feed_tok;
  logic     [   HOLD_COUNT_W-1:0]              hold_count;
  logic                                        feed_any;
  logic     [        EPOCH_W-1:0]              feed_epoch;
  logic                                        derive_start;

  // Grid
  logic                                        grid_busy;
  logic     [      MAX_CELLS-1:1][BOUND_W-1:0] col_bound;
  logic     [      MAX_CELLS-1:1][BOUND_W-1:0] row_bound;
  logic     [          CAP_W-1:0]              cell_cap;
  logic     [     NUM_SCALES-1:0][  POS_W-1:0] nrows;
  logic     [(1<<CELL_IDX_W)-1:0]              cell_fresh;
  logic     [          CAP_W-1:0]              count_rd;
  logic     [          PTS_W-1:0]              frame_count;

  // Pipeline stages 1 to 5
  logic s1_valid, s2_valid, s3_valid, s4_valid, s5_valid;
  bs_cand_t s1_cand, s2_cand, s3_cand, s4_cand, s5_cand;
  logic s1_tok_valid, s2_tok_valid, s3_tok_valid, s4_tok_valid, s5_tok_valid;
  bs_tok_t s1_tok, s2_tok, s3_tok, s4_tok, s5_tok;

  logic [PROD_W-1:0] s1_prod_hi;
  logic [PROD_W-1:0] s1_prod_lo;
  logic [MAX_CELLS-1:1] s1_col_ge;
  logic [MAX_CELLS-1:1] s1_row_ge;
  logic [QUOT_W-1:0] s2_part_hi;
  logic [10:0] s2_part_mid;
  logic s2_carry;
  logic [CELL_IDX_W-1:0] s2_cell;
  logic [CELL_IDX_W-1:0] s3_cell;
  logic s3_fresh;
  logic s3_stale;
  logic [QUOT_W-1:0] s3_quot;
  logic [CELL_IDX_W-1:0] s4_cell;
  logic s4_fresh;
  logic s4_stale;
  logic [ROW_W-1:0] s4_ori_top, s4_ori_bot, s4_desc_top, s4_desc_bot;
  logic [CELL_IDX_W-1:0] s5_cell;
  logic [CAP_W-1:0] s5_cell_count;

  // Cell count writes not yet seen by the read of the candidate in stage 4
  logic hist1_valid, hist2_valid;
  logic [CELL_IDX_W-1:0] hist1_cell, hist2_cell;
  logic [CAP_W-1:0] hist1_count, hist2_count;
  logic [ROW_W-1:0] s5_ori_top, s5_ori_bot, s5_desc_top, s5_desc_bot;

  // Decision
  logic cand_take;
  logic cell_full;
  logic frame_full;
  logic queue_full;
  logic admit;
  logic sof_take;
  logic epoch_take;
  logic eof_take;
  logic new_epoch;
  logic [NUM_SCALES-1:0] scale_full;
  adm_entry_t entry;
  bs_point_t [NUM_SCALES-1:0] heads;

  // Threshold loop
  logic [RESP_W-1:0] th_value;
  logic [FTAG_W-1:0] th_frame;
  logic signed [TH_SUM_W-1:0] low_gap;
  logic signed [TH_SUM_W-1:0] high_gap;
  logic [RESP_W-1:0] th_floor;
  logic step_valid;
  logic signed [DIFF_W-1:0] step_delta;
  logic [FTAG_W-1:0] step_frame;
  logic signed [TH_SUM_W-1:0] th_sum;

  assign ctx_cfg = cfg[ctx_epoch[0]];

  // Holding queue, stalled while the grid is derived
  bs_adm_hold #(
      .DEPTH(ADM_HOLD_DEPTH)
  ) u_hold (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (cand.valid),
      .in_cand      (cand.cand),
      .in_tok_valid (cand.tok_valid),
      .in_tok       (cand.tok),
      .stall        (grid_busy),
      .out_valid    (feed_valid),
      .out_cand     (feed_cand),
      .out_tok_valid(feed_tok_valid),
      .out_tok      (feed_tok),
      .count        (hold_count)
  );

  // A start token of a new epoch starts the grid as it enters stage 1. The epoch is tracked
  // here as well as in the frame context, which only sees the token five cycles later.
  assign derive_start = feed_tok_valid && !feed_tok.eof && !feed_tok.epoch_only &&
      (!feed_any || (feed_tok.epoch != feed_epoch));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_any   <= 1'b0;
      feed_epoch <= '0;
    end else if (feed_tok_valid && !feed_tok.eof) begin
      feed_any   <= 1'b1;
      feed_epoch <= feed_tok.epoch;
    end
  end

  // Stage 1: reciprocal products and cell bound compares
  function automatic logic [24:0] scale_recip(input logic [SCALE_W-1:0] scale);
    case (scale)
      2'd0: return 25'd8388608;
      2'd1: return 25'd5592406;
      2'd2: return 25'd4194304;
      default: return 25'd3355444;
    endcase
  endfunction

  logic [QUOT_W-1:0] dividend;
  assign dividend = {16'(feed_cand.y + 16'd8), 4'd0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_tok_valid <= 1'b0;
    end else begin
      s1_valid <= feed_valid;
      s1_tok_valid <= feed_tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_cand <= feed_cand;
    s1_tok <= feed_tok;
    s1_prod_hi <= PROD_W'(dividend[19:10]) * PROD_W'(scale_recip(feed_cand.scale));
    s1_prod_lo <= PROD_W'(dividend[9:0]) * PROD_W'(scale_recip(feed_cand.scale));
    for (int i = 1; i < MAX_CELLS; i++) begin
      s1_col_ge[i] <= col_bound[i] <= BOUND_W'(feed_cand.x[COORD_W-1:COORD_FRAC_W]);
      s1_row_ge[i] <= row_bound[i] <= BOUND_W'(feed_cand.y[COORD_W-1:COORD_FRAC_W]);
    end
  end

  // Stage 2: low half of the quotient sum, cell index
  function automatic logic [3:0] count_ones(input logic [MAX_CELLS-1:1] bits);
    logic [3:0] total;
    total = '0;
    for (int i = 1; i < MAX_CELLS; i++) begin
      total = total + 4'(bits[i]);
    end
    return total;
  endfunction

  logic [24:0] low_sum;
  assign low_sum = {1'b0, s1_prod_hi[13:0], 10'd0} + {1'b0, s1_prod_lo[23:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_tok_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
      s2_tok_valid <= s1_tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_cand <= s1_cand;
    s2_tok <= s1_tok;
    s2_part_hi <= s1_prod_hi[33:14];
    s2_part_mid <= s1_prod_lo[34:24];
    s2_carry <= low_sum[24];
    s2_cell <= {count_ones(s1_row_ge), count_ones(s1_col_ge)};
  end

  // Stage 3: quotient, product bits 43 to 24
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_tok_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s3_tok_valid <= s2_tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_cand  <= s2_cand;
    s3_tok   <= s2_tok;
    s3_cell  <= s2_cell;
    s3_quot  <= s2_part_hi + QUOT_W'(s2_part_mid) + QUOT_W'(s2_carry);
    s3_fresh <= cell_fresh[s2_cell];
  end

  // A start of frame taken while a candidate's count is being read leaves it with the
  // old frame's count and freshness, so that count is dropped at stage 5.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_stale <= 1'b0;
      s4_stale <= 1'b0;
    end else begin
      s3_stale <= sof_take;
      s4_stale <= s3_stale || sof_take;
    end
  end

  // Stage 4: window rows, v = quotient - 256 in 1/256 rows
  logic signed [QUOT_W:0] quot_pos;
  logic signed [QUOT_W:0] quot_floor;
  logic signed [QUOT_W:0] desc_low;
  logic signed [QUOT_W:0] desc_high;
  assign quot_pos   = $signed({2'b0, s3_quot[QUOT_W-2:0]});
  assign quot_floor = quot_pos >>> FRAC_W;
  assign desc_low   = (quot_pos - (QUOT_W + 1)'(DESC_RADIUS_Q + 256)) >>> FRAC_W;
  assign desc_high  = (quot_pos + (QUOT_W + 1)'(DESC_RADIUS_Q)) >>> FRAC_W;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_tok_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
      s4_tok_valid <= s3_tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_cand <= s3_cand;
    s4_tok <= s3_tok;
    s4_cell <= s3_cell;
    s4_fresh <= s3_fresh;
    s4_ori_top <= ROW_W'(quot_floor - (QUOT_W + 1)'(8));
    s4_ori_bot <= ROW_W'(quot_floor + (QUOT_W + 1)'(7));
    s4_desc_top <= ROW_W'(desc_low);
    s4_desc_bot <= ROW_W'(desc_high);
  end

  // Stage 5 input: cell count, forwarded from the last three decisions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s5_tok_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
      s5_tok_valid <= s4_tok_valid;
    end
  end

  always_ff @(posedge clk) begin
    s5_cand <= s4_cand;
    s5_tok <= s4_tok;
    s5_cell <= s4_cell;
    s5_ori_top <= s4_ori_top;
    s5_ori_bot <= s4_ori_bot;
    s5_desc_top <= s4_desc_top;
    s5_desc_bot <= s4_desc_bot;
    if (sof_take) begin
      s5_cell_count <= '0;
    end else if (admit && (s5_cell == s4_cell)) begin
      s5_cell_count <= s5_cell_count + 1'b1;
    end else if (hist1_valid && (hist1_cell == s4_cell)) begin
      s5_cell_count <= hist1_count;
    end else if (hist2_valid && (hist2_cell == s4_cell)) begin
      s5_cell_count <= hist2_count;
    end else if (s4_stale || !s4_fresh) begin
      s5_cell_count <= '0;
    end else begin
      s5_cell_count <= count_rd;
    end
  end

  // Write history for forwarding, emptied by a start of frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist1_valid <= 1'b0;
      hist2_valid <= 1'b0;
    end else begin
      hist1_valid <= admit;
      hist2_valid <= hist1_valid && !sof_take;
    end
  end

  always_ff @(posedge clk) begin
    hist1_cell  <= s5_cell;
    hist1_count <= s5_cell_count + 1'b1;
    hist2_cell  <= hist1_cell;
    hist2_count <= hist1_count;
  end

  // Cell counts, read in stage 2 and written by the decision. They are as wide as the
  // cap, which also takes the array past the size that is built from flops.
  bs_ram_1r1w #(
      .DEPTH (1 << CELL_IDX_W),
      .WIDTH (CAP_W),
      .RD_LAT(2)
  ) u_cell_ram (
      .clk    (clk),
      .wr_en  (admit),
      .wr_addr(s5_cell),
      .wr_data(s5_cell_count + 1'b1),
      .rd_en  (s2_valid),
      .rd_addr(s2_cell),
      .rd_data(count_rd)
  );

  // Stage 5: decision
  assign sof_take = s5_tok_valid && !s5_tok.eof && !s5_tok.epoch_only;
  assign epoch_take = s5_tok_valid && s5_tok.epoch_only;
  assign eof_take = s5_tok_valid && s5_tok.eof;
  assign cand_take = s5_valid && ctx_open;
  assign cell_full = s5_cell_count >= cell_cap;
  assign frame_full = frame_count >= ctx_cfg.max_pts;
  assign queue_full = scale_full[s5_cand.scale];
  assign admit = cand_take && !cell_full && !frame_full && !queue_full;
  assign new_epoch = !ctx_any || (s5_tok.epoch != ctx_epoch);

  function automatic logic [ROW_W-1:0] clamp_row(input logic [ROW_W-1:0] row,
                                                 input logic signed [ROW_W-1:0] low,
                                                 input logic [POS_W-1:0] high);
    if ($signed(row) < low) begin
      return low;
    end else if ($signed(row) > $signed({1'b0, high})) begin
      return {1'b0, high};
    end
    return row;
  endfunction

  always_comb begin
    entry.epoch = ctx_epoch;
    entry.frame = s5_cand.frame;
    entry.frame_num = ctx_frame_num;
    entry.x = s5_cand.x;
    entry.y = s5_cand.y;
    entry.sigma = s5_cand.sigma;
    entry.response = s5_cand.response;
    entry.lap_sign = s5_cand.lap_sign;
    entry.ori_top = clamp_row(s5_ori_top, ROW_W'(0), nrows[s5_cand.scale]);
    entry.ori_bot = clamp_row(s5_ori_bot, ROW_W'(0), nrows[s5_cand.scale]);
    entry.desc_top = clamp_row(s5_desc_top, -ROW_W'(1), nrows[s5_cand.scale]);
    entry.desc_bot = clamp_row(s5_desc_bot, -ROW_W'(1), nrows[s5_cand.scale]);
  end

  // Frame context and counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_open <= 1'b0;
      ctx_any <= 1'b0;
      ctx_epoch <= '0;
      ctx_frame_num <= '0;
      frame_count <= '0;
      cell_fresh <= '0;
    end else begin
      if (admit) begin
        frame_count <= frame_count + 1'b1;
        cell_fresh[s5_cell] <= 1'b1;
      end
      if (sof_take) begin
        ctx_open <= 1'b1;
        ctx_any <= 1'b1;
        ctx_epoch <= s5_tok.epoch;
        ctx_frame_num <= s5_tok.frame_num;
        frame_count <= '0;
        cell_fresh <= '0;
      end
      if (epoch_take) begin
        ctx_any   <= 1'b1;
        ctx_epoch <= s5_tok.epoch;
      end
    end
  end

  // A bank is written only when its epoch begins, so the grid of a frame that continues
  // its epoch is the one already derived.
  bs_adm_grid u_grid (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (derive_start),
      .width    (cfg[feed_tok.epoch[0]].width),
      .height   (cfg[feed_tok.epoch[0]].height),
      .grid_x   (cfg[feed_tok.epoch[0]].grid_x),
      .grid_y   (cfg[feed_tok.epoch[0]].grid_y),
      .max_pts  (cfg[feed_tok.epoch[0]].max_pts),
      .busy     (grid_busy),
      .col_bound(col_bound),
      .row_bound(row_bound),
      .cell_cap (cell_cap),
      .nrows    (nrows)
  );

  // Queues
  bs_adm_queue #(
      .STREAM_ID  (STREAM_ID),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_en     (admit),
      .wr_scale  (s5_cand.scale),
      .wr_entry  (entry),
      .pop       (q.pop),
      .fbase     (wm.fbase),
      .full      (scale_full),
      .head_valid(q.head_valid),
      .head      (heads)
  );

  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head
    assign q.head[s] = heads[s];
  end

  // Events, one cycle after the decision
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
      q.admit <= 1'b0;
      q.admit_frame <= '0;
      q.admit_epoch <= '0;
      q.sof <= 1'b0;
      q.sof_frame <= '0;
      q.sof_epoch <= '0;
      q.eof <= 1'b0;
      q.eof_frame <= '0;
    end else begin
      evt.candidate <= cand_take;
      evt.admitted <= admit;
      evt.rej_cell <= cand_take && cell_full;
      evt.rej_frame <= cand_take && !cell_full && frame_full;
      evt.rej_queue <= cand_take && !cell_full && !frame_full && queue_full;
      q.admit <= admit;
      q.admit_frame <= s5_cand.frame;
      q.admit_epoch <= ctx_epoch;
      q.sof <= sof_take || epoch_take;
      q.sof_frame <= s5_tok.frame;
      q.sof_epoch <= s5_tok.epoch;
      q.eof <= eof_take;
      q.eof_frame <= s5_tok.frame;
    end
  end

  // Threshold loop: limits relative to the current threshold are kept ready, so the
  // update needs one add and two compares side by side.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_gap  <= '0;
      high_gap <= '0;
      th_floor <= '0;
    end else begin
      low_gap  <= $signed({2'b0, ctx_cfg.th_min}) - $signed({2'b0, th_value});
      high_gap <= $signed({2'b0, ctx_cfg.th_max}) - $signed({2'b0, th_value});
      th_floor <= (ctx_cfg.th_min > ctx_cfg.th_max) ? ctx_cfg.th_max : ctx_cfg.th_min;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      step_delta <= '0;
      step_frame <= '0;
    end else begin
      step_valid <= eof_take;
      step_delta <= ($signed(
          {1'b0, frame_count + PTS_W'(admit)}
      ) - $signed(
          {1'b0, ctx_cfg.min_pts}
      )) >>> ctx_cfg.th_gain;
      step_frame <= s5_tok.frame + 1'b1;
    end
  end

  assign th_sum = $signed({2'b0, th_value}) + TH_SUM_W'(step_delta);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      th_value <= '0;
      th_frame <= '0;
    end else if (sof_take && new_epoch) begin
      th_value <= cfg[s5_tok.epoch[0]].th_init;
      th_frame <= s5_tok.frame;
    end else if (step_valid) begin
      th_frame <= step_frame;
      if (TH_SUM_W'(step_delta) > high_gap) begin
        th_value <= ctx_cfg.th_max;
      end else if (TH_SUM_W'(step_delta) < low_gap) begin
        th_value <= th_floor;
      end else begin
        th_value <= th_sum[RESP_W-1:0];
      end
    end
  end

  assign th.threshold = th_value;
  assign th.frame = th_frame;
  assign threshold = th_value;

  /* verilator lint_off UNUSEDSIGNAL */
  // Geometry limits come from the configuration, and the frame tag of a candidate
  // is taken from the candidate itself.
  logic unused;
  assign unused = ^{s5_tok.truncated, s5_tok.rows, wm.sii_any, wm.sii_newest,
                    wm.sii_oldest, wm.haar_any, wm.haar_newest, wm.haar_oldest, wm.haar_age,
                    wm.fbase_valid, wm.closed, wm.last_seq, s3_quot[QUOT_W-1],
                    s1_prod_hi[PROD_W-1:34], low_sum[23:0], th_sum[TH_SUM_W-1:RESP_W],
                    desc_low[QUOT_W:ROW_W], desc_high[QUOT_W:ROW_W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
