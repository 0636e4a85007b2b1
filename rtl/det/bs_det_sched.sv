// Row scheduler of the detector. Each stream follows its frames through a small token
// queue, and a ready row is judged by the least time until ingress can overwrite the top
// row of its window. The candidate with the earliest such deadline is started, and a row
// that can no longer finish in time is skipped and counted. The per-stream values take
// two pipeline stages, so a stream that was just served sits out two cycles.
module bs_det_sched
  import bs_pkg::*;
  import bs_det_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int DET_LANES = 2,
    localparam int SID_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic    [NUM_STREAMS-1:0][     ROWSEQ_W-1:0] done_seq,
    input  logic    [NUM_STREAMS-1:0][     ROWSEQ_W-1:0] line_seq,
    input  logic    [NUM_STREAMS-1:0][LINE_PERIOD_W-1:0] period,
    input  logic    [NUM_STREAMS-1:0]                    tok_valid,
    input  bs_tok_t [NUM_STREAMS-1:0]                    tok,
    input  logic    [NUM_STREAMS-1:0][     ROWSEQ_W-1:0] tok_seq,
    input  logic    [NUM_STREAMS-1:0][    LB_SLOT_W-1:0] tok_slot,
    input  logic    [NUM_STREAMS-1:0][        POS_W-1:0] tok_width,
    input  logic    [NUM_STREAMS-1:0][        POS_W-1:0] tok_height,
    input  logic                                         issue_free,
    input  logic                                         hold,
    output logic                                         launch,
    output logic                                         launch_tok,
    output logic    [      SID_W-1:0]                    launch_stream,
    output logic    [      POS_W-1:0]                    launch_y,
    output logic    [  LB_SLOT_W-1:0]                    launch_slot,
    output logic    [      POS_W-1:0]                    launch_width,
    output logic    [      POS_W-1:0]                    launch_rows,
    output bs_tok_t                                      launch_token,
    output logic    [NUM_STREAMS-1:0]                    overrun
);

  localparam int QDEPTH = 4;
  localparam int QPTR_W = 2;
  localparam int N_W = 6;
  localparam int DL_W = N_W + LINE_PERIOD_W;
  localparam int BEATS_W = POS_W + 1;

  typedef struct packed {
    bs_tok_t              tok;
    logic [ROWSEQ_W-1:0]  seq;
    logic [LB_SLOT_W-1:0] slot;
    logic [POS_W-1:0]     width;
    logic [POS_W-1:0]     height;
  } qent_t;

  function automatic logic [LB_SLOT_W-1:0] slot_add(input logic [LB_SLOT_W-1:0] slot,
                                                    input logic [LB_SLOT_W-1:0] step);
    logic [LB_SLOT_W:0] sum;
    sum = (LB_SLOT_W + 1)'(slot) + (LB_SLOT_W + 1)'(step);
    return (sum >= (LB_SLOT_W + 1)'(LB_SLOTS)) ? LB_SLOT_W'(sum - LB_SLOTS) : LB_SLOT_W'(sum);
  endfunction

  // Per-stream state
  qent_t [NUM_STREAMS-1:0][       QDEPTH-1:0] queue;
  logic  [NUM_STREAMS-1:0][       QPTR_W-1:0] q_rd;
  logic  [NUM_STREAMS-1:0][       QPTR_W-1:0] q_wr;
  logic  [NUM_STREAMS-1:0][         QPTR_W:0] q_count;
  logic  [NUM_STREAMS-1:0]                    active;
  logic  [NUM_STREAMS-1:0][        POS_W-1:0] row_y;
  logic  [NUM_STREAMS-1:0][     ROWSEQ_W-1:0] row_seq;
  logic  [NUM_STREAMS-1:0][    LB_SLOT_W-1:0] row_slot;
  logic  [NUM_STREAMS-1:0][        POS_W-1:0] frame_w;
  logic  [NUM_STREAMS-1:0][        POS_W-1:0] frame_h;
  logic  [NUM_STREAMS-1:0][              1:0] cool;

  // Stage 1: readiness and rows left before the window top is overwritten
  logic  [NUM_STREAMS-1:0]                    s1_tok;
  logic  [NUM_STREAMS-1:0]                    s1_row;
  logic  [NUM_STREAMS-1:0][          N_W-1:0] s1_n;
  logic  [NUM_STREAMS-1:0][      BEATS_W-1:0] s1_need;
  logic  [NUM_STREAMS-1:0][        POS_W-1:0] s1_rows;
  logic  [NUM_STREAMS-1:0][LINE_PERIOD_W-1:0] s1_period;

  // Stage 2: deadline in cycles
  logic  [NUM_STREAMS-1:0]                    s2_tok;
  logic  [NUM_STREAMS-1:0]                    s2_row;
  logic  [NUM_STREAMS-1:0]                    s2_late;
  logic  [NUM_STREAMS-1:0][         DL_W-1:0] s2_deadline;
  logic  [NUM_STREAMS-1:0][        POS_W-1:0] s2_rows;

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stage
    logic                eof_seen;
    logic [   POS_W-1:0] rows_final;
    logic                row_end;
    logic [   POS_W-1:0] need_rows;
    logic [ROWSEQ_W-1:0] avail;
    logic [ROWSEQ_W-1:0] top_seq;
    logic [ROWSEQ_W-1:0] n_full;
    logic [   POS_W-1:0] beats;

    assign eof_seen = active[k] && (q_count[k] != '0);
    assign rows_final = queue[k][q_rd[k]].tok.rows;
    assign row_end = eof_seen && (row_y[k] + POS_W'(ROW_BOTTOM + 1) > rows_final);
    assign need_rows = (frame_h[k] - row_y[k] > POS_W'(WIN_ABOVE)) ? POS_W'(WIN_ABOVE)
        : frame_h[k] - row_y[k];
    assign avail = done_seq[k] - row_seq[k];
    assign top_seq = row_seq[k] - ((row_y[k] > POS_W'(WIN_ABOVE)) ? ROWSEQ_W'(WIN_ABOVE)
        : ROWSEQ_W'(row_y[k]));
    assign n_full = top_seq + ROWSEQ_W'(LB_SLOTS) - line_seq[k];
    assign beats = (DET_LANES == 2) ? POS_W'((frame_w[k] + 1'b1) >> 1) : frame_w[k];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        s1_tok[k] <= 1'b0;
        s1_row[k] <= 1'b0;
      end else begin
        s1_tok[k] <= (q_count[k] != '0) && (!active[k] || row_end);
        s1_row[k] <= active[k] && !row_end && !(!eof_seen
            && row_y[k] + POS_W'(ROW_BOTTOM + 1) > frame_h[k])
            && (eof_seen || (!avail[ROWSEQ_W-1] && avail >= ROWSEQ_W'(need_rows)));
      end
      s1_n[k] <= n_full[ROWSEQ_W-1] ? '0 : (n_full > ROWSEQ_W'((1 << N_W) - 1)) ? '1 : N_W'(n_full);
      s1_need[k] <= BEATS_W'(beats) + BEATS_W'(fill_beats(DET_LANES) + ROW_GAP + SCHED_MARGIN);
      s1_rows[k] <= eof_seen ? rows_final : frame_h[k];
      s1_period[k] <= period[k];
    end

    // Deadline
    logic [DL_W-1:0] deadline;

    assign deadline = (s1_n[k] == '0) ? '0 : DL_W'(s1_n[k] - 1'b1) * DL_W'(s1_period[k]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        s2_tok[k] <= 1'b0;
        s2_row[k] <= 1'b0;
      end else begin
        s2_tok[k] <= s1_tok[k];
        s2_row[k] <= s1_row[k];
      end
      s2_late[k] <= deadline < DL_W'(s1_need[k]);
      s2_deadline[k] <= deadline;
      s2_rows[k] <= s1_rows[k];
    end
  end

  // Pick: tokens first, then the earliest deadline
  logic [NUM_STREAMS-1:0] eligible;
  logic [NUM_STREAMS-1:0] skip;
  logic                   pick_valid;
  logic [      SID_W-1:0] pick;

  always_comb begin
    logic [DL_W:0] best_key;
    logic [DL_W:0] key;
    pick_valid = 1'b0;
    pick = '0;
    best_key = '1;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      eligible[k] = (cool[k] == '0) && (s2_tok[k] || (s2_row[k] && !s2_late[k]));
      skip[k] = (cool[k] == '0) && !s2_tok[k] && s2_row[k] && s2_late[k];
      key = s2_tok[k] ? '0 : {1'b0, s2_deadline[k]} + 1'b1;
      if (eligible[k] && (!pick_valid || key < best_key)) begin
        pick_valid = 1'b1;
        pick = SID_W'(k);
        best_key = key;
      end
    end
  end

  logic do_launch;

  assign do_launch = pick_valid && issue_free && !hold && !launch;

  // Launch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch <= 1'b0;
      launch_tok <= 1'b0;
      launch_stream <= '0;
      launch_y <= '0;
      launch_slot <= '0;
      launch_width <= '0;
      launch_rows <= '0;
      launch_token <= '0;
    end else begin
      launch <= do_launch;
      launch_tok <= do_launch && s2_tok[pick];
      launch_stream <= pick;
      launch_y <= row_y[pick];
      launch_slot <= row_slot[pick];
      launch_width <= frame_w[pick];
      launch_rows <= s2_rows[pick];
      launch_token <= queue[pick][q_rd[pick]].tok;
    end
  end

  // Stream state
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_state
    logic  served;
    logic  pop;
    logic  step;
    qent_t head;

    assign served = do_launch && (pick == SID_W'(k));
    assign pop = served && s2_tok[k];
    assign step = (served && !s2_tok[k]) || skip[k];
    assign head = queue[k][q_rd[k]];

    always_ff @(posedge clk) begin
      if (tok_valid[k]) begin
        queue[k][q_wr[k]] <= '{
            tok: tok[k],
            seq: tok_seq[k],
            slot: tok_slot[k],
            width: tok_width[k],
            height: tok_height[k]
        };
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        q_rd[k] <= '0;
        q_wr[k] <= '0;
        q_count[k] <= '0;
        active[k] <= 1'b0;
        row_y[k] <= '0;
        row_seq[k] <= '0;
        row_slot[k] <= '0;
        frame_w[k] <= '0;
        frame_h[k] <= '0;
        cool[k] <= '0;
        overrun[k] <= 1'b0;
      end else begin
        overrun[k] <= skip[k];
        if (tok_valid[k]) begin
          q_wr[k] <= q_wr[k] + 1'b1;
        end
        if (pop) begin
          q_rd[k] <= q_rd[k] + 1'b1;
        end
        q_count[k] <= q_count[k] + (QPTR_W + 1)'(tok_valid[k]) - (QPTR_W + 1)'(pop);
        if (served || skip[k]) begin
          cool[k] <= 2'd2;
        end else if (cool[k] != '0) begin
          cool[k] <= cool[k] - 1'b1;
        end
        if (pop && !head.tok.eof && !head.tok.epoch_only) begin
          active[k] <= 1'b1;
          row_y[k] <= POS_W'(ROW_FIRST);
          row_seq[k] <= head.seq + ROWSEQ_W'(ROW_FIRST);
          row_slot[k] <= slot_add(head.slot, LB_SLOT_W'(ROW_FIRST));
          frame_w[k] <= head.width;
          frame_h[k] <= head.height;
        end else if (pop) begin
          active[k] <= 1'b0;
        end else if (step) begin
          row_y[k] <= row_y[k] + 1'b1;
          row_seq[k] <= row_seq[k] + 1'b1;
          row_slot[k] <= slot_add(row_slot[k], LB_SLOT_W'(1));
        end
      end
    end
  end

endmodule
