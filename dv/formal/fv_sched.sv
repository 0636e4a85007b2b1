// Formal harness of bs_sched alone: queue heads are free within the bs_q_if protocol, so
// dispatch can start within a few cycles of reset. Engines and writer as in the harness
// with bs_adm.
module fv_sched
  import bs_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int FV_BANK_POINTS = CREDIT_POINTS
) (
    input logic clk,

    // Free stimulus
    input logic      [1:0][NUM_SCALES-1:0]                                  head_valid_in,
    input bs_point_t [1:0][NUM_SCALES-1:0]                                  head_in,
    input logic      [1:0]                                                  sof_in,
    input logic      [1:0][    FTAG_W-1:0]                                  sof_frame_in,
    input logic      [1:0][   EPOCH_W-1:0]                                  sof_epoch_in,
    input logic      [1:0]                                                  eof_in,
    input logic      [1:0][    FTAG_W-1:0]                                  eof_frame_in,
    input bs_cfg_t   [1:0]                                                  cfg_in,
    input logic      [1:0][NUM_SCALES-1:0]                                  wm_any,
    input logic      [1:0][NUM_SCALES-1:0][     ROWSEQ_W-1:0]               wm_newest,
    input logic      [1:0][NUM_SCALES-1:0][LINE_PERIOD_W+2:0]               wm_age,
    input logic      [1:0][NUM_SCALES-1:0][              3:0]               wm_closed,
    input logic      [1:0][NUM_SCALES-1:0][              3:0][ROWSEQ_W-1:0] wm_seq,
    input logic                                                             halt,
    input logic      [1:0]                                                  eng_finish,
    input logic      [1:0]                                                  eng_lost,
    input logic      [1:0]                                                  wr_take,
    input logic      [1:0][  RING_IDX_W:0]                                  fill_in
);

  localparam int NS = 2;
  localparam int NE = 2;
  localparam int WEIGHTS[2] = '{3, 1};
  localparam int WAIT_BOUND[2] = '{
      int'(INC_TABLE[WEIGHTS[0]]) / int'(INC_TABLE[WEIGHTS[1]]) + FV_BANK_POINTS + 1,
      int'(INC_TABLE[WEIGHTS[1]]) / int'(INC_TABLE[WEIGHTS[0]]) + FV_BANK_POINTS + 1
  };
  localparam int QD = 4;

  // Reset in the first cycle only
  logic init = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) init <= 1'b0;
  assign rst_n = !init;

  // Configuration held constant

  // Settings the properties do not depend on are fixed, to keep the unrolling small
  bs_cfg_t cfg_fixed;
  always_comb begin
    cfg_fixed = '0;
    cfg_fixed.enable = 1'b1;
    cfg_fixed.weight = 8'd1;
    cfg_fixed.ring_records = 16'd8;
    cfg_fixed.max_pts = 16'hffff;
    assume (cfg_in[0] == cfg_fixed && cfg_in[1] == cfg_fixed);
    assume (wm_newest == '0 && wm_age == '0 && wm_closed == '0 && wm_seq == '0 && wm_any == '0);
    for (int k = 0; k < 2; k++) begin
      assume (fill_in[k] < 17'd8);
    end
  end

  // Point payload is carried, not interpreted
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        assume (head_in[k][s].x == '0 && head_in[k][s].y == '0 && head_in[k][s].sigma == '0 &&
                head_in[k][s].response == '0 && !head_in[k][s].lap_sign &&
                head_in[k][s].frame_num == '0 && head_in[k][s].ori_top == '0 &&
                head_in[k][s].ori_bot == '0 && head_in[k][s].desc_top == '0 &&
                head_in[k][s].desc_bot == '0);
      end
    end
  end

  bs_cfg_t [1:0] cfg_q;
  bs_cfg_t [NS-1:0][1:0] cfg;
  always_ff @(posedge clk) cfg_q <= cfg_in;
  always_comb begin
    if (!init) begin
      assume (cfg_in == cfg_q);
    end
    for (int k = 0; k < NS; k++) begin
      cfg[k] = cfg_in;
      cfg[k][0].weight = WEIGHT_W'(WEIGHTS[k]);
      cfg[k][1].weight = WEIGHT_W'(WEIGHTS[k]);
    end
  end

  bs_wm_if wm_if[NS] ();
  bs_q_if q_if[NS] ();
  bs_disp_if disp_if[NE] ();
  bs_credit_if credit_if ();
  bs_claim_if claim_if ();
  bs_resolve_t [NE-1:0] eng_resolve;
  bs_resolve_t wr_resolve;
  bs_resolve_t [NS-1:0] resolve;
  logic [NS-1:0][EPOCH_W-1:0] out_epoch;
  logic [NS-1:0] frame_done;
  logic idle;

  // Queue heads under the bs_q_if protocol: a head stays until popped, a popped head
  // leaves for at least one cycle, and a new head is announced by admit as it appears
  logic [NS-1:0][NUM_SCALES-1:0] hv_q;
  bs_point_t [NS-1:0][NUM_SCALES-1:0] head_q;
  logic [NS-1:0][NUM_SCALES-1:0] pop_q;
  logic [NS-1:0][NUM_SCALES-1:0] pop_now;
  logic [NS-1:0][NUM_SCALES-1:0] rising;

  always_ff @(posedge clk) begin
    hv_q   <= init ? '0 : head_valid_in;
    head_q <= head_in;
    pop_q  <= init ? '0 : pop_now;
  end

  always_comb begin
    for (int k = 0; k < NS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        rising[k][s] = head_valid_in[k][s] && !hv_q[k][s];
        if (init) assume (!head_valid_in[k][s]);
        if (head_valid_in[k][s]) begin
          assume (head_in[k][s].stream == STREAM_W'(k));
          assume (head_in[k][s].scale == SCALE_W'(s));
        end
        if (!init && hv_q[k][s] && !pop_q[k][s]) begin
          assume (head_valid_in[k][s] && head_in[k][s] == head_q[k][s]);
        end
        if (!init && pop_q[k][s]) assume (!head_valid_in[k][s]);
      end
      assume ($countones(rising[k]) <= 1);
      if (init) assume (!sof_in[k] && !eof_in[k]);
    end
  end

  for (genvar k = 0; k < NS; k++) begin : g_stream
    assign wm_if[k].sii_any = wm_any[k];
    assign wm_if[k].sii_newest = wm_newest[k];
    assign wm_if[k].sii_oldest = '0;
    assign wm_if[k].haar_any = wm_any[k];
    assign wm_if[k].haar_newest = wm_newest[k];
    assign wm_if[k].haar_oldest = '0;
    assign wm_if[k].haar_age = wm_age[k];
    assign wm_if[k].fbase_valid = '1;
    assign wm_if[k].fbase = wm_seq[k];
    assign wm_if[k].closed = wm_closed[k];
    assign wm_if[k].last_seq = wm_seq[k];
    assign q_if[k].head_valid = head_valid_in[k];
    for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head
      assign q_if[k].head[s] = head_in[k][s];
    end
    assign pop_now[k] = q_if[k].pop;
    always_comb begin
      q_if[k].admit = 1'b0;
      q_if[k].admit_frame = '0;
      q_if[k].admit_epoch = '0;
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (rising[k][s]) begin
          q_if[k].admit = 1'b1;
          q_if[k].admit_frame = head_in[k][s].frame;
          q_if[k].admit_epoch = head_in[k][s].epoch;
        end
      end
    end
    assign q_if[k].sof = sof_in[k];
    assign q_if[k].sof_frame = sof_frame_in[k];
    assign q_if[k].sof_epoch = sof_epoch_in[k];
    assign q_if[k].eof = eof_in[k];
    assign q_if[k].eof_frame = eof_frame_in[k];
  end

  bs_sched #(
      .NUM_STREAMS (NS),
      .NUM_ENGINES (NE),
      .BANK_POINTS(FV_BANK_POINTS)
  ) u_sched (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .halt          (halt),
      .q             (q_if),
      .wm            (wm_if),
      .disp          (disp_if),
      .credit        (credit_if),
      .claim         (claim_if),
      .eng_resolve   (eng_resolve),
      .wr_resolve    (wr_resolve),
      .match_busy    ('0),
      .resolve       (resolve),
      .out_epoch     (out_epoch),
      .frame_done    (frame_done),
      .frame_done_tag(),
      .idle          (idle)
  );

  // Abstract engines: up to two points each, finished in order at free times
  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SCALE_W-1:0]  scale;
    logic [FTAG_W-1:0]   frame;
    logic [EPOCH_W-1:0]  epoch;
    logic [SLOT_W-1:0]   slot;
  } held_t;

  logic [NE-1:0][1:0] eng_count;
  held_t [NE-1:0][1:0] eng_pts;
  logic [NE-1:0] rec_valid;
  held_t [NE-1:0] rec;
  logic [NE-1:0] finish;
  logic [NE-1:0] ready;
  logic [NE-1:0] take;

  for (genvar e = 0; e < NE; e++) begin : g_engine
    assign ready[e] = rst_n && (eng_count[e] < 2'd2);
    assign finish[e] = eng_finish[e] && (eng_count[e] != '0) && (eng_lost[e] || !rec_valid[e]);
    assign disp_if[e].ready = ready[e];
    assign disp_if[e].sii_done = 1'b0;
    assign disp_if[e].sii_stream = '0;
    assign disp_if[e].sii_scale = '0;
    assign disp_if[e].busy = eng_count[e] != '0;
    assign disp_if[e].haar_done = finish[e];
    assign disp_if[e].haar_stream = eng_pts[e][0].stream;
    assign disp_if[e].haar_scale = eng_pts[e][0].scale;
    assign disp_if[e].abort_valid = finish[e] && eng_lost[e];
    assign disp_if[e].abort_slot = eng_pts[e][0].slot;
    always_comb begin
      eng_resolve[e] = '0;
      if (finish[e] && eng_lost[e]) begin
        eng_resolve[e].valid  = 1'b1;
        eng_resolve[e].stream = eng_pts[e][0].stream;
        eng_resolve[e].frame  = eng_pts[e][0].frame;
        eng_resolve[e].epoch  = eng_pts[e][0].epoch;
        eng_resolve[e].reason = RSN_ROW_LOST;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        eng_count[e] <= '0;
        eng_pts[e] <= '0;
        rec_valid[e] <= 1'b0;
        rec[e] <= '0;
      end else begin
        logic  [1:0] count;
        held_t [1:0] pts;
        count = eng_count[e];
        pts   = eng_pts[e];
        if (take[e]) begin
          rec_valid[e] <= 1'b0;
        end
        if (finish[e]) begin
          if (!eng_lost[e]) begin
            rec_valid[e] <= 1'b1;
            rec[e] <= pts[0];
          end
          pts[0] = pts[1];
          count  = count - 1'b1;
        end
        if (disp_if[e].valid) begin
          pts[count[0]].stream = disp_if[e].point.stream;
          pts[count[0]].scale = disp_if[e].point.scale;
          pts[count[0]].frame = disp_if[e].point.frame;
          pts[count[0]].epoch = disp_if[e].point.epoch;
          pts[count[0]].slot = disp_if[e].slot;
          count = count + 1'b1;
        end
        eng_count[e] <= count;
        eng_pts[e]   <= pts;
      end
    end
  end

  // Writer: one record per cycle, lowest engine first
  always_comb begin
    take = '0;
    wr_resolve = '0;
    credit_if.release_valid = '0;
    credit_if.release_slot = '0;
    for (int e = NE - 1; e >= 0; e--) begin
      if (rec_valid[e] && wr_take[e]) begin
        take = '0;
        take[e] = 1'b1;
      end
    end
    for (int e = 0; e < NE; e++) begin
      if (take[e]) begin
        wr_resolve.valid = 1'b1;
        wr_resolve.stream = rec[e].stream;
        wr_resolve.frame = rec[e].frame;
        wr_resolve.epoch = rec[e].epoch;
        wr_resolve.reason = RSN_EMITTED;
        credit_if.release_valid[e] = 1'b1;
        credit_if.release_slot[e] = rec[e].slot;
      end
    end
  end

  assign credit_if.ring_fill  = {{(MAX_STREAMS - NS) * (RING_IDX_W + 1) {1'b0}}, fill_in};
  assign credit_if.out_halted = '0;

  // Property 3: no stream and scale held by two engines
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < NS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          logic [1:0] holders;
          holders = '0;
          for (int e = 0; e < NE; e++) begin
            logic holds;
            holds = 1'b0;
            for (int i = 0; i < 2; i++) begin
              if (i < eng_count[e] && eng_pts[e][i].stream == STREAM_W'(k) &&
                  eng_pts[e][i].scale == SCALE_W'(s)) begin
                holds = 1'b1;
              end
            end
            holders = holders + 2'(holds);
          end
          assert (holders <= 2'd1);
        end
      end
    end
  end

  logic [NS-1:0][NUM_SCALES-1:0] q_if_pop;
  logic [NS-1:0][NUM_SCALES-1:0] q_if_valid;
  for (genvar k = 0; k < NS; k++) begin : g_q
    assign q_if_pop[k]   = q_if[k].pop;
    assign q_if_valid[k] = q_if[k].head_valid;
  end

  logic [NE-1:0] disp_if_valid;
  logic [NE-1:0][STREAM_W-1:0] disp_if_stream;
  logic [NE-1:0][SCALE_W-1:0] disp_if_scale;
  for (genvar e = 0; e < NE; e++) begin : g_disp
    assign disp_if_valid[e]  = disp_if[e].valid;
    assign disp_if_stream[e] = disp_if[e].point.stream;
    assign disp_if_scale[e]  = disp_if[e].point.scale;
  end

  // Property 2: every pop is, in the same cycle, exactly one dispatch or exactly one drop;
  // no dispatch or drop without a pop
  logic [NS-1:0][2:0] popped;
  always_comb begin
    for (int k = 0; k < NS; k++) begin
      popped[k] = 3'($countones(q_if_pop[k] & q_if_valid[k]));
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < NS; k++) begin
        logic [2:0] outcomes;
        outcomes = 3'(resolve[k].valid);
        for (int e = 0; e < NE; e++) begin
          outcomes = outcomes + 3'(disp_if_valid[e] && (disp_if_stream[e] == STREAM_W'(k)));
        end
        assert (outcomes == popped[k]);
        assert ((q_if_pop[k] & ~q_if_valid[k]) == '0);
        assert (!resolve[k].valid || resolve[k].reason == RSN_DEADLINE ||
                              resolve[k].reason == RSN_RING_FULL ||
                              resolve[k].reason == RSN_STALE);
      end
    end
  end



  // Lemmas tying the claim table to the points the engines hold, which make the
  // exclusivity argument inductive
  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < NS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          logic [2:0] total;
          total = '0;
          for (int e = 0; e < NE; e++) begin
            for (int i = 0; i < 2; i++) begin
              if (i < eng_count[e] && eng_pts[e][i].stream == STREAM_W'(k) &&
                  eng_pts[e][i].scale == SCALE_W'(s)) begin
                total = total + 1'b1;
                assert (u_sched.claim_owner[k][s] == ENGINE_W'(e));
              end
            end
            if (disp_if_valid[e] && disp_if_stream[e] == STREAM_W'(k) &&
                disp_if_scale[e] == SCALE_W'(s)) begin
              total = total + 1'b1;
              assert (u_sched.claim_owner[k][s] == ENGINE_W'(e));
            end
          end
          assert (total == 3'(u_sched.claim_count[k][s]));
          assert (u_sched.claim_valid[k][s] == (u_sched.claim_count[k][s] != '0));
        end
      end
      for (int e = 0; e < NE; e++) begin
        assert (u_sched.eng_points[e] == eng_count[e] + 2'(disp_if_valid[e]));
        assert (eng_count[e] <= 2'd2);
      end
    end
  end

  // Bounded wait at weights 3 and 1: stream k loses at most
  // floor(inc(w_k) / inc(w_j)) + FV_BANK_POINTS + 1 contested decisions in a row to j,
  // which is 9 for stream 0 and 12 for stream 1 at the design's bank of 8 points
  logic [1:0][4:0] losses;
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (init) begin
        losses[k] <= '0;
      end else if (u_sched.dispatch && (u_sched.win_stream == 1'(k))) begin
        losses[k] <= '0;
      end else if (u_sched.dispatch && u_sched.d2_cand[k]) begin
        losses[k] <= losses[k] + 1'b1;
      end else if (!u_sched.backlog[k]) begin
        losses[k] <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int k = 0; k < 2; k++) begin
        assert (int'(losses[k]) <= WAIT_BOUND[k]);
      end
    end
  end

`ifdef WAIT_INDUCTION
  // Invariants of the fair-share argument in Scheduler, Bounded wait, which make the wait
  // bound inductive. Every virtual time stays within a few increments of the system time
  // V, so differences taken modulo 2^24 are exact. While stream k waits, base[k] is V at
  // the decision that started its count. The other stream j then stays at or above
  // base - bank * inc(w_j) + losses * inc(w_j), V is at base or at least inc(w_j) below
  // vt[j], and k stays at or below base + inc(w_k) or at or below its floor. Once V has
  // passed base + inc(w_k), j stays above V and k below it, so j cannot win a contest
  // until k is served, and base is no longer needed.
  localparam int INC[2] = '{int'(INC_TABLE[WEIGHTS[0]]), int'(INC_TABLE[WEIGHTS[1]])};
  localparam int INC_MAX = 65536;

  function automatic int vt_diff(input logic [VT_W-1:0] a, input logic [VT_W-1:0] b);
    logic [VT_W-1:0] diff;
    diff = a - b;
    return int'($signed(diff));
  endfunction

  logic [VT_W-1:0] sys_q;
  logic [1:0] age;
  logic [1:0][VT_W-1:0] wait_base;
  logic [1:0] wait_past;

  always_ff @(posedge clk) begin
    sys_q <= u_sched.sys_time;
    age   <= init ? '0 : ((age == 2'd3) ? age : age + 1'b1);
    for (int k = 0; k < 2; k++) begin
      if (losses[k] == '0) begin
        wait_base[k] <= u_sched.sys_time;
        wait_past[k] <= 1'b0;
      end else if (vt_diff(u_sched.sys_time, wait_base[k]) > INC[k]) begin
        wait_past[k] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && age >= 2'd2) begin
      assert (vt_diff(u_sched.sys_time, sys_q) >= 0);
      assert (vt_diff(u_sched.sys_time, sys_q) <= (u_sched.dispatch_q[0] ? INC_MAX : 0));
      for (int k = 0; k < 2; k++) begin
        int low;
        low = -(FV_BANK_POINTS * INC[k]);
        assert (u_sched.vt_floor[k] == sys_q - VT_W'(FV_BANK_POINTS * INC[k]));
        assert (vt_diff(u_sched.vtime[k], u_sched.sys_time) <= INC[k]);
        assert (vt_diff(u_sched.vtime[k], u_sched.sys_time) >= low - INC_MAX);
        if (u_sched.dispatch_q == '0) begin
          assert (vt_diff(u_sched.vtime[k], u_sched.sys_time) >= low);
        end
      end
      for (int k = 0; k < 2; k++) begin
        int j;
        j = 1 - k;
        if (losses[k] != '0 && !wait_past[k]) begin
          assert (vt_diff(u_sched.vtime[j], wait_base[k]) + FV_BANK_POINTS * INC[j] >=
                  int'(losses[k]) * INC[j]);
          assert (vt_diff(u_sched.sys_time, wait_base[k]) >= 0);
          assert (vt_diff(u_sched.sys_time, wait_base[k]) <= INC[k] + INC_MAX);
          assert (u_sched.sys_time == wait_base[k] ||
                  vt_diff(u_sched.vtime[j], u_sched.sys_time) >= INC[j]);
          assert (vt_diff(u_sched.vtime[k], wait_base[k]) <= INC[k] ||
                  vt_diff(u_sched.vtime[k], u_sched.sys_time) <= -(FV_BANK_POINTS * INC[k]));
        end
        if (losses[k] != '0 && wait_past[k]) begin
          assert (vt_diff(u_sched.vtime[j], u_sched.sys_time) >= INC[j]);
          assert (vt_diff(u_sched.vtime[k], u_sched.sys_time) < 0);
        end
      end
    end
  end
`endif

  // Reachability: a dispatch, a drop and a lost contest
  always_comb begin
    if (rst_n) begin
      cover (|disp_if_valid);
      cover (resolve[0].valid);
      cover (int'(losses[1]) >= 5);
      cover (u_sched.dispatch && u_sched.d2_cand[0] && u_sched.win_stream != 1'b0);
    end
  end

endmodule
