// Readiness and deadline of one queue head, in an eight-stage pipeline. The time left before
// the head's first row can retire, in the Haar ring or for an oriented head near the
// frame's top in the SII ring, is the rows still to complete times the row period bound,
// less the part of the current period already gone; a head whose time left is below its
// worst-case service time is dead.
module bs_sched_eval
  import bs_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int SCALE = 0,
    parameter bit ORIENT_EN = 1'b1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  bs_cfg_t     [        1:0] cfg,
    input  logic                      head_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the rows, frame tag and epoch of a head matter here
    input  bs_point_t                 head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      pop,
           bs_wm_if.mon               wm,
    input  logic                      newest_valid,
    input  logic        [ FTAG_W-1:0] newest_frame,
    input  logic        [EPOCH_W-1:0] out_epoch,
    output logic                      flags_ok,
    output logic                      stale,
    output logic                      epoch_ok,
    output logic                      ready,
    output logic                      dead,
    output logic                      upright,
    output logic        [ TIME_W-1:0] time_left
);

  localparam int S0 = SCALE + 2;
  localparam int CNT_W = $clog2(SCHED_EVAL_LAT + 1);
  localparam int NROWS_PROD_W = POS_W + 15;
  localparam int LEN_W = POS_W + 3;
  localparam int FAST_W = $clog2(FAST_ROWS * (LATER_ENDS + 1) + 1);

  logic [CNT_W-1:0] stable;

  // Stage 0: retirement rows of both rings, from the head alone
  logic [ROWSEQ_W-1:0] a0_haar_retire;
  logic [ROWSEQ_W-1:0] a0_sii_retire;

  // Stage 1
  logic a1_upright;
  logic a1_ready;
  logic a1_any;
  logic a1_bank;
  logic [ROWSEQ_W-1:0] a1_retire;
  logic [ROWSEQ_W-1:0] a1_newest;
  logic a1_closed;
  logic [ROWSEQ_W-1:0] a1_last;
  logic [ROWSEQ_W-1:0] a1_fbase;
  logic [1:0][POS_W-1:0] a1_nrows;
  logic [PERIOD_W-1:0] a1_period;
  logic [LINE_PERIOD_W+2:0] a1_age;

  // Stage 2
  logic a2_upright;
  logic a2_ready;
  logic a2_any;
  logic [ROWSEQ_W-1:0] a2_retire;
  logic [ROWSEQ_W-1:0] a2_newest;
  logic [ROWSEQ_W-1:0] a2_end;
  logic [ROWSEQ_W-1:0] a2_rows_left;
  logic [LEN_W-1:0] a2_frame_len;
  logic [PERIOD_W-1:0] a2_period;
  logic [PERIOD_W-1:0] a2_age;

  // Stage 3
  logic a3_ready;
  logic a3_any;
  logic [ROWSEQ_W-1:0] a3_reach;
  logic [ROWSEQ_W-1:0] a3_ahead;
  logic [LATER_ENDS-1:0][LEN_W+2:0] a3_span;
  logic [ROWSEQ_W-1:0] a3_rows_left;
  logic [PERIOD_W-1:0] a3_period;
  logic [PERIOD_W-1:0] a3_age;
  logic a3_upright;

  // Stage 4
  logic a4_ready;
  logic a4_any;
  logic [FAST_W-1:0] a4_fast;
  logic [ROWSEQ_W-1:0] a4_rows_left;
  logic [PERIOD_W-1:0] a4_period;
  logic [PERIOD_W-1:0] a4_age;
  logic a4_upright;

  // Stage 5
  logic a5_ready;
  logic a5_any;
  logic [ROWS_W-1:0] a5_rows;
  logic [PERIOD_W-1:0] a5_period;
  logic [PERIOD_W-1:0] a5_age;
  logic [TIME_W-1:0] a5_need;

  // Stage 6
  logic a6_ready;
  logic a6_any;
  logic [TIME_W-1:0] a6_product;
  logic [PERIOD_W-1:0] a6_age;
  logic [TIME_W-1:0] a6_need;

  /* verilator lint_off UNUSEDSIGNAL */
  // Height and upright of the head's own epoch
  bs_cfg_t point_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_PERIOD_W-1:0] line_period;
  bs_cfg_t [1:0] bank_cfg;
  logic haar_ready;
  logic sii_ready;

  function automatic logic seq_ge(input logic [ROWSEQ_W-1:0] a, input logic [ROWSEQ_W-1:0] b);
    logic [ROWSEQ_W-1:0] diff;
    diff = a - b;
    return !diff[ROWSEQ_W-1];
  endfunction

  // ceil(height / s0)
  function automatic logic [POS_W-1:0] scaled_rows(input logic [POS_W-1:0] height);
    logic [NROWS_PROD_W-1:0] product;
    case (S0)
      2: return POS_W'(((POS_W + 1)'(height) + (POS_W + 1)'(1)) >> 1);
      3: begin
        product = (NROWS_PROD_W'(height) + NROWS_PROD_W'(2)) * NROWS_PROD_W'(21846);
        return POS_W'(product >> 16);
      end
      4: return POS_W'(((POS_W + 1)'(height) + (POS_W + 1)'(3)) >> 2);
      default: begin
        product = (NROWS_PROD_W'(height) + NROWS_PROD_W'(4)) * NROWS_PROD_W'(13108);
        return POS_W'(product >> 16);
      end
    endcase
  endfunction

  assign point_cfg = cfg[head.epoch[0]];
  // A bank that has never been armed holds zeros, which would make the row period and the
  // frame length zero. Such a bank stands in for nothing, so the other bank's values are
  // taken in its place.
  assign bank_cfg[0] = (cfg[0].enable || !cfg[1].enable) ? cfg[0] : cfg[1];
  assign bank_cfg[1] = (cfg[1].enable || !cfg[0].enable) ? cfg[1] : cfg[0];
  assign line_period = (bank_cfg[0].line_period < bank_cfg[1].line_period) ?
      bank_cfg[0].line_period : bank_cfg[1].line_period;
  assign haar_ready = (wm.haar_any[SCALE] && seq_ge(
      wm.haar_newest[SCALE], head.desc_bot
  )) || (wm.closed[SCALE][head.frame] && seq_ge(
      wm.haar_newest[SCALE], wm.last_seq[SCALE][head.frame]
  ));
  assign sii_ready = (wm.sii_any[SCALE] && seq_ge(
      wm.sii_newest[SCALE], head.ori_bot
  )) || (wm.closed[SCALE][head.frame] && seq_ge(
      wm.sii_newest[SCALE], wm.last_seq[SCALE][head.frame]
  ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stable <= '0;
    end else if (!head_valid || pop) begin
      stable <= '0;
    end else if (stable != CNT_W'(SCHED_EVAL_LAT)) begin
      stable <= stable + 1'b1;
    end
  end

  // Flags come from flops only, so that nothing on the pop path starts at the head ports.
  // The head stays put while it is valid and unpopped, which its protocol guarantees.
  assign flags_ok = (stable == CNT_W'(SCHED_EVAL_LAT));

  // Stale and epoch, one cycle behind the ledger
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= 1'b0;
      epoch_ok <= 1'b0;
    end else begin
      stale <= newest_valid && ((newest_frame - head.frame) >= FTAG_W'(2));
      epoch_ok <= head.epoch == out_epoch;
    end
  end

  // Stage 0. The orientation's top row goes with the SII ring, whose slot for row x is
  // retired together with Haar row x - (HAAR_ROWS - SII_ROWS + 1), so the Haar newest row
  // may reach x + SII_ROWS - 2 before it. Inside a frame that never binds before the
  // descriptor's top row, but near the frame's top the orientation window is clamped to
  // row 0 and the descriptor window to row -1, and the SII row is lost up to 8 rows
  // earlier. An oriented head therefore takes the earlier of the two.
  always_ff @(posedge clk) begin
    a0_haar_retire <= head.desc_top + ROWSEQ_W'(HAAR_ROWS - 1);
    a0_sii_retire  <= head.ori_top + ROWSEQ_W'(SII_ROWS - 2);
  end

  // Stage 1: readiness, retirement row, scaled rows of both banks
  always_ff @(posedge clk) begin
    a1_upright <= !ORIENT_EN || point_cfg.upright;
    a1_ready <= haar_ready && (sii_ready || !ORIENT_EN || point_cfg.upright);
    a1_any <= wm.haar_any[SCALE];
    a1_bank <= head.epoch[0];
    if (!(!ORIENT_EN || point_cfg.upright) && !seq_ge(a0_sii_retire, a0_haar_retire)) begin
      a1_retire <= a0_sii_retire;
    end else begin
      a1_retire <= a0_haar_retire;
    end
    a1_newest <= wm.haar_newest[SCALE];
    a1_closed <= wm.closed[SCALE][head.frame];
    a1_last <= wm.last_seq[SCALE][head.frame];
    a1_fbase <= wm.fbase[SCALE][head.frame];
    a1_nrows[0] <= scaled_rows(bank_cfg[0].height);
    a1_nrows[1] <= scaled_rows(bank_cfg[1].height);
    a1_period <= PERIOD_W'(line_period) * PERIOD_W'(S0);
    a1_age <= wm.haar_age[SCALE];
  end

  // Stage 2: row passed at the end of the point's frame (the lower margin row, one past its
  // last row), rows left, shortest frame length
  always_ff @(posedge clk) begin
    a2_upright <= a1_upright;
    a2_ready <= a1_ready;
    a2_any <= a1_any;
    a2_retire <= a1_retire;
    a2_newest <= a1_newest;
    a2_end <= a1_closed ? a1_last + 1'b1 : a1_fbase + ROWSEQ_W'(a1_nrows[a1_bank]);
    a2_rows_left <= a1_retire - a1_newest;
    a2_frame_len <= LEN_W'((a1_nrows[0] < a1_nrows[1]) ? a1_nrows[0] : a1_nrows[1]) + LEN_W'(2);
    a2_period <= a1_period;
    a2_age <= (PERIOD_W'(a1_age) < a1_period) ? PERIOD_W'(a1_age) : a1_period;
  end

  // Stage 3: distance from the frame's first fast row to the row that retires the slot, own
  // fast rows not yet complete, and later frame ends
  always_ff @(posedge clk) begin
    a3_ready <= a2_ready;
    a3_any   <= a2_any;
    a3_reach <= a2_retire - a2_end + ROWSEQ_W'(FAST_ROWS);
    a3_ahead <= a2_end - a2_newest;
    for (int m = 0; m < LATER_ENDS; m++) begin
      a3_span[m] <= (LEN_W + 3)'(a2_frame_len) * (LEN_W + 3)'(m + 1);
    end
    a3_rows_left <= a2_rows_left;
    a3_period <= a2_period;
    a3_age <= a2_age;
    a3_upright <= a2_upright;
  end

  // Stage 4: fast rows that may fall before retirement. Of the own frame's three, we count
  // only those still ahead and not past retirement. Counting all three while any is left
  // would take up to two row periods off T at the frame end and drop heads that have time.
  //
  // When the next row to complete is one of those counted, its completion leaves the row
  // count as it is and the full periods only start from it, so the age is not taken off.
  // Taking it off would let T rise by up to one period at that completion, and a head
  // could be dropped just before it although it still had time.
  always_ff @(posedge clk) begin
    logic [2:0] ahead;
    logic [2:0] reached;
    logic [2:0] own;
    logic next_fast;
    logic [ENDS_W-1:0] later;
    ahead = a3_ahead[ROWSEQ_W-1] ? 3'd0 :
        (a3_ahead >= ROWSEQ_W'(FAST_ROWS)) ? 3'(FAST_ROWS) : 3'(a3_ahead);
    reached = a3_reach[ROWSEQ_W-1] ? 3'd0 :
        (a3_reach >= ROWSEQ_W'(FAST_ROWS - 1)) ? 3'(FAST_ROWS) : 3'(a3_reach + 1'b1);
    own = (ahead + reached > 3'(FAST_ROWS)) ? ahead + reached - 3'(FAST_ROWS) : 3'd0;
    next_fast = (a3_ahead <= ROWSEQ_W'(FAST_ROWS)) && (own != 3'd0);
    later = '0;
    for (int m = 0; m < LATER_ENDS; m++) begin
      later = later + ENDS_W'(!a3_reach[ROWSEQ_W-1] && (a3_reach >= ROWSEQ_W'(a3_span[m])));
    end
    a4_ready <= a3_ready;
    a4_any <= a3_any;
    a4_fast <= FAST_W'(own) + FAST_W'(later) * FAST_W'(FAST_ROWS);
    a4_rows_left <= a3_rows_left;
    a4_period <= a3_period;
    a4_age <= next_fast ? '0 : a3_age;
    a4_upright <= a3_upright;
  end

  // Stage 5: rows that surely take a full period
  logic [ROWSEQ_W-1:0] rows_net;
  assign rows_net = a4_rows_left - ROWSEQ_W'(a4_fast);

  always_ff @(posedge clk) begin
    a5_ready <= a4_ready;
    a5_any   <= a4_any;
    if (rows_net[ROWSEQ_W-1]) begin
      a5_rows <= '0;
    end else if (rows_net > ROWSEQ_W'((1 << ROWS_W) - 1)) begin
      a5_rows <= '1;
    end else begin
      a5_rows <= ROWS_W'(rows_net);
    end
    a5_period <= a4_period;
    a5_age <= a4_age;
    a5_need <= TIME_W'(a4_age) + (a4_upright ? TIME_W'(T_UPRIGHT) : TIME_W'(T_ORI));
  end

  // Stage 6: product
  always_ff @(posedge clk) begin
    a6_ready <= a5_ready;
    a6_any <= a5_any;
    a6_product <= TIME_W'(a5_rows) * TIME_W'(a5_period);
    a6_age <= a5_age;
    a6_need <= a5_need;
  end

  // Stage 7: flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= 1'b0;
      dead <= 1'b0;
      time_left <= '0;
    end else begin
      ready <= a6_ready;
      dead  <= a6_any && (a6_product < a6_need);
      if (!a6_any) begin
        time_left <= '1;
      end else if (a6_product < TIME_W'(a6_age)) begin
        time_left <= '0;
      end else begin
        time_left <= a6_product - TIME_W'(a6_age);
      end
    end
  end

  assign upright = !ORIENT_EN || point_cfg.upright;

endmodule
