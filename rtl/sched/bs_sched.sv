// Dispatch of queued points to the engine pool. Every head is evaluated for readiness and
// deadline in its own pipeline; dead and stale heads are dropped at once, and one live head
// per decision goes to the engine under a rotating pointer, chosen by weighted virtual time
// across streams and earliest deadline within a stream. Claims, record slots, ring space
// and the frame and epoch ledger are kept here too.
/* verilator lint_off UNUSEDPARAM */
// Scales 2 and 3 simply never have a head when the second octave is left out.
module bs_sched
  import bs_pkg::*;
  import bs_sched_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int NUM_ENGINES = 3,
    parameter bit ORIENT_EN   = 1'b1,
    parameter bit OCTAVE2_EN  = 1'b1,
    // Banked service in points; the formal harness lowers it to reach the wait bound
    parameter int BANK_POINTS = bs_sched_pkg::CREDIT_POINTS
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  bs_cfg_t         [NUM_STREAMS-1:0][        1:0] cfg,
    input  logic                                           halt,
           bs_q_if.dst                                     q             [NUM_STREAMS],
           bs_wm_if.mon                                    wm            [NUM_STREAMS],
           bs_disp_if.sched                                disp          [NUM_ENGINES],
           bs_credit_if.dst                                credit,
           bs_claim_if.src                                 claim,
    input  bs_resolve_t     [NUM_ENGINES-1:0]              eng_resolve,
    input  bs_resolve_t                                    wr_resolve,
    input  logic            [NUM_STREAMS-1:0]              match_busy,
    output bs_resolve_t     [NUM_STREAMS-1:0]              resolve,
    output logic            [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch,
    output logic            [NUM_STREAMS-1:0]              frame_done,
    output logic            [NUM_STREAMS-1:0][ FTAG_W-1:0] frame_done_tag,
    output logic                                           idle
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int NUM_TAGS = 1 << FTAG_W;
  localparam int NUM_EPOCHS = 1 << EPOCH_W;
  localparam int STREAM_IDX_W = (NUM_STREAMS > 1) ? $clog2(NUM_STREAMS) : 1;
  localparam int ENGINE_IDX_W = (NUM_ENGINES > 1) ? $clog2(NUM_ENGINES) : 1;
  localparam int SPACE_W = RING_IDX_W + 3;

  // Queue heads
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               head_valid;
  bs_point_t [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               head;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               pop;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               pop_q;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               eval_clear;

  // Head flags
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               flags_ok;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               ready;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               dead;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               upright;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0][  TIME_W-1:0] time_left;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               stale;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               epoch_ok;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               live;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               droppable;

  // Engines
  logic      [ NUM_ENGINES-1:0]                                       eng_ready;
  logic      [ NUM_ENGINES-1:0]                                       haar_done;
  logic      [ NUM_ENGINES-1:0][          STREAM_W-1:0]               haar_stream;
  logic      [ NUM_ENGINES-1:0][           SCALE_W-1:0]               haar_scale;
  logic      [ NUM_ENGINES-1:0]                                       abort_valid;
  logic      [ NUM_ENGINES-1:0][            SLOT_W-1:0]               abort_slot;
  logic      [ NUM_ENGINES-1:0][                   1:0]               eng_points;
  logic      [ NUM_ENGINES-1:0][CREDITS_PER_ENGINE-1:0]               slot_busy;
  logic      [ NUM_ENGINES-1:0]                                       eng_open;

  // Claims
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0]               claim_valid;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0][ENGINE_W-1:0] claim_owner;
  logic      [ NUM_STREAMS-1:0][        NUM_SCALES-1:0][         1:0] claim_count;

  // Streams
  logic      [ NUM_STREAMS-1:0][   PTS_IN_FLIGHT_W-1:0]               stream_points;
  logic      [ NUM_STREAMS-1:0][   PTS_IN_FLIGHT_W-1:0]               stream_points_next;
  logic      [ NUM_STREAMS-1:0]                                       ring_ok;
  logic      [ NUM_STREAMS-1:0][              VT_W-1:0]               vtime;
  logic      [        VT_W-1:0]                                       sys_time;
  logic      [ NUM_STREAMS-1:0]                                       backlog;
  logic      [ NUM_STREAMS-1:0][             INC_W-1:0]               vt_inc;
  logic      [ NUM_STREAMS-1:0][              VT_W-1:0]               vt_floor;
  // served_before[j][k]: stream j was dispatched to more recently than stream k
  logic      [ NUM_STREAMS-1:0][       NUM_STREAMS-1:0]               served_before;

  // Ledger
  logic      [ NUM_STREAMS-1:0]                                       newest_valid;
  logic      [ NUM_STREAMS-1:0][            FTAG_W-1:0]               newest_frame;
  /* verilator lint_off UNUSEDSIGNAL */
  // The counts are read by the bound checker only
  logic      [ NUM_STREAMS-1:0][          NUM_TAGS-1:0][LEDGER_W-1:0] frame_count;
  logic      [ NUM_STREAMS-1:0][        NUM_EPOCHS-1:0][LEDGER_W-1:0] epoch_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decision stages
  logic      [ENGINE_IDX_W-1:0]                                       eng_ptr;
  logic                                                               d1_valid;
  logic      [ENGINE_IDX_W-1:0]                                       d1_engine;
  logic      [ NUM_STREAMS-1:0]                                       d1_has;
  logic      [ NUM_STREAMS-1:0][           SCALE_W-1:0]               d1_scale;
  logic      [             1:0]                                       dispatch_q;
  logic                                                               holdoff;
  logic      [ NUM_STREAMS-1:0]                                       d2_cand;
  logic                                                               dispatch;
  logic      [STREAM_IDX_W-1:0]                                       win_stream;
  logic      [     SCALE_W-1:0]                                       win_scale;
  logic      [      SLOT_W-1:0]                                       win_slot;

  // Outputs to the engines
  logic      [ NUM_ENGINES-1:0]                                       disp_valid;
  bs_point_t                                                          disp_point;
  logic                                                               disp_upright;
  logic      [      SLOT_W-1:0]                                       disp_slot;

  // Interface arrays to plain arrays
  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    for (genvar s = 0; s < NUM_SCALES; s++) begin : g_scale
      assign head_valid[k][s] = q[k].head_valid[s];
      assign head[k][s] = q[k].head[s];

      bs_sched_eval #(
          .SCALE    (s),
          .ORIENT_EN(ORIENT_EN)
      ) u_eval (
          .clk         (clk),
          .rst_n       (rst_n),
          .cfg         (cfg[k]),
          .head_valid  (head_valid[k][s]),
          .head        (head[k][s]),
          .pop         (eval_clear[k][s]),
          .wm          (wm[k]),
          .newest_valid(newest_valid[k]),
          .newest_frame(newest_frame[k]),
          .out_epoch   (out_epoch[k]),
          .flags_ok    (flags_ok[k][s]),
          .stale       (stale[k][s]),
          .epoch_ok    (epoch_ok[k][s]),
          .ready       (ready[k][s]),
          .dead        (dead[k][s]),
          .upright     (upright[k][s]),
          .time_left   (time_left[k][s])
      );
    end
    assign q[k].pop = pop_q[k];
  end

  // The pop leaves from a flop, so the queue sees it one cycle after the decision. The
  // head stays visible in that cycle, and its flags are cleared from the decision on.
  assign eval_clear = pop | pop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_q <= '0;
    end else begin
      pop_q <= pop;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Orientation progress and the busy flag are for statistics, and a halted output still
  // resolves its records through the writer, so dispatch does not look at them.
  logic [NUM_ENGINES-1:0] progress_unused;
  logic halted_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign halted_unused = |credit.out_halted;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign progress_unused[e] = disp[e].sii_done ^ disp[e].busy ^ (|disp[e].sii_stream) ^
        (|disp[e].sii_scale);
    assign eng_ready[e] = disp[e].ready;
    assign haar_done[e] = disp[e].haar_done;
    assign haar_stream[e] = disp[e].haar_stream;
    assign haar_scale[e] = disp[e].haar_scale;
    assign abort_valid[e] = disp[e].abort_valid;
    assign abort_slot[e] = disp[e].abort_slot;
    assign disp[e].valid = disp_valid[e];
    assign disp[e].point = disp_point;
    assign disp[e].upright = disp_upright;
    assign disp[e].slot = disp_slot;
  end

  // Head state
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      backlog[k] = 1'b0;
      for (int s = 0; s < NUM_SCALES; s++) begin
        live[k][s] = flags_ok[k][s] && ready[k][s] && !dead[k][s] && !stale[k][s] && epoch_ok[k][s];
        droppable[k][s] = flags_ok[k][s] && (dead[k][s] || stale[k][s]);
        backlog[k] = backlog[k] || live[k][s];
      end
    end
  end

  // Drops, lowest scale first, and the pops of drops and dispatch
  bs_resolve_t [NUM_STREAMS-1:0] drop_next;

  always_comb begin
    pop = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic found;
      found = 1'b0;
      drop_next[k] = '0;
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (!found && droppable[k][s]) begin
          found = 1'b1;
          pop[k][s] = 1'b1;
          drop_next[k].valid = 1'b1;
          drop_next[k].stream = STREAM_W'(k);
          drop_next[k].frame = head[k][s].frame;
          drop_next[k].epoch = head[k][s].epoch;
          if (stale[k][s]) begin
            drop_next[k].reason = RSN_STALE;
          end else if (ring_ok[k]) begin
            drop_next[k].reason = RSN_DEADLINE;
          end else begin
            drop_next[k].reason = RSN_RING_FULL;
          end
        end
      end
    end
    if (dispatch) begin
      pop[win_stream][win_scale] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resolve <= '0;
    end else begin
      resolve <= drop_next;
    end
  end

  // Open engines
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      eng_open[e] = eng_ready[e] && (eng_points[e] < 2'd2) && !(&slot_busy[e]) && !halt;
    end
  end

  // Decision stage 1: each stream's earliest-deadline head for the engine under the pointer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eng_ptr <= '0;
      d1_valid <= 1'b0;
      d1_engine <= '0;
      d1_has <= '0;
      d1_scale <= '0;
    end else begin
      eng_ptr   <= (eng_ptr == ENGINE_IDX_W'(NUM_ENGINES - 1)) ? '0 : eng_ptr + 1'b1;
      d1_valid  <= eng_open[eng_ptr];
      d1_engine <= eng_ptr;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic found;
        logic [SCALE_W-1:0] best;
        found = 1'b0;
        best  = '0;
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (live[k][s] && ring_ok[k] &&
              (!claim_valid[k][s] || (claim_owner[k][s] == ENGINE_W'(eng_ptr)))) begin
            if (!found || (time_left[k][s] < time_left[k][best])) begin
              best = SCALE_W'(s);
            end
            found = 1'b1;
          end
        end
        d1_has[k]   <= found;
        d1_scale[k] <= best;
      end
    end
  end

  // Decision stage 2: smallest virtual time, ties to the stream served least recently.
  // Every pair is compared at once, and the winner is the candidate that beats all others.
  function automatic logic vt_less(input logic [VT_W-1:0] a, input logic [VT_W-1:0] b);
    logic [VT_W-1:0] diff;
    diff = a - b;
    return diff[VT_W-1];
  endfunction

  logic [NUM_STREAMS-1:0][NUM_STREAMS-1:0] beats;
  logic [NUM_STREAMS-1:0] win_onehot;

  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int j = 0; j < NUM_STREAMS; j++) begin
        beats[k][j] = vt_less(vtime[k], vtime[j]) ||
            ((vtime[k] == vtime[j]) && served_before[j][k]);
      end
    end
  end

  always_comb begin
    logic found;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      d2_cand[k] = d1_has[k] && live[k][d1_scale[k]] && ring_ok[k];
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      win_onehot[k] = d2_cand[k];
      for (int j = 0; j < NUM_STREAMS; j++) begin
        if (j != k && d2_cand[j] && !beats[k][j]) begin
          win_onehot[k] = 1'b0;
        end
      end
    end
    found = |d2_cand;
    win_stream = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (win_onehot[k]) begin
        win_stream = STREAM_IDX_W'(k);
      end
    end
    win_scale = d1_scale[win_stream];
    dispatch  = found && d1_valid && !holdoff && eng_open[d1_engine];
    win_slot  = '0;
    for (int i = CREDITS_PER_ENGINE - 1; i >= 0; i--) begin
      if (!slot_busy[d1_engine][i]) begin
        win_slot = SLOT_W'(i);
      end
    end
  end

  // No decision in the two cycles after a dispatch. The credit floor follows the system
  // time one cycle late, so every decision then sees the floor of its own system time.
  assign holdoff = |dispatch_q;

  // Dispatch outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disp_valid <= '0;
      dispatch_q <= '0;
    end else begin
      disp_valid <= '0;
      if (dispatch) begin
        disp_valid[d1_engine] <= 1'b1;
      end
      dispatch_q <= {dispatch_q[0], dispatch};
    end
  end

  always_ff @(posedge clk) begin
    if (dispatch) begin
      disp_point <= head[win_stream][win_scale];
      disp_upright <= upright[win_stream][win_scale];
      disp_slot <= win_slot;
    end
  end

  // Claims, engine points and record slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_valid <= '0;
      claim_owner <= '0;
      claim_count <= '0;
      eng_points  <= '0;
      slot_busy   <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          logic take;
          logic [1:0] done_count;
          logic [1:0] count_next;
          take = dispatch && (win_stream == STREAM_IDX_W'(k)) && (win_scale == SCALE_W'(s));
          done_count = '0;
          for (int e = 0; e < NUM_ENGINES; e++) begin
            done_count = done_count + 2'(haar_done[e] && (haar_stream[e] == STREAM_W'(k)) &&
                                         (haar_scale[e] == SCALE_W'(s)));
          end
          count_next = claim_count[k][s] + 2'(take) - done_count;
          claim_count[k][s] <= count_next;
          claim_valid[k][s] <= (count_next != '0);
          if (take) begin
            claim_owner[k][s] <= ENGINE_W'(d1_engine);
          end
        end
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        logic take;
        take = dispatch && (d1_engine == ENGINE_IDX_W'(e));
        eng_points[e] <= eng_points[e] + 2'(take) - 2'(haar_done[e]);
        for (int i = 0; i < CREDITS_PER_ENGINE; i++) begin
          if ((credit.release_valid[e] && (credit.release_slot[e] == SLOT_W'(i))) ||
              (abort_valid[e] && (abort_slot[e] == SLOT_W'(i)))) begin
            slot_busy[e][i] <= 1'b0;
          end
          if (take && (win_slot == SLOT_W'(i))) begin
            slot_busy[e][i] <= 1'b1;
          end
        end
      end
    end
  end

  // Points in flight per stream and ring space
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      logic [PTS_IN_FLIGHT_W-1:0] done_count;
      done_count = PTS_IN_FLIGHT_W'(wr_resolve.valid && (wr_resolve.stream == STREAM_W'(k)));
      for (int e = 0; e < NUM_ENGINES; e++) begin
        done_count = done_count + PTS_IN_FLIGHT_W'(eng_resolve[e].valid &&
                                                  (eng_resolve[e].stream == STREAM_W'(k)));
      end
      stream_points_next[k] = stream_points[k] - done_count +
          PTS_IN_FLIGHT_W'(dispatch && (win_stream == STREAM_IDX_W'(k)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_points <= '0;
      ring_ok <= '0;
    end else begin
      stream_points <= stream_points_next;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        logic signed [SPACE_W-1:0] space;
        space = $signed(SPACE_W'(cfg[k][out_epoch[k][0]].ring_records)) -
            $signed(SPACE_W'(credit.ring_fill[k])) - $signed(SPACE_W'(stream_points_next[k]));
        ring_ok[k] <= space > 0;
      end
    end
  end

  // Virtual times
  always_comb begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      vt_inc[k] = INC_TABLE[cfg[k][out_epoch[k][0]].weight];
    end
  end

  // Credit floor per stream, BANK_POINTS of its own increments below the system time, one
  // cycle behind. A bank counted in the stream's own points keeps a heavy stream from
  // banking enough virtual time to starve a light one for longer than its deadline.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vt_floor <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        vt_floor[k] <= sys_time - VT_W'(vt_inc[k]) * VT_W'(BANK_POINTS);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vtime <= '0;
      sys_time <= '0;
      for (int j = 0; j < NUM_STREAMS; j++) begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          served_before[j][k] <= j > k;
        end
      end
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (dispatch && (win_stream == STREAM_IDX_W'(k))) begin
          vtime[k] <= vtime[k] + VT_W'(vt_inc[k]);
        end else if (vt_less(vtime[k], vt_floor[k])) begin
          vtime[k] <= vt_floor[k];
        end
      end
      if (dispatch && vt_less(sys_time, vtime[win_stream])) begin
        sys_time <= vtime[win_stream];
      end
      if (dispatch) begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          served_before[win_stream][k] <= (k != int'(win_stream));
          served_before[k][win_stream] <= 1'b0;
        end
      end
    end
  end

  // Claim table out
  always_comb begin
    claim.valid = '0;
    claim.owner = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      claim.valid[k] = claim_valid[k];
      claim.owner[k] = claim_owner[k];
    end
  end

  // Ledger
  logic [NUM_STREAMS-1:0] led_admit;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] led_admit_frame;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] led_admit_epoch;
  logic [NUM_STREAMS-1:0] led_eof;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] led_eof_frame;
  logic [NUM_STREAMS-1:0] led_sof;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] led_sof_frame;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] led_sof_epoch;

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_ledger_in
    assign led_admit[k] = q[k].admit;
    assign led_admit_frame[k] = q[k].admit_frame;
    assign led_admit_epoch[k] = q[k].admit_epoch;
    assign led_eof[k] = q[k].eof;
    assign led_eof_frame[k] = q[k].eof_frame;
    assign led_sof[k] = q[k].sof;
    assign led_sof_frame[k] = q[k].sof_frame;
    assign led_sof_epoch[k] = q[k].sof_epoch;
  end

  bs_sched_ledger #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_ledger (
      .clk           (clk),
      .rst_n         (rst_n),
      .admit         (led_admit),
      .admit_frame   (led_admit_frame),
      .admit_epoch   (led_admit_epoch),
      .eof           (led_eof),
      .eof_frame     (led_eof_frame),
      .sof           (led_sof),
      .sof_frame     (led_sof_frame),
      .sof_epoch     (led_sof_epoch),
      .drop          (resolve),
      .eng_resolve   (eng_resolve),
      .wr_resolve    (wr_resolve),
      .match_busy    (match_busy),
      .frame_done    (frame_done),
      .frame_done_tag(frame_done_tag),
      .out_epoch     (out_epoch),
      .newest_valid  (newest_valid),
      .newest_frame  (newest_frame),
      .frame_count   (frame_count),
      .epoch_count   (epoch_count)
  );

  // Idle when every dispatched point is resolved and the second stage holds no decision.
  // A dispatch decided in the cycle of the HALT write shows in stream_points only from the
  // next edge, so the pending decision is counted here. Flops and halt only, for timing.
  logic decision_pending;

  assign decision_pending = d1_valid && (|d1_has) && !halt;

  always_comb begin
    idle = !decision_pending;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (stream_points[k] != '0) begin
        idle = 1'b0;
      end
    end
  end

endmodule
