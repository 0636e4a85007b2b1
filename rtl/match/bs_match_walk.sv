// Walker of the compare engine. A query reads its own entry, then the heads of its walked
// buckets one per cycle, then visits the entries of those buckets newest first at one per
// clock. The two chains of a bucket are taken in turn, so a link is used two cycles after
// its read, and the next bucket starts in the cycle after the last visit of the one before.
module bs_match_walk
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH = 1280,
    parameter int MAX_HEIGHT = 800,
    parameter int MATCH_PTS = 2560,
    localparam int ER_ADDR_W = $clog2(MATCH_REGIONS * MATCH_PTS),
    localparam int BX_W = bucket_x_w(MAX_WIDTH),
    localparam int BY_W = bucket_y_w(MAX_HEIGHT),
    localparam int HR_ADDR_W = MREGION_W + BY_W + BX_W,
    localparam int LIM_W = COORD_FRAC_W + MATCH_SHIFT_MAX + 1,
    localparam int LIM_SQ_W = 2 * LIM_W - 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  bs_cfg_t    [  NUM_STREAMS-1:0][1:0] cfg,
    input  logic                                q_valid,
    output logic                                q_ready,
    input  query_t                              q,
    input  logic                                room,
    output logic                                er_en,
    output logic       [     STREAM_W-1:0]      er_stream,
    output logic       [    ER_ADDR_W-1:0]      er_addr,
    input  entry_row_t                          er_data,
    output logic                                hr_en,
    output logic       [     STREAM_W-1:0]      hr_stream,
    output logic       [    HR_ADDR_W-1:0]      hr_addr,
    input  head_row_t                           hr_data,
    output logic       [      COORD_W-1:0]      own_x,
    output logic       [      COORD_W-1:0]      own_y,
    output logic                                own_sign,
    output logic       [      DESC8_W-1:0]      own_desc,
    output logic                                cmp_sign_en,
    output logic       [        LIM_W-1:0]      cmp_lim,
    output logic       [     LIM_SQ_W-1:0]      cmp_lim_sq,
    output logic                                vis_valid,
    output logic                                vis_last,
    output logic                                ctx_valid,
    output logic       [     STREAM_W-1:0]      ctx_stream,
    output logic       [   RING_IDX_W-1:0]      ctx_ring_idx,
    output logic       [  FRAME_NUM_W-1:0]      ctx_frame_num,
    output logic                                ctx_no_prev,
    output logic                                ctx_prev_cut,
    output logic                                ctx_capped,
    output logic       [MATCH_RATIO_W-1:0]      ctx_ratio,
    output logic                                accept,
    output logic                                walking
);
  localparam int HEAD_FIFO_DEPTH = 8;
  localparam int HF_PTR_W = $clog2(HEAD_FIFO_DEPTH);
  localparam int HF_COUNT_W = HF_PTR_W + 1;
  localparam int BUCKET_FRAC_W = COORD_FRAC_W + MATCH_SHIFT_MAX;

  typedef enum logic [2:0] {
    W_IDLE,
    W_OWN_READ,
    W_OWN_WAIT,
    W_OWN_DATA,
    W_WALK
  } walk_state_e;

  // Settings of the query, taken at its start
  typedef struct packed {
    logic                      sign_en;
    logic [MATCH_SHIFT_W-1:0]  shift;
    logic [MATCH_RADIUS_W-1:0] radius;
    logic [MATCH_VISIT_W-1:0]  visit_max;
    logic [MATCH_RATIO_W-1:0]  ratio;
  } walk_set_t;

  function automatic logic [ER_ADDR_W-1:0] region_base(input logic [MREGION_W-1:0] region);
    return ER_ADDR_W'(32'(region) * MATCH_PTS);
  endfunction

  walk_state_e                               state;
  logic        [     STREAM_W-1:0]           q_stream;
  logic        [  FRAME_NUM_W-1:0]           q_frame_num;
  logic                                      q_prev_valid;
  logic                                      q_prev_cut;
  logic        [    MREGION_W-1:0]           p_region;
  walk_set_t                                 set;
  logic        [    ER_ADDR_W-1:0]           own_addr;
  logic        [    ER_ADDR_W-1:0]           prev_base;
  logic        [   RING_IDX_W-1:0]           own_ring_idx;
  logic        [        LIM_W-1:0]           lim;
  logic        [     LIM_SQ_W-1:0]           lim_sq;
  logic        [        LIM_W-1:0]           edge_low;
  logic        [        LIM_W-1:0]           span;

  // Bucket grid of the query
  logic        [              8:0]           mask;
  logic        [              2:0]           row_ok;
  logic        [              2:0]           col_ok;
  logic        [              2:0][BY_W-1:0] rows;
  logic        [              2:0][BX_W-1:0] cols;
  logic        [              3:0]           pick;
  logic        [              8:0]           pick_bit;
  logic        [              1:0]           pick_row;
  logic        [              1:0]           pick_col;

  // Head reads in flight and buffered heads
  logic                                      read_d1;
  logic                                      read_d2;
  head_row_t                                 hf_mem        [HEAD_FIFO_DEPTH];
  logic        [     HF_PTR_W-1:0]           hf_wr;
  logic        [     HF_PTR_W-1:0]           hf_rd;
  logic        [   HF_COUNT_W-1:0]           hf_count;
  logic        [   HF_COUNT_W-1:0]           hf_count_next;
  logic                                      hf_push;
  logic                                      hf_pop;

  // Bucket being visited
  logic        [     MCOUNT_W-1:0]           cur_left;
  logic        [     MCOUNT_W-1:0]           cur_left_next;
  logic        [      MSLOT_W-1:0]           cur_h1;
  logic                                      cur_use_h1;
  logic        [MATCH_VISIT_W-1:0]           budget;
  logic        [MATCH_VISIT_W-1:0]           budget_next;
  logic                                      capped;

  logic                                      walk;
  logic                                      arrive;
  logic                                      from_cur;
  logic                                      from_fifo;
  logic                                      from_arrive;
  logic                                      visit;
  logic                                      start_bucket;
  head_row_t                                 start_head;
  logic        [      MSLOT_W-1:0]           visit_slot;
  logic                                      spill;
  logic                                      heads_done;
  logic                                      done;
  logic                                      last_d1;
  logic                                      visit_d1;

  // Settings of every stream padded to the full stream count
  bs_cfg_t     [  MAX_STREAMS-1:0][     1:0] cfg_all;
  // Only the match fields of the settings are used here
  /* verilator lint_off UNUSEDSIGNAL */
  bs_cfg_t                                   q_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    cfg_all = '0;
    for (int k = 0; k < NUM_STREAMS; k++) cfg_all[k] = cfg[k];
  end

  assign q_cfg   = cfg_all[q.stream][q.epoch[0]];
  assign q_ready = rst_n && (state == W_IDLE) && room;
  assign accept  = q_valid && q_ready;
  assign walking = (state != W_IDLE);

  // Query start
  always_ff @(posedge clk) begin
    if (accept) begin
      logic [MATCH_RADIUS_W-1:0] bucket_px;
      bucket_px = MATCH_RADIUS_W'(1) << q_cfg.match_shift;
      q_stream <= q.stream;
      q_frame_num <= q.frame_num;
      q_prev_valid <= q.prev_valid;
      q_prev_cut <= q.prev_cut;
      p_region <= q.p_region;
      own_addr <= ER_ADDR_W'(32'(region_base(q.q_region)) + 32'(q.q_slot));
      prev_base <= region_base(q.p_region);
      set.sign_en <= q_cfg.match_sign;
      set.shift <= q_cfg.match_shift;
      set.radius <= (q_cfg.match_radius > bucket_px) ? bucket_px : q_cfg.match_radius;
      set.visit_max <= q_cfg.match_visit_max;
      set.ratio <= q_cfg.match_ratio;
    end
  end

  // Radius limits in 12.4 units, one cycle after the start
  always_ff @(posedge clk) begin
    if (state == W_OWN_READ) begin
      lim <= LIM_W'(set.radius) << COORD_FRAC_W;
      lim_sq <= LIM_SQ_W'(set.radius) * LIM_SQ_W'(set.radius) << (2 * COORD_FRAC_W);
      edge_low <= span - (LIM_W'(set.radius) << COORD_FRAC_W);
    end
  end

  assign span = LIM_W'(1) << (COORD_FRAC_W + 32'(set.shift));

  // Own entry and the walked buckets
  always_comb begin
    logic [COORD_W-1:0] bx;
    logic [COORD_W-1:0] by;
    logic [BUCKET_FRAC_W-1:0] frac_x;
    logic [BUCKET_FRAC_W-1:0] frac_y;
    logic [BUCKET_FRAC_W-1:0] frac_mask;
    frac_mask = BUCKET_FRAC_W'(span - 1'b1);
    bx = er_data.x >> (COORD_FRAC_W + 32'(set.shift));
    by = er_data.y >> (COORD_FRAC_W + 32'(set.shift));
    frac_x = BUCKET_FRAC_W'(er_data.x) & frac_mask;
    frac_y = BUCKET_FRAC_W'(er_data.y) & frac_mask;
    col_ok = {LIM_W'(frac_x) >= edge_low, 1'b1, (bx != '0) && (LIM_W'(frac_x) < lim)};
    row_ok = {LIM_W'(frac_y) >= edge_low, 1'b1, (by != '0) && (LIM_W'(frac_y) < lim)};
    for (int d = 0; d < 3; d++) begin
      cols[d] = BX_W'(bx) + BX_W'(d) - BX_W'(1);
      rows[d] = BY_W'(by) + BY_W'(d) - BY_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (state == W_OWN_DATA) begin
      own_x <= er_data.x;
      own_y <= er_data.y;
      own_sign <= er_data.sign;
      own_desc <= er_data.desc;
      own_ring_idx <= er_data.ring_idx;
      cmp_sign_en <= set.sign_en;
      cmp_lim <= lim;
      cmp_lim_sq <= lim_sq;
    end
  end

  // Head reads in walk order: rows by - 1 to by + 1, columns bx - 1 to bx + 1 in each
  logic [2:0][BY_W-1:0] walk_rows;
  logic [2:0][BX_W-1:0] walk_cols;

  always_ff @(posedge clk) begin
    if (state == W_OWN_DATA) begin
      walk_rows <= rows;
      walk_cols <= cols;
    end
  end

  always_comb begin
    pick = '0;
    for (int j = 8; j >= 0; j--) begin
      if (mask[j]) pick = 4'(j);
    end
    pick_bit = 9'b1 << pick;
    unique case (pick)
      4'd0, 4'd1, 4'd2: pick_row = 2'd0;
      4'd3, 4'd4, 4'd5: pick_row = 2'd1;
      default:          pick_row = 2'd2;
    endcase
    unique case (pick)
      4'd0, 4'd3, 4'd6: pick_col = 2'd0;
      4'd1, 4'd4, 4'd7: pick_col = 2'd1;
      default:          pick_col = 2'd2;
    endcase
  end

  assign walk = (state == W_WALK);
  assign hr_en = walk && (mask != '0);
  assign hr_stream = q_stream;
  assign hr_addr = {p_region, walk_rows[pick_row], walk_cols[pick_col]};

  // Visit choice: the current bucket, else the oldest buffered head, else the head
  // arriving now
  assign arrive = read_d2 && (hr_data.count != '0);
  assign from_cur = walk && (budget != '0) && (cur_left != '0);
  assign from_fifo = walk && (budget != '0) && (cur_left == '0) && (hf_count != '0);
  assign from_arrive = walk && (budget != '0) && (cur_left == '0) && (hf_count == '0) && arrive;
  assign visit = from_cur || from_fifo || from_arrive;
  assign start_bucket = from_fifo || from_arrive;
  assign start_head = from_fifo ? hf_mem[hf_rd] : hr_data;
  assign budget_next = budget - MATCH_VISIT_W'(visit);

  always_comb begin
    if (start_bucket) begin
      visit_slot = start_head.h0;
    end else if (cur_use_h1) begin
      visit_slot = cur_h1;
    end else begin
      visit_slot = er_data.link;
    end
  end

  always_comb begin
    if (start_bucket) begin
      cur_left_next = start_head.count - 1'b1;
    end else begin
      cur_left_next = cur_left - MCOUNT_W'(from_cur);
    end
  end

  // A head that can no longer be visited is not buffered, it only marks the walk capped
  assign hf_pop = from_fifo;
  assign hf_push = arrive && !from_arrive && (budget_next != '0);
  assign hf_count_next = hf_count + HF_COUNT_W'(hf_push) - HF_COUNT_W'(hf_pop);
  assign spill = walk && (budget_next == '0) &&
      ((cur_left_next != '0) || (hf_count_next != '0) || (arrive && !from_arrive));

  // The walk ends in the cycle of its last read, so the next query can start at once
  assign heads_done = (mask == '0) && !read_d1;
  assign done = walk && heads_done &&
      ((budget_next == '0) || ((cur_left_next == '0) && (hf_count_next == '0)));

  assign er_en = (state == W_OWN_READ) || visit;
  assign er_stream = q_stream;
  // Slots are below MATCH_PTS, so the sum fits ER_ADDR_W at every build size
  assign er_addr = (state == W_OWN_READ) ? own_addr : ER_ADDR_W'(32'(prev_base) + 32'(visit_slot));

  always_ff @(posedge clk) begin
    if (hf_push) begin
      hf_mem[hf_wr] <= hr_data;
    end
    if (start_bucket) begin
      cur_h1 <= start_head.h1;
    end
  end

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= W_IDLE;
      mask       <= '0;
      read_d1    <= 1'b0;
      read_d2    <= 1'b0;
      hf_wr      <= '0;
      hf_rd      <= '0;
      hf_count   <= '0;
      cur_left   <= '0;
      cur_use_h1 <= 1'b0;
      budget     <= '0;
      capped     <= 1'b0;
      visit_d1   <= 1'b0;
      vis_valid  <= 1'b0;
      last_d1    <= 1'b0;
      vis_last   <= 1'b0;
    end else begin
      read_d1   <= hr_en;
      read_d2   <= read_d1;
      visit_d1  <= visit;
      vis_valid <= visit_d1;
      last_d1   <= done;
      vis_last  <= last_d1;

      unique case (state)
        W_IDLE: begin
          if (accept) state <= W_OWN_READ;
        end
        W_OWN_READ: state <= W_OWN_WAIT;
        W_OWN_WAIT: state <= W_OWN_DATA;
        W_OWN_DATA: begin
          state <= W_WALK;
          for (int r = 0; r < 3; r++) begin
            for (int c = 0; c < 3; c++) begin
              mask[3*r+c] <= q_prev_valid && row_ok[r] && col_ok[c];
            end
          end
          budget   <= set.visit_max;
          capped   <= 1'b0;
          cur_left <= '0;
          hf_wr    <= '0;
          hf_rd    <= '0;
          hf_count <= '0;
        end
        W_WALK: begin
          if (hr_en) mask <= mask & ~pick_bit;
          if (done) state <= W_IDLE;
          budget <= budget_next;
          capped <= capped || spill;
          cur_left <= cur_left_next;
          cur_use_h1 <= start_bucket;
          if (hf_push) hf_wr <= hf_wr + 1'b1;
          if (hf_pop) hf_rd <= hf_rd + 1'b1;
          hf_count <= hf_count_next;
        end
        default: state <= W_IDLE;
      endcase
    end
  end

  // Query context for the entry, given with the end of the walk
  assign ctx_valid     = done;
  assign ctx_stream    = q_stream;
  assign ctx_ring_idx  = own_ring_idx;
  assign ctx_frame_num = q_frame_num;
  assign ctx_no_prev   = !q_prev_valid;
  assign ctx_prev_cut  = q_prev_cut;
  assign ctx_capped    = capped || spill;
  assign ctx_ratio     = set.ratio;

endmodule
