// Best stage of the compare engine. It keeps best and second best in visit order, counts
// the candidates, builds the entry two cycles after the query's last visit and queues it
// for the writer. Places in the entry FIFO are reserved when a query starts, so nothing
// upstream of the FIFO ever waits.
module bs_match_best
  import bs_pkg::*;
  import bs_match_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                take,
    output logic                                room,
    output logic                                idle,
    input  logic                                in_valid,
    input  logic                                in_last,
    input  logic                                in_cand,
    input  logic            [ MATCH_DIST_W-1:0] in_dist,
    input  logic            [   RING_IDX_W-1:0] in_idx,
    input  logic                                ctx_valid,
    input  logic            [     STREAM_W-1:0] ctx_stream,
    input  logic            [   RING_IDX_W-1:0] ctx_ring_idx,
    input  logic            [  FRAME_NUM_W-1:0] ctx_frame_num,
    input  logic                                ctx_no_prev,
    input  logic                                ctx_prev_cut,
    input  logic                                ctx_capped,
    input  logic            [MATCH_RATIO_W-1:0] ctx_ratio,
           bs_mentry_if.src                     entry
);
  localparam int CTX_DEPTH = ENTRY_FIFO_DEPTH;
  localparam int PTR_W = $clog2(ENTRY_FIFO_DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int COUNT_MAX = 255;
  localparam int PRODUCT_W = MATCH_DIST_W + MATCH_RATIO_W;
  localparam logic [31:0] NO_DIST = '1;

  typedef struct packed {
    logic [STREAM_W-1:0]      stream;
    logic [RING_IDX_W-1:0]    ring_idx;
    logic [FRAME_NUM_W-1:0]   frame_num;
    logic                     no_prev;
    logic                     prev_cut;
    logic                     capped;
    logic [MATCH_RATIO_W-1:0] ratio;
  } query_ctx_t;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    bs_match_entry_t     entry;
  } fifo_word_t;

  // Running best and second best of the query in the pipeline
  logic                          has_best;
  logic                          has_second;
  logic       [MATCH_DIST_W-1:0] best;
  logic       [MATCH_DIST_W-1:0] second;
  logic       [  RING_IDX_W-1:0] best_idx;
  logic       [             7:0] count;

  logic                          upd_has_best;
  logic                          upd_has_second;
  logic       [MATCH_DIST_W-1:0] upd_best;
  logic       [MATCH_DIST_W-1:0] upd_second;
  logic       [  RING_IDX_W-1:0] upd_best_idx;
  logic       [             7:0] upd_count;

  // Final values of a query, then with its ratio product
  logic                          fin_valid;
  logic                          fin_has_best;
  logic                          fin_has_second;
  logic       [MATCH_DIST_W-1:0] fin_best;
  logic       [MATCH_DIST_W-1:0] fin_second;
  logic       [  RING_IDX_W-1:0] fin_best_idx;
  logic       [             7:0] fin_count;

  logic                          out_valid;
  logic                          out_has_best;
  logic                          out_has_second;
  logic       [MATCH_DIST_W-1:0] out_best;
  logic       [MATCH_DIST_W-1:0] out_second;
  logic       [  RING_IDX_W-1:0] out_best_idx;
  logic       [             7:0] out_count;
  logic       [   PRODUCT_W-1:0] out_product;
  // The ratio of a finished query is used through its product
  /* verilator lint_off UNUSEDSIGNAL */
  query_ctx_t                    out_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // Query contexts and the entry FIFO
  query_ctx_t                    ctx_mem        [       CTX_DEPTH];
  logic       [       PTR_W-1:0] ctx_wr;
  logic       [       PTR_W-1:0] ctx_rd;
  logic       [     COUNT_W-1:0] ctx_count;
  query_ctx_t                    ctx_in;

  fifo_word_t                    fifo_mem       [ENTRY_FIFO_DEPTH];
  fifo_word_t                    fifo_in;
  logic       [       PTR_W-1:0] fifo_wr;
  logic       [       PTR_W-1:0] fifo_rd;
  logic       [     COUNT_W-1:0] fifo_count;
  logic                          fifo_push;
  logic                          fifo_pop;
  logic       [     COUNT_W-1:0] reserved;
  logic                          ratio_ok;

  // Best and second best, ties to the earlier candidate
  always_comb begin
    upd_has_best   = has_best;
    upd_has_second = has_second;
    upd_best       = best;
    upd_second     = second;
    upd_best_idx   = best_idx;
    upd_count      = count;
    if (in_valid && in_cand) begin
      if (!has_best || (in_dist < best)) begin
        upd_has_best   = 1'b1;
        upd_best       = in_dist;
        upd_best_idx   = in_idx;
        upd_has_second = has_best;
        upd_second     = best;
      end else if (!has_second || (in_dist < second)) begin
        upd_has_second = 1'b1;
        upd_second     = in_dist;
      end
      if (32'(count) != COUNT_MAX) upd_count = count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_best   <= 1'b0;
      has_second <= 1'b0;
      count      <= '0;
      fin_valid  <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      fin_valid <= in_last;
      out_valid <= fin_valid;
      if (in_last) begin
        has_best   <= 1'b0;
        has_second <= 1'b0;
        count      <= '0;
      end else begin
        has_best   <= upd_has_best;
        has_second <= upd_has_second;
        count      <= upd_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    best     <= upd_best;
    second   <= upd_second;
    best_idx <= upd_best_idx;
    if (in_last) begin
      fin_has_best   <= upd_has_best;
      fin_has_second <= upd_has_second;
      fin_best       <= upd_best;
      fin_second     <= upd_second;
      fin_best_idx   <= upd_best_idx;
      fin_count      <= upd_count;
    end
  end

  // Ratio product
  always_ff @(posedge clk) begin
    if (fin_valid) begin
      out_has_best   <= fin_has_best;
      out_has_second <= fin_has_second;
      out_best       <= fin_best;
      out_second     <= fin_second;
      out_best_idx   <= fin_best_idx;
      out_count      <= fin_count;
      out_product    <= PRODUCT_W'(fin_second) * PRODUCT_W'(ctx_mem[ctx_rd].ratio);
      out_ctx        <= ctx_mem[ctx_rd];
    end
  end

  // Entry
  assign ratio_ok = out_has_best &&
      (!out_has_second || ((PRODUCT_W'(out_best) << MATCH_RATIO_W) < out_product));

  always_comb begin
    fifo_in = '0;
    fifo_in.stream = out_ctx.stream;
    fifo_in.entry.ring_idx = out_ctx.ring_idx;
    fifo_in.entry.frame_num = out_ctx.frame_num;
    fifo_in.entry.best_idx = out_has_best ? out_best_idx : '0;
    fifo_in.entry.flags[MFLAG_FOUND] = out_has_best;
    fifo_in.entry.flags[MFLAG_RATIO] = ratio_ok;
    fifo_in.entry.flags[MFLAG_NO_PREV] = out_ctx.no_prev;
    fifo_in.entry.flags[MFLAG_PREV_CUT] = out_ctx.prev_cut;
    fifo_in.entry.flags[MFLAG_CAPPED] = out_ctx.capped;
    fifo_in.entry.candidates = out_count;
    fifo_in.entry.best_dist = out_has_best ? 32'(out_best) : NO_DIST;
    fifo_in.entry.second_dist = out_has_second ? 32'(out_second) : NO_DIST;
  end

  // Context FIFO, pushed at the end of a walk and read when its last visit arrives
  assign ctx_in = '{
          stream: ctx_stream,
          ring_idx: ctx_ring_idx,
          frame_num: ctx_frame_num,
          no_prev: ctx_no_prev,
          prev_cut: ctx_prev_cut,
          capped: ctx_capped,
          ratio: ctx_ratio
      };

  always_ff @(posedge clk) begin
    if (ctx_valid) begin
      ctx_mem[ctx_wr] <= ctx_in;
    end
    if (fifo_push) begin
      fifo_mem[fifo_wr] <= fifo_in;
    end
  end

  assign fifo_push = out_valid;
  assign fifo_pop  = entry.valid && entry.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_wr     <= '0;
      ctx_rd     <= '0;
      ctx_count  <= '0;
      fifo_wr    <= '0;
      fifo_rd    <= '0;
      fifo_count <= '0;
      reserved   <= '0;
    end else begin
      if (ctx_valid) ctx_wr <= ctx_wr + 1'b1;
      if (fin_valid) ctx_rd <= ctx_rd + 1'b1;
      ctx_count <= ctx_count + COUNT_W'(ctx_valid) - COUNT_W'(fin_valid);
      if (fifo_push) fifo_wr <= fifo_wr + 1'b1;
      if (fifo_pop) fifo_rd <= fifo_rd + 1'b1;
      fifo_count <= fifo_count + COUNT_W'(fifo_push) - COUNT_W'(fifo_pop);
      reserved   <= reserved + COUNT_W'(take) - COUNT_W'(fifo_pop);
    end
  end

  assign room = (32'(reserved) < ENTRY_FIFO_DEPTH);
  // A query taken in this cycle counts at once, because reserved shows it only from the
  // next edge and a HALT written in this cycle would otherwise find the engine idle.
  assign idle = rst_n && (reserved == '0) && !take;

  assign entry.valid = (fifo_count != '0);
  assign entry.stream = fifo_mem[fifo_rd].stream;
  assign entry.entry = fifo_mem[fifo_rd].entry;

endmodule
