// Checker of bs_sched: claim exclusivity, pop accounting, prompt drops, slot and engine
// limits, and bounded wait. The immediate assertions use explicit history so that the
// formal harness can prove them; the concurrent forms run in simulation.
module bs_sched_sva
  import bs_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter int BANK_POINTS = bs_sched_pkg::CREDIT_POINTS,
    localparam int STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1,
    localparam int ENGINE_IDX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1,
    localparam int NUM_TAGS = 1 << FTAG_W,
    localparam int NUM_EPOCHS = 1 << EPOCH_W
) (
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    input logic                                                                 halt,
    input logic        [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               head_valid,
    input logic        [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               pop,
    input logic        [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               pop_q,
    input logic        [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               live,
    input logic        [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               droppable,
    input bs_resolve_t [ NUM_STREAMS-1:0]                                       drop_next,
    input logic                                                                 dispatch,
    input logic        [STREAM_IDX_W-1:0]                                       win_stream,
    input logic        [     SCALE_W-1:0]                                       win_scale,
    input logic        [ENGINE_IDX_W-1:0]                                       d1_engine,
    input logic        [      SLOT_W-1:0]                                       win_slot,
    input logic        [ NUM_STREAMS-1:0]                                       d2_cand,
    input logic        [ NUM_ENGINES-1:0][CREDITS_PER_ENGINE-1:0]               slot_busy,
    input logic        [ NUM_ENGINES-1:0][                   1:0]               eng_points,
    input logic        [ NUM_ENGINES-1:0]                                       eng_ready,
    input logic        [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               claim_valid,
    input logic        [ NUM_STREAMS-1:0][        NUM_SCALES-1:0][ENGINE_W-1:0] claim_owner,
    input logic        [ NUM_ENGINES-1:0]                                       disp_valid,
    input logic                                                                 disp_upright,
    input logic        [    STREAM_W-1:0]                                       disp_stream,
    input logic        [     SCALE_W-1:0]                                       disp_scale,
    input logic        [ NUM_ENGINES-1:0]                                       haar_done,
    input logic        [ NUM_ENGINES-1:0][          STREAM_W-1:0]               haar_stream,
    input logic        [ NUM_ENGINES-1:0][           SCALE_W-1:0]               haar_scale,
    input bs_resolve_t [ NUM_STREAMS-1:0]                                       resolve,
    input logic        [ NUM_STREAMS-1:0]                                       backlog,
    input logic        [ NUM_STREAMS-1:0][             INC_W-1:0]               vt_inc,
    input logic        [ NUM_STREAMS-1:0][          NUM_TAGS-1:0][LEDGER_W-1:0] frame_count,
    input logic        [ NUM_STREAMS-1:0][        NUM_EPOCHS-1:0][LEDGER_W-1:0] epoch_count,
    input logic        [ NUM_STREAMS-1:0][          NUM_TAGS-1:0][LEDGER_PEND_W-1:0] eof_pending,
    input logic        [ NUM_STREAMS-1:0]                                       match_busy,
    input logic        [ NUM_STREAMS-1:0][           EPOCH_W-1:0]               out_epoch,
    input logic                                                                 idle
);

  localparam int HOLD_W = 2;
  localparam int LOSS_W = 10;

  // Points each engine holds per stream and scale, from dispatch to haar_done
  logic [NUM_ENGINES-1:0][NUM_STREAMS-1:0][NUM_SCALES-1:0][HOLD_W-1:0] held;
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0][2:0] drop_wait;
  // losses[k][j]: contested decisions stream k lost to stream j since it last won
  logic [NUM_STREAMS-1:0][NUM_STREAMS-1:0][LOSS_W-1:0] losses;
  logic [NUM_STREAMS-1:0][INC_W-1:0] vt_inc_q;
  logic [NUM_STREAMS-1:0][INC_W-1:0] inc_high;
  logic [NUM_STREAMS-1:0][NUM_STREAMS-1:0] wait_ok;
  logic [NUM_ENGINES-1:0] disp_valid_q;
  logic [NUM_ENGINES-1:0] eng_ready_q;
  logic past_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      drop_wait <= '0;
      losses <= '0;
      past_valid <= 1'b0;
      disp_valid_q <= '0;
      eng_ready_q <= '0;
      vt_inc_q <= vt_inc;
      inc_high <= vt_inc;
    end else begin
      vt_inc_q <= vt_inc;
      // Largest increment of each stream since its last dispatch, which bounds its lead
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (dispatch && (win_stream == STREAM_IDX_W'(k))) begin
          inc_high[k] <= vt_inc[k];
        end else if (vt_inc[k] > inc_high[k]) begin
          inc_high[k] <= vt_inc[k];
        end
      end
      past_valid   <= 1'b1;
      disp_valid_q <= disp_valid;
      eng_ready_q  <= eng_ready;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          drop_wait[k][s] <= (droppable[k][s] && !pop[k][s]) ? drop_wait[k][s] + 1'b1 : '0;
        end
        for (int j = 0; j < NUM_STREAMS; j++) begin
          if ((dispatch && (win_stream == STREAM_IDX_W'(k))) || !backlog[k] ||
              (vt_inc != vt_inc_q)) begin
            losses[k][j] <= '0;
          end else if (dispatch && d2_cand[k] && (win_stream == STREAM_IDX_W'(j))) begin
            losses[k][j] <= losses[k][j] + 1'b1;
          end
        end
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          for (int s = 0; s < NUM_SCALES; s++) begin
            held[e][k][s] <= held[e][k][s] +
                HOLD_W'(disp_valid[e] && (disp_stream == STREAM_W'(k)) &&
                        (disp_scale == SCALE_W'(s))) -
                HOLD_W'(haar_done[e] && (haar_stream[e] == STREAM_W'(k)) &&
                        (haar_scale[e] == SCALE_W'(s)));
          end
        end
      end
    end
  end

  // Holders per stream and scale
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0][2:0] holder_count;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        holder_count[k][s] = '0;
        for (int e = 0; e < NUM_ENGINES; e++) begin
          holder_count[k][s] = holder_count[k][s] + 3'(held[e][k][s] != '0);
        end
      end
    end
  end

  // Bounded wait: k loses at most floor(inc_high[k] / inc(w_j)) + BANK_POINTS + 1 contested
  // decisions in a row to j. A weight change restarts the count. The lead of k over the system
  // time is the increment it was last charged, which exceeds inc(w_k) after a weight increase,
  // so inc_high keeps the larger of the two.
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int j = 0; j < NUM_STREAMS; j++) begin
        wait_ok[k][j] = (48'(losses[k][j]) * 48'(vt_inc[j])) <=
            (48'(inc_high[k]) + 48'(BANK_POINTS + 1) * 48'(vt_inc[j]));
      end
    end
  end

  // Immediate checks
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          assert (holder_count[k][s] <= 3'd1);
          assert ((holder_count[k][s] == '0) || claim_valid[k][s]);
          assert (drop_wait[k][s] < 3'(NUM_SCALES));
          assert (!pop[k][s] || head_valid[k][s]);
          assert (!pop_q[k][s] || head_valid[k][s]);
        end
        assert ($countones(
            pop[k]
        ) == (int'(dispatch && (win_stream == STREAM_IDX_W'(k))) + int'(drop_next[k].valid)));
        for (int t = 0; t < NUM_TAGS; t++) begin
          assert (frame_count[k][t] < LEDGER_W'(1 << (LEDGER_W - 1)));
          assert (eof_pending[k][t] != '1);
        end
        for (int p = 0; p < NUM_EPOCHS; p++) begin
          assert (epoch_count[k][p] < LEDGER_W'(1 << (LEDGER_W - 1)));
        end
        for (int j = 0; j < NUM_STREAMS; j++) begin
          assert (wait_ok[k][j]);
        end
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        assert (eng_points[e] <= 2'd2);
        assert (!disp_valid[e] || ($countones(disp_valid) == 1));
      end
      if (dispatch) begin
        assert (live[win_stream][win_scale]);
        assert (!halt);
        assert (!slot_busy[d1_engine][win_slot]);
        assert (!claim_valid[win_stream][win_scale] ||
            (claim_owner[win_stream][win_scale] == ENGINE_W'(d1_engine)));
        assert (eng_points[d1_engine] < 2'd2);
      end
    end
  end

  // An engine's ready, once high, stays high until it is dispatched to
  always_ff @(posedge clk) begin
    if (rst_n && past_valid) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        assert (!eng_ready_q[e] || disp_valid_q[e] || eng_ready[e]);
      end
    end
  end

  // The output epoch holds while the matcher is busy with the stream
  logic [NUM_STREAMS-1:0] match_busy_q;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch_q;

  always_ff @(posedge clk) begin
    match_busy_q <= match_busy;
    out_epoch_q  <= out_epoch;
    if (rst_n && past_valid) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        assert (!match_busy_q[k] || (out_epoch[k] == out_epoch_q[k]));
      end
    end
  end

`ifndef FORMAL
  // Service time the deadline check relies on: dispatch to the last Haar read of a point is
  // at most T_ORI - SCHED_MARGIN, or T_UPRIGHT - SCHED_MARGIN upright. An engine finishes
  // its points in dispatch order, so two stamps per engine are enough.
  longint unsigned now;
  longint unsigned stamp[NUM_ENGINES][2];
  longint unsigned allowed[NUM_ENGINES][2];
  int stamps[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] service_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      for (int e = 0; e < NUM_ENGINES; e++) stamps[e] <= 0;
    end else begin
      now <= now + 1;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        int count;
        count = stamps[e];
        if (haar_done[e] && count > 0) begin
          stamp[e][0]   <= stamp[e][1];
          allowed[e][0] <= allowed[e][1];
          count = count - 1;
        end
        if (disp_valid[e] && count < 2) begin
          stamp[e][count] <= now;
          allowed[e][count] <= disp_upright ? longint'(T_UPRIGHT) - longint'(SCHED_MARGIN) :
              longint'(T_ORI) - longint'(SCHED_MARGIN);
          count = count + 1;
        end
        stamps[e] <= count;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      service_ok[e] = !haar_done[e] || (stamps[e] == 0) || (now - stamp[e][0] <= allowed[e][0]);
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_service
    a_service_time :
    assert property (@(posedge clk) disable iff (!rst_n) service_ok[e])
    else $error("engine %0d took over the service time the deadline check assumes", e);
  end

  // Concurrent forms
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    a_disp_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) disp_valid[e] |=> !disp_valid[e]);
    a_ready_at_disp :
    assert property (@(posedge clk) disable iff (!rst_n) disp_valid[e] |-> eng_ready[e]);
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    for (genvar s = 0; s < NUM_SCALES; s++) begin : g_scale
      a_head_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_valid[k][s] && !pop_q[k][s] |=> head_valid[k][s]);
      a_pop_registered :
      assert property (@(posedge clk) disable iff (!rst_n) pop[k][s] |=> pop_q[k][s]);
      a_pop_head :
      assert property (@(posedge clk) disable iff (!rst_n) pop_q[k][s] |-> head_valid[k][s]);
      a_drop_prompt :
      assert property (@(posedge clk) disable iff (!rst_n) droppable[k][s] |-> ##[0:3] pop[k][s]);
      a_claim_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n) holder_count[k][s] <= 1);
    end
    a_pop_accounted :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        pop[k]
    ) == (int'(dispatch && (win_stream == STREAM_IDX_W'(k))) + int'(drop_next[k].valid)));
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_wait
    for (genvar j = 0; j < NUM_STREAMS; j++) begin : g_other
      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) wait_ok[k][j]);
    end
  end

  // The formal harnesses' properties, written against the unit's own outputs
  logic [NUM_STREAMS-1:0] outcome_ok;
  logic [NUM_STREAMS-1:0] reason_ok;
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0] claim_ok;
  logic [NUM_ENGINES-1:0] points_ok;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      int outcomes;
      outcomes = int'(resolve[k].valid);
      for (int e = 0; e < NUM_ENGINES; e++) begin
        outcomes += int'(disp_valid[e] && (disp_stream == STREAM_W'(k)));
      end
      outcome_ok[k] = outcomes == $countones(pop_q[k] & head_valid[k]);
      reason_ok[k] = !resolve[k].valid || (resolve[k].reason == RSN_DEADLINE) ||
          (resolve[k].reason == RSN_RING_FULL) || (resolve[k].reason == RSN_STALE);
      for (int s = 0; s < NUM_SCALES; s++) begin
        claim_ok[k][s] = 1'b1;
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if ((held[e][k][s] != '0) && (claim_owner[k][s] != ENGINE_W'(e))) begin
            claim_ok[k][s] = 1'b0;
          end
        end
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      int points;
      points = int'(disp_valid[e]);
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) points += int'(held[e][k][s]);
      end
      points_ok[e] = points == int'(eng_points[e]);
    end
  end

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_outcome
    a_pop_outcome :
    assert property (@(posedge clk) disable iff (!rst_n) outcome_ok[k]);
    a_drop_reason :
    assert property (@(posedge clk) disable iff (!rst_n) reason_ok[k]);
    for (genvar s = 0; s < NUM_SCALES; s++) begin : g_claim
      a_claim_owner :
      assert property (@(posedge clk) disable iff (!rst_n) claim_ok[k][s]);
      a_claim_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          (holder_count[k][s] == '0) || claim_valid[k][s]);
    end
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_points
    a_engine_points :
    assert property (@(posedge clk) disable iff (!rst_n) points_ok[e]);
  end

  a_halt :
  assert property (@(posedge clk) disable iff (!rst_n) halt |-> !dispatch);

  // STATUS.IDLE shows idle of the cycle before. Once it can read 1 with halt set, idle
  // stays high and no point leaves while halt stays set.
  logic idle_q;

  always_ff @(posedge clk) idle_q <= idle;

  a_halt_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt && idle_q |-> idle && (disp_valid == '0));

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_match
    a_epoch_waits_for_matcher :
    assert property (@(posedge clk) disable iff (!rst_n) match_busy[k] |=> $stable(out_epoch[k]));
  end
`endif

endmodule
