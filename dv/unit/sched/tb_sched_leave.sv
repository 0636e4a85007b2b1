// Points leaving an engine by record and by abort in the same cycle, seen from bs_sched.
module tb_sched_leave;
  import bs_pkg::*;
  import bs_sched_pkg::*;

  parameter int NUM_STREAMS = 4;
  parameter int NUM_ENGINES = 3;
  localparam int NUM_TAGS = 1 << FTAG_W;
  localparam int NUM_EPOCHS = 1 << EPOCH_W;
  localparam int DISPATCH_WAIT = 200;
  // The output epoch moves in the cycle after the ledger counts reach 0, so two cycles after
  // the last resolve. The specification gives no latency for frame done or idle, so those
  // two bounds are our own and only catch an event that never comes.
  localparam int FRAME_DONE_LATE = 16;
  localparam int EPOCH_LATE = 2;
  localparam int IDLE_LATE = 8;

  typedef enum int {
    EV_HAAR_DONE,
    EV_ABORT,
    EV_RELEASE,
    EV_WR_RESOLVE,
    EV_SOF,
    EV_EOF,
    EV_ADMIT
  } kind_e;

  typedef struct {
    longint cycle;
    kind_e kind;
    int id;
    int stream;
    int frame;
    int epoch;
    bs_reason_e reason;
  } event_t;

  typedef struct {
    int stream;
    int scale;
    int frame;
    int epoch;
    int engine;
    int slot;
    longint dispatched;
  } point_t;

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int errors = 0;
  string case_name;

  bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg;
  logic halt = 1'b0;

  bs_wm_if wm_if[NUM_STREAMS] ();
  bs_q_if q_if[NUM_STREAMS] ();
  bs_disp_if disp_if[NUM_ENGINES] ();
  bs_credit_if credit_if ();
  bs_claim_if claim_if ();

  bs_resolve_t [NUM_ENGINES-1:0] eng_resolve;
  bs_resolve_t wr_resolve;
  bs_resolve_t [NUM_STREAMS-1:0] resolve;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch;
  logic [NUM_STREAMS-1:0] frame_done;
  logic idle;

  // Driven at the falling edge
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0] head_valid;
  bs_point_t [NUM_STREAMS-1:0][NUM_SCALES-1:0] head;
  logic [NUM_STREAMS-1:0] admit;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] admit_frame;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] admit_epoch;
  logic [NUM_STREAMS-1:0] sof;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] sof_frame;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] sof_epoch;
  logic [NUM_STREAMS-1:0] eof;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] eof_frame;
  logic [NUM_ENGINES-1:0] eng_ready;
  logic [NUM_ENGINES-1:0] haar_done;
  logic [NUM_ENGINES-1:0][STREAM_W-1:0] haar_stream;
  logic [NUM_ENGINES-1:0][SCALE_W-1:0] haar_scale;
  logic [NUM_ENGINES-1:0] abort_valid;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] abort_slot;
  logic [MAX_ENGINES-1:0] release_valid;
  logic [MAX_ENGINES-1:0][SLOT_W-1:0] release_slot;
  logic [MAX_STREAMS-1:0][RING_IDX_W:0] ring_fill;

  // Unit outputs, flattened
  logic [NUM_STREAMS-1:0][NUM_SCALES-1:0] pop;
  logic [NUM_ENGINES-1:0] disp_valid;
  bs_point_t [NUM_ENGINES-1:0] disp_point;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] disp_slot;

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    assign wm_if[k].sii_any = '0;
    assign wm_if[k].sii_newest = '0;
    assign wm_if[k].sii_oldest = '0;
    assign wm_if[k].haar_any = '0;
    assign wm_if[k].haar_newest = '0;
    assign wm_if[k].haar_oldest = '0;
    assign wm_if[k].haar_age = '0;
    assign wm_if[k].fbase_valid = '1;
    assign wm_if[k].fbase = '0;
    assign wm_if[k].closed = '1;
    assign wm_if[k].last_seq = '0;
    assign q_if[k].head_valid = head_valid[k];
    assign pop[k] = q_if[k].pop;
    for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head
      assign q_if[k].head[s] = head[k][s];
    end
    assign q_if[k].admit = admit[k];
    assign q_if[k].admit_frame = admit_frame[k];
    assign q_if[k].admit_epoch = admit_epoch[k];
    assign q_if[k].eof = eof[k];
    assign q_if[k].eof_frame = eof_frame[k];
    assign q_if[k].sof = sof[k];
    assign q_if[k].sof_frame = sof_frame[k];
    assign q_if[k].sof_epoch = sof_epoch[k];
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign disp_valid[e] = disp_if[e].valid;
    assign disp_point[e] = disp_if[e].point;
    assign disp_slot[e] = disp_if[e].slot;
    assign disp_if[e].ready = eng_ready[e];
    assign disp_if[e].sii_done = 1'b0;
    assign disp_if[e].sii_stream = '0;
    assign disp_if[e].sii_scale = '0;
    assign disp_if[e].haar_done = haar_done[e];
    assign disp_if[e].haar_stream = haar_stream[e];
    assign disp_if[e].haar_scale = haar_scale[e];
    assign disp_if[e].busy = 1'b0;
    assign disp_if[e].abort_valid = abort_valid[e];
    assign disp_if[e].abort_slot = abort_slot[e];
  end

  assign credit_if.release_valid = release_valid;
  assign credit_if.release_slot = release_slot;
  assign credit_if.ring_fill = ring_fill;
  assign credit_if.out_halted = '0;

  bs_sched #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .halt       (halt),
      .q          (q_if),
      .wm         (wm_if),
      .disp       (disp_if),
      .credit     (credit_if),
      .claim      (claim_if),
      .eng_resolve(eng_resolve),
      .wr_resolve (wr_resolve),
      .resolve    (resolve),
      .out_epoch  (out_epoch),
      .frame_done (frame_done),
      .frame_done_tag(),
      .match_busy('0),
      .idle       (idle)
  );

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED at cycle %0d (%s): %s", cycle, case_name, msg);
  endtask

  // Test state
  point_t points[$];
  int pending[NUM_STREAMS][NUM_SCALES][$];
  int head_gap[NUM_STREAMS][NUM_SCALES];
  event_t events[$];
  int want[NUM_ENGINES];
  int emitted[NUM_STREAMS];
  int to_plan[$];

  // Reference state, updated at the rising edge from the ports
  int ref_eng_points[NUM_ENGINES];
  bit ref_slot_busy[NUM_ENGINES][CREDITS_PER_ENGINE];
  bit free_last[NUM_ENGINES][CREDITS_PER_ENGINE];
  bit free_decision[NUM_ENGINES][CREDITS_PER_ENGINE];
  int ref_claims[NUM_STREAMS][NUM_SCALES];
  int ref_claim_owner[NUM_STREAMS][NUM_SCALES];
  int ref_inflight[NUM_STREAMS];
  int ref_frame_count[NUM_STREAMS][NUM_TAGS];
  int ref_eof_wait[NUM_STREAMS][NUM_TAGS];
  longint done_due[NUM_STREAMS][$];
  int ref_epoch_count[NUM_STREAMS][NUM_EPOCHS];
  int ref_target_epoch[NUM_STREAMS];
  longint epoch_clear_since[NUM_STREAMS];
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] epoch_shown;
  longint epoch_late_max;
  longint epoch_late_min;
  int frames_done[NUM_STREAMS];
  int frames_ended[NUM_STREAMS];
  int unresolved;
  longint idle_due;
  int leave_cycles;
  longint done_late_max;
  int dispatches;
  int seen_release;
  int seen_dispatch;
  int seen_resolve;
  int seen_eof;
  int seen_aborts;
  int seen_epoch;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch_last;
  logic [MAX_STREAMS-1:0][RING_IDX_W:0] ring_fill_last;

  function automatic int lowest(bit free[CREDITS_PER_ENGINE]);
    for (int s = 0; s < CREDITS_PER_ENGINE; s++) if (free[s]) return s;
    return -1;
  endfunction

  function automatic bs_resolve_t resolve_of(int id, bs_reason_e reason);
    bs_resolve_t r;
    r = '0;
    r.valid = 1'b1;
    r.stream = STREAM_W'(points[id].stream);
    r.frame = FTAG_W'(points[id].frame);
    r.epoch = EPOCH_W'(points[id].epoch);
    r.reason = reason;
    return r;
  endfunction

  // Stimulus of the coming cycle, from the event list
  always @(negedge clk) begin
    admit = '0;
    haar_done = '0;
    abort_valid = '0;
    release_valid = '0;
    eng_resolve = '0;
    wr_resolve = '0;
    sof = '0;
    eof = '0;
    for (int i = 0; i < events.size(); i++) begin
      event_t ev;
      int e;
      ev = events[i];
      if (ev.cycle != cycle) continue;
      e  = (ev.id >= 0) ? points[ev.id].engine : 0;
      case (ev.kind)
        EV_HAAR_DONE, EV_ABORT: begin
          if (haar_done[e]) fail($sformatf("two haar_done pulses on engine %0d", e));
          haar_done[e]   = 1'b1;
          haar_stream[e] = STREAM_W'(points[ev.id].stream);
          haar_scale[e]  = SCALE_W'(points[ev.id].scale);
          if (ev.kind == EV_ABORT) begin
            abort_valid[e] = 1'b1;
            abort_slot[e]  = SLOT_W'(points[ev.id].slot);
            eng_resolve[e] = resolve_of(ev.id, RSN_ROW_LOST);
          end
        end
        EV_RELEASE: begin
          if (release_valid[e]) fail($sformatf("two releases on engine %0d", e));
          release_valid[e] = 1'b1;
          release_slot[e]  = SLOT_W'(points[ev.id].slot);
        end
        EV_WR_RESOLVE: begin
          if (wr_resolve.valid) fail("two writer resolves in one cycle");
          wr_resolve = resolve_of(ev.id, ev.reason);
          if (ev.reason == RSN_EMITTED) begin
            emitted[points[ev.id].stream]++;
            ring_fill[points[ev.id].stream] = ring_fill[points[ev.id].stream] + 1'b1;
          end
        end
        EV_SOF: begin
          sof[ev.stream] = 1'b1;
          sof_frame[ev.stream] = FTAG_W'(ev.frame);
          sof_epoch[ev.stream] = EPOCH_W'(ev.epoch);
        end
        EV_EOF: begin
          eof[ev.stream] = 1'b1;
          eof_frame[ev.stream] = FTAG_W'(ev.frame);
        end
        EV_ADMIT: begin
          point_t p;
          p = points[ev.id];
          if (admit[p.stream]) fail($sformatf("two admits of stream %0d in one cycle", p.stream));
          admit[p.stream] = 1'b1;
          admit_frame[p.stream] = FTAG_W'(p.frame);
          admit_epoch[p.stream] = EPOCH_W'(p.epoch);
          pending[p.stream][p.scale].push_back(ev.id);
        end
        default: ;
      endcase
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      eng_ready[e] = rst_n && want[e] > 0 && ref_eng_points[e] < 2;
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (head_gap[k][s] > 0) head_gap[k][s]--;
        head_valid[k][s] = rst_n && pending[k][s].size() != 0 && head_gap[k][s] == 0;
        head[k][s] = '0;
        if (head_valid[k][s]) begin
          point_t p;
          p = points[pending[k][s][0]];
          head[k][s].stream = STREAM_W'(k);
          head[k][s].scale = SCALE_W'(s);
          head[k][s].frame = FTAG_W'(p.frame);
          head[k][s].epoch = EPOCH_W'(p.epoch);
          head[k][s].x = COORD_W'(pending[k][s][0]);
        end
      end
    end
  end

  // Reference, from what the unit sees and does in the cycle that ends here
  always @(posedge clk) begin
    if (rst_n) begin

      // Pops and dispatches
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (pop[k][s]) begin
            if (!head_valid[k][s]) fail($sformatf("pop of stream %0d scale %0d with no head", k, s));
            else void'(pending[k][s].pop_front());
            head_gap[k][s] = 2;
          end
        end
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (disp_valid[e]) begin
          int id;
          int k;
          int s;
          int space;
          id = int'(disp_point[e].x);
          k = int'(disp_point[e].stream);
          s = int'(disp_point[e].scale);
          dispatches++;
          if (id >= points.size() || points[id].engine >= 0) begin
            fail($sformatf("engine %0d got an unknown point %0d", e, id));
            continue;
          end
          space = int'(cfg[k][out_epoch[k][0]].ring_records) - int'(ring_fill_last[k]) -
              ref_inflight[k];
          if (space <= 0) fail($sformatf("stream %0d dispatched with ring space %0d", k, space));
          if (ref_eng_points[e] >= 2) fail($sformatf("engine %0d got a third point", e));
          if (!free_last[e][disp_slot[e]]) begin
            fail($sformatf("engine %0d got busy slot %0d", e, disp_slot[e]));
          end else if (int'(disp_slot[e]) != lowest(free_decision[e])) begin
            fail($sformatf("engine %0d got slot %0d, lowest free at the decision %0d", e,
                           disp_slot[e], lowest(free_decision[e])));
          end
          if (ref_claims[k][s] != 0 && ref_claim_owner[k][s] != e) begin
            fail($sformatf("stream %0d scale %0d claimed by engine %0d went to %0d", k, s,
                           ref_claim_owner[k][s], e));
          end
          points[id].engine = e;
          points[id].slot = int'(disp_slot[e]);
          points[id].dispatched = cycle;
          ref_slot_busy[e][disp_slot[e]] = 1'b1;
          ref_eng_points[e]++;
          ref_claims[k][s]++;
          ref_claim_owner[k][s] = e;
          ref_inflight[k]++;
          unresolved++;
          want[e]--;
          to_plan.push_back(id);
        end
      end

      // Claims as shown in this cycle
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (claim_if.valid[k][s] != (ref_claims[k][s] != 0) ||
              (ref_claims[k][s] != 0 && int'(claim_if.owner[k][s]) != ref_claim_owner[k][s])) begin
            fail($sformatf("claim of stream %0d scale %0d is %0d by %0d, expected %0d by %0d", k, s,
                           claim_if.valid[k][s], claim_if.owner[k][s], ref_claims[k][s] != 0,
                           ref_claim_owner[k][s]));
          end
        end
      end

      // Meetings of an abort with other events in one cycle
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (abort_valid[e]) begin
          if (release_valid[e]) seen_release++;
          if (disp_valid[e]) seen_dispatch++;
          if (wr_resolve.valid && wr_resolve.stream == eng_resolve[e].stream) seen_resolve++;
          if (eof[eng_resolve[e].stream]) seen_eof++;
          for (int j = e + 1; j < NUM_ENGINES; j++) if (abort_valid[j]) seen_aborts++;
        end
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (out_epoch[k] != out_epoch_last[k]) seen_epoch++;
        out_epoch_last[k] = out_epoch[k];
      end

      // Engine progress and slot returns
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (haar_done[e]) begin
          ref_eng_points[e]--;
          ref_claims[haar_stream[e]][haar_scale[e]]--;
          if (ref_eng_points[e] < 0 || ref_claims[haar_stream[e]][haar_scale[e]] < 0) begin
            fail($sformatf("haar_done on engine %0d without a point", e));
          end
        end
        if (abort_valid[e]) ref_slot_busy[e][abort_slot[e]] = 1'b0;
        if (release_valid[e]) ref_slot_busy[e][release_slot[e]] = 1'b0;
        if (abort_valid[e] && release_valid[e] && abort_slot[e] == release_slot[e]) begin
          fail("abort and release of one slot");
        end
      end

      // Ledger
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (admit[k]) begin
          ref_frame_count[k][admit_frame[k]]++;
          ref_epoch_count[k][admit_epoch[k]]++;
        end
        if (resolve[k].valid) begin
          fail($sformatf("stream %0d dropped a point as %s", k, resolve[k].reason.name()));
        end
        if (eof[k]) begin
          ref_eof_wait[k][eof_frame[k]]++;
          frames_ended[k]++;
        end
        if (sof[k]) ref_target_epoch[k] = int'(sof_epoch[k]);
      end
      for (int e = 0; e <= NUM_ENGINES; e++) begin
        bs_resolve_t r;
        r = (e < NUM_ENGINES) ? eng_resolve[e] : wr_resolve;
        if (r.valid) begin
          ref_frame_count[r.stream][r.frame]--;
          ref_epoch_count[r.stream][r.epoch]--;
          ref_inflight[r.stream]--;
          unresolved--;
          if (ref_frame_count[r.stream][r.frame] < 0 || ref_inflight[r.stream] < 0) begin
            fail($sformatf("stream %0d frame %0d resolved more points than it had", r.stream,
                           r.frame));
          end
        end
      end

      // Frame done, at most FRAME_DONE_LATE cycles after the frame's last resolve
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int f = 0; f < NUM_TAGS; f++) begin
          while (ref_eof_wait[k][f] > 0 && ref_frame_count[k][f] == 0) begin
            ref_eof_wait[k][f]--;
            done_due[k].push_back(cycle + FRAME_DONE_LATE);
          end
        end
        if (frame_done[k]) begin
          frames_done[k]++;
          if (done_due[k].size() == 0) begin
            fail($sformatf("frame done of stream %0d too early", k));
          end else begin
            longint late;
            late = cycle - (done_due[k].pop_front() - FRAME_DONE_LATE);
            if (late > done_late_max) done_late_max = late;
          end
        end
        if (done_due[k].size() != 0 && done_due[k][0] < cycle) begin
          fail($sformatf("frame done of stream %0d missing", k));
          void'(done_due[k].pop_front());
        end
      end

      // Output epoch
      for (int k = 0; k < NUM_STREAMS; k++) begin
        bit clear;
        clear = 1'b1;
        for (int p = 0; p < NUM_EPOCHS; p++) begin
          if (p != ref_target_epoch[k] && ref_epoch_count[k][p] != 0) clear = 1'b0;
        end
        if (out_epoch[k] != epoch_shown[k]) begin
          if (int'(out_epoch[k]) != ref_target_epoch[k] || epoch_clear_since[k] < 0 ||
              cycle - epoch_clear_since[k] < EPOCH_LATE) begin
            fail($sformatf("stream %0d output epoch moved to %0d before epoch %0d drained", k,
                           out_epoch[k], epoch_shown[k]));
          end else begin
            if (cycle - epoch_clear_since[k] > epoch_late_max) begin
              epoch_late_max = cycle - epoch_clear_since[k];
            end
            if (epoch_late_min < 0 || cycle - epoch_clear_since[k] < epoch_late_min) begin
              epoch_late_min = cycle - epoch_clear_since[k];
            end
          end
          epoch_shown[k] = out_epoch[k];
        end
        if (int'(out_epoch[k]) != ref_target_epoch[k]) begin
          if (clear && epoch_clear_since[k] < 0) epoch_clear_since[k] = cycle;
          if (!clear) epoch_clear_since[k] = -1;
          if (epoch_clear_since[k] >= 0 && cycle - epoch_clear_since[k] > EPOCH_LATE) begin
            fail($sformatf("stream %0d output epoch %0d, expected %0d", k, out_epoch[k],
                           ref_target_epoch[k]));
            epoch_clear_since[k] = cycle;
          end
        end else begin
          epoch_clear_since[k] = -1;
        end
      end

      // Idle only with every dispatched point resolved. Idle also drops in the decision
      // cycle of a dispatch, before its point counts here, so only a low run of more than
      // IDLE_LATE cycles with nothing unresolved fails.
      if (idle && unresolved != 0) fail($sformatf("idle with %0d points unresolved", unresolved));
      if (unresolved != 0 || dispatches == 0 || idle) idle_due = cycle + IDLE_LATE;
      else if (!idle && cycle > idle_due) begin
        fail("not idle with every point resolved");
        idle_due = cycle + 1000;
      end

      for (int k = 0; k < NUM_STREAMS; k++) ring_fill_last[k] = ring_fill[k];

      // Free slots after this cycle, and as the decision of the next cycle sees them. A slot
      // returned in a cycle counts from the next one, and a dispatch carries the lowest slot
      // free in its decision cycle, one cycle before the dispatch.
      for (int e = 0; e < NUM_ENGINES; e++) begin
        for (int s = 0; s < CREDITS_PER_ENGINE; s++) begin
          free_decision[e][s] = free_last[e][s] && !ref_slot_busy[e][s];
          free_last[e][s]  = !ref_slot_busy[e][s];
        end
      end
    end
  end

  // Test helpers, all called at the falling edge

  function automatic int new_point(int k, int s, int f, int p);
    point_t pt;
    pt.stream = k;
    pt.scale = s;
    pt.frame = f % NUM_TAGS;
    pt.epoch = p % NUM_EPOCHS;
    pt.engine = -1;
    pt.slot = -1;
    pt.dispatched = -1;
    points.push_back(pt);
    return points.size() - 1;
  endfunction

  task automatic at(longint when, kind_e kind, int id, int k = 0, int f = 0, int p = 0,
                    bs_reason_e reason = RSN_EMITTED);
    event_t ev;
    if (when <= cycle) fail($sformatf("event %s scheduled for past cycle %0d", kind.name(), when));
    ev.cycle = when;
    ev.kind = kind;
    ev.id = id;
    ev.stream = k;
    ev.frame = f % NUM_TAGS;
    ev.epoch = p % NUM_EPOCHS;
    ev.reason = reason;
    events.push_back(ev);
  endtask

  // Admits a point in the coming cycle and shows it at the head of its queue
  task automatic offer(output int id, input int k, input int s, input int f, input int p,
                       input int e);
    id = new_point(k, s, f, p);
    at(cycle + 1, EV_ADMIT, id);
    want[e]++;
    @(negedge clk);
  endtask

  task automatic wait_dispatch(int id);
    longint limit;
    limit = cycle + DISPATCH_WAIT;
    while (points[id].engine < 0 && cycle < limit) @(negedge clk);
    if (points[id].engine < 0) fail($sformatf("point %0d not dispatched", id));
  endtask

  task automatic send(output int id, input int k, input int s, input int f, input int p,
                      input int e);
    offer(id, k, s, f, p, e);
    wait_dispatch(id);
    if (points[id].engine != e) begin
      fail($sformatf("point %0d went to engine %0d, not %0d", id, points[id].engine, e));
    end
  endtask

  task automatic run(int n);
    repeat (n) @(negedge clk);
  endtask

  // Writer side of a record whose last beat leaves the engine in cycle leave
  task automatic record_at(int id, longint leave, int release_after, int resolve_after);
    at(leave + release_after, EV_RELEASE, id);
    at(leave + resolve_after, EV_WR_RESOLVE, id);
  endtask

  task automatic settle();
    run(60);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (pending[k][s].size() != 0) fail($sformatf("stream %0d scale %0d still queued", k, s));
      end
      for (int f = 0; f < NUM_TAGS; f++) begin
        if (ref_frame_count[k][f] != 0) begin
          fail($sformatf("stream %0d frame %0d holds %0d points at the end", k, f,
                         ref_frame_count[k][f]));
        end
      end
      if (frames_done[k] != frames_ended[k]) begin
        fail($sformatf("stream %0d: %0d frames ended, %0d done", k, frames_ended[k],
                       frames_done[k]));
      end
      if (int'(out_epoch[k]) != ref_target_epoch[k]) fail($sformatf("stream %0d epoch", k));
    end
    if (unresolved != 0) fail($sformatf("%0d points unresolved at the end", unresolved));
    if (!idle) fail("not idle at the end");
    begin
      string done_list;
      done_list = "";
      for (int k = 0; k < NUM_STREAMS; k++) done_list = {done_list, $sformatf(" %0d", frames_done[k])};
      $display("%s: %0d points, frames done%s", case_name, points.size(), done_list);
    end
    $display("%s: aborts in the cycle of a release on their engine %0d, a dispatch to it %0d,",
             case_name, seen_release, seen_dispatch);
    $display("%s: a writer resolve of their stream %0d, its frame end %0d, another abort %0d",
             case_name, seen_resolve, seen_eof, seen_aborts);
    $display("%s: output epoch changes %0d", case_name, seen_epoch);
  endtask

  function automatic bs_cfg_t stream_cfg(int ring_records);
    bs_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.width = POS_W'(640);
    c.height = POS_W'(480);
    c.line_period = LINE_PERIOD_W'(1000);
    c.weight = WEIGHT_W'(1);
    c.max_pts = '1;
    c.ring_records = RING_IDX_W'(ring_records);
    return c;
  endfunction

  task automatic start(string name, int ring_records[4]);
    case_name = name;
    rst_n = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      cfg[k][0] = stream_cfg(ring_records[k]);
      cfg[k][1] = cfg[k][0];
      emitted[k] = 0;
      ring_fill[k] = '0;
      ring_fill_last[k] = '0;
      ref_inflight[k] = 0;
      ref_target_epoch[k] = 0;
      epoch_clear_since[k] = -1;
      frames_done[k] = 0;
      frames_ended[k] = 0;
      done_due[k].delete();
      for (int f = 0; f < NUM_TAGS; f++) begin
        ref_frame_count[k][f] = 0;
        ref_eof_wait[k][f] = 0;
      end
      for (int p = 0; p < NUM_EPOCHS; p++) ref_epoch_count[k][p] = 0;
      for (int s = 0; s < NUM_SCALES; s++) begin
        pending[k][s].delete();
        head_gap[k][s] = 0;
        ref_claims[k][s] = 0;
        ref_claim_owner[k][s] = 0;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      want[e] = 0;
      ref_eng_points[e] = 0;
      for (int s = 0; s < CREDITS_PER_ENGINE; s++) begin
        ref_slot_busy[e][s] = 1'b0;
        free_last[e][s] = 1'b1;
        free_decision[e][s] = 1'b1;
      end
    end
    points.delete();
    events.delete();
    to_plan.delete();
    unresolved = 0;
    dispatches = 0;
    seen_release = 0;
    seen_dispatch = 0;
    seen_resolve = 0;
    seen_eof = 0;
    seen_aborts = 0;
    seen_epoch = 0;
    out_epoch_last = '0;
    epoch_shown = '0;
    idle_due = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int k = 0; k < NUM_STREAMS; k++) at(cycle + 1, EV_SOF, -1, k, 0, 0);
    run(2);
  endtask

  // Stream 0 on engine 0: the record of A leaves as lost point B is aborted, both of frame
  // 0, while the writer returns the slot of the earlier record R and resolves it in that
  // same cycle. The frame ends with A as its last point.
  task automatic case_same_stream();
    int r_id, a_id, b_id, c_id;
    longint t;
    start("same stream", '{64, 64, 64, 64});
    send(r_id, 0, 0, 0, 0, 0);
    send(a_id, 0, 1, 0, 0, 0);
    at(cycle + 5, EV_HAAR_DONE, r_id);
    run(6);
    send(b_id, 0, 0, 0, 0, 0);
    at(cycle + 3, EV_HAAR_DONE, a_id);
    at(cycle + 4, EV_EOF, -1, 0, 0);
    at(cycle + 5, EV_SOF, -1, 0, 1, 0);
    t = cycle + 20;
    at(t, EV_ABORT, b_id);
    at(t, EV_RELEASE, r_id);
    at(t, EV_WR_RESOLVE, r_id);
    record_at(a_id, t, 18, 25);
    leave_cycles++;

    // The next point finds the slots of R and B free and A's held
    run(22);
    if (frames_done[0] != 0) fail("frame 0 done before the record of A");
    send(c_id, 0, 2, 1, 0, 0);
    if (points[c_id].slot != 0) begin
      fail($sformatf("point after the leave took slot %0d", points[c_id].slot));
    end
    at(cycle + 4, EV_HAAR_DONE, c_id);
    at(cycle + 6, EV_EOF, -1, 0, 1);
    at(cycle + 40, EV_RELEASE, c_id);
    at(cycle + 43, EV_WR_RESOLVE, c_id);
    settle();
  endtask

  // A of stream 1 and lost point B of stream 2 leave engine 0 together. B is the only point
  // of its frame, and stream 2 has a ring of one record, so its next point on engine 1 must
  // wait for the abort and no longer.
  task automatic case_other_stream();
    int a_id, b_id, d_id, x_id;
    longint t;
    start("other stream", '{64, 64, 1, 64});
    send(x_id, 1, 3, 0, 0, 1);
    send(a_id, 1, 0, 0, 0, 0);
    at(cycle + 2, EV_HAAR_DONE, a_id);
    at(cycle + 3, EV_HAAR_DONE, x_id);
    run(4);
    send(b_id, 2, 1, 0, 0, 0);
    at(cycle + 2, EV_EOF, -1, 2, 0);
    at(cycle + 3, EV_EOF, -1, 1, 0);
    at(cycle + 4, EV_SOF, -1, 2, 1, 0);
    run(5);
    offer(d_id, 2, 2, 1, 0, 1);
    t = cycle + 40;
    at(t, EV_ABORT, b_id);
    at(t, EV_RELEASE, x_id);
    at(t, EV_WR_RESOLVE, x_id);
    record_at(a_id, t, 17, 21);
    leave_cycles++;
    run(38);
    if (points[d_id].engine >= 0) fail("stream 2 dispatched past its one-record ring");
    wait_dispatch(d_id);
    $display("other stream: next point dispatched %0d cycles after the abort",
             points[d_id].dispatched - t);
    at(cycle + 3, EV_ABORT, d_id);
    at(cycle + 4, EV_EOF, -1, 2, 1);
    settle();
  endtask

  // Stream 3 has moved to epoch 1. The last two points of epoch 0, one frame, end in one
  // cycle, record R by the writer and lost point B by its abort, while A's record leaves
  // with the abort. The frame is done once and the epoch moves, and the waiting head of
  // epoch 1 goes out after it.
  task automatic case_last_open();
    int r_id, a_id, b_id, n_id;
    longint t;
    start("last open", '{64, 64, 64, 64});
    send(r_id, 3, 0, 0, 0, 2);
    at(cycle + 2, EV_HAAR_DONE, r_id);
    at(cycle + 30, EV_RELEASE, r_id);
    run(3);
    send(a_id, 0, 0, 0, 0, 2);
    send(b_id, 3, 1, 0, 0, 2);
    at(cycle + 2, EV_HAAR_DONE, a_id);
    at(cycle + 3, EV_EOF, -1, 3, 0);
    at(cycle + 4, EV_SOF, -1, 3, 1, 1);
    run(6);
    offer(n_id, 3, 0, 1, 1, 1);
    t = cycle + 50;
    at(t, EV_ABORT, b_id);
    at(t, EV_WR_RESOLVE, r_id);
    record_at(a_id, t, 20, 24);
    leave_cycles++;
    run(49);
    if (points[n_id].engine >= 0) fail("head of the new epoch went out before the old one drained");
    if (frames_done[3] != 0) fail("frame done before its last points");
    wait_dispatch(n_id);
    $display("last open: new epoch dispatched %0d cycles after the leave",
             points[n_id].dispatched - t);
    at(cycle + 2, EV_HAAR_DONE, n_id);
    at(cycle + 3, EV_EOF, -1, 3, 1);
    at(cycle + 10, EV_RELEASE, n_id);
    at(cycle + 14, EV_WR_RESOLVE, n_id);
    settle();
  endtask

  // Engine 1 holds all four slots: records R0 and R1 wait on a stalled write channel, A's
  // last beat leaves and B is aborted. The head waiting for engine 1 takes B's slot after
  // the abort. Its own abort later meets the release of R1 and the resolve of R0.
  task automatic case_write_stall();
    int r0, r1, a_id, b_id, c_id, d_id;
    longint t;
    longint u;
    start("write stall", '{64, 64, 64, 64});
    send(r0, 1, 0, 0, 0, 1);
    send(r1, 1, 1, 0, 0, 1);
    at(cycle + 2, EV_HAAR_DONE, r0);
    at(cycle + 3, EV_HAAR_DONE, r1);
    run(4);
    send(a_id, 1, 0, 0, 0, 1);
    send(b_id, 2, 0, 0, 0, 1);
    at(cycle + 2, EV_HAAR_DONE, a_id);
    run(3);
    offer(c_id, 1, 2, 0, 0, 1);
    t = cycle + 60;
    at(t, EV_ABORT, b_id);
    leave_cycles++;
    run(59);
    if (points[c_id].engine >= 0) fail("dispatch with every slot of the engine held");
    wait_dispatch(c_id);
    if (points[c_id].slot != points[b_id].slot) begin
      fail($sformatf("point after the abort took slot %0d, not %0d", points[c_id].slot,
                     points[b_id].slot));
    end
    u = cycle + 30;
    at(u - 4, EV_RELEASE, r0);
    at(u, EV_ABORT, c_id);
    at(u, EV_RELEASE, r1);
    at(u, EV_WR_RESOLVE, r0);
    at(u + 1, EV_WR_RESOLVE, r1);
    at(u + 2, EV_EOF, -1, 1, 0);
    at(u + 2, EV_EOF, -1, 2, 0);
    at(u + 3, EV_SOF, -1, 1, 1, 0);
    record_at(a_id, u, 40, 44);
    run(34);
    send(d_id, 1, 3, 1, 0, 1);
    at(cycle + 2, EV_HAAR_DONE, d_id);
    at(cycle + 3, EV_EOF, -1, 1, 1);
    at(cycle + 40, EV_RELEASE, d_id);
    at(cycle + 44, EV_WR_RESOLVE, d_id);
    settle();
  endtask

  // Every engine leaves by record and abort, in consecutive cycles and then two in one
  // cycle, all points of stream 0 frame 0, whose end arrives in the cycle of the last abort
  task automatic case_back_to_back();
    int a[NUM_ENGINES];
    int b[NUM_ENGINES];
    int c[2];
    longint t;
    start("back to back", '{64, 64, 64, 64});
    for (int e = 0; e < NUM_ENGINES; e++) begin
      send(a[e], 0, e, 0, 0, e);
      send(b[e], 0, e, 0, 0, e);
      at(cycle + 2, EV_HAAR_DONE, a[e]);
      run(3);
    end
    t = cycle + 10;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      at(t + e, EV_ABORT, b[e]);
      leave_cycles++;
    end
    for (int e = 0; e < NUM_ENGINES - 1; e++) record_at(a[e], t + e, 20, 24);
    run(30);
    send(c[0], 0, 0, 0, 0, 0);
    send(c[1], 0, 1, 0, 0, 1);
    t = cycle + 8;
    at(t - 4, EV_RELEASE, a[NUM_ENGINES-1]);
    at(t, EV_ABORT, c[0]);
    at(t, EV_ABORT, c[1]);
    at(t, EV_WR_RESOLVE, a[NUM_ENGINES-1]);
    at(t, EV_EOF, -1, 0, 0);
    run(8);
    if (frames_done[0] != 0) fail("frame done before its last points");
    settle();
  endtask

  // A third point is offered to the engine while lost point B is still on it, and B's abort
  // is moved through the cycles around that point's dispatch, so that the slot of B comes
  // free in the cycle of a dispatch into another slot and in the cycle of its decision
  task automatic case_dispatch_sweep();
    int hits_dispatch = 0;
    int hits_decision = 0;
    start("dispatch sweep", '{64, 64, 64, 64});
    for (int lag = 4; lag <= 20; lag++) begin
      int a_id, b_id, d_id;
      longint t;
      send(a_id, 0, 0, 0, 0, 0);
      send(b_id, 1, 0, 0, 0, 0);
      at(cycle + 1, EV_HAAR_DONE, a_id);
      run(2);
      offer(d_id, 2, 1, 0, 0, 0);
      t = cycle + lag - 1;
      at(t, EV_ABORT, b_id);
      leave_cycles++;
      record_at(a_id, t, 20, 24);
      wait_dispatch(d_id);
      if (points[d_id].dispatched == t) hits_dispatch++;
      if (points[d_id].dispatched == t + 1) hits_decision++;
      if (points[d_id].dispatched >= t - 1 && points[d_id].dispatched <= t + 2) begin
        $display("dispatch sweep: dispatch %0d cycles after the abort, into slot %0d",
                 points[d_id].dispatched - t, points[d_id].slot);
      end
      while (cycle <= t) @(negedge clk);
      run(2);
      at(cycle + 1, EV_HAAR_DONE, d_id);
      at(cycle + 30, EV_RELEASE, d_id);
      at(cycle + 34, EV_WR_RESOLVE, d_id);
      run(40);
    end
    at(cycle + 1, EV_EOF, -1, 0, 0);
    at(cycle + 1, EV_EOF, -1, 1, 0);
    at(cycle + 1, EV_EOF, -1, 2, 0);
    $display("dispatch sweep: abort in the dispatch cycle %0d times, in the decision cycle %0d",
             hits_dispatch, hits_decision);
    if (hits_dispatch == 0 || hits_decision == 0) fail("no abort met a dispatch or a decision");
    settle();
  endtask

  // Random traffic in which a third of the points are lost. Each point is planned as it is
  // dispatched, under the engine's own rules: haar_done in dispatch order and one per cycle,
  // a lost point's abort after the haar_done of the point before it. Half of the aborts are
  // put on a cycle that already holds a release of the same engine, a writer resolve or a
  // frame end.
  longint haar_used[NUM_ENGINES][longint];
  longint release_used[NUM_ENGINES][longint];
  longint wr_used[longint];
  longint admit_used[NUM_STREAMS][longint];
  longint last_haar[NUM_ENGINES];

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic longint free_cycle(longint from, ref longint used[longint]);
    longint c;
    c = from;
    while (used.exists(c)) c++;
    used[c] = 1;
    return c;
  endfunction

  task automatic plan(int id, int lost_pct);
    int e;
    longint earliest;
    e = points[id].engine;
    earliest = points[id].dispatched + urand(2, 12);
    if (earliest <= last_haar[e]) earliest = last_haar[e] + 1;
    if (earliest <= cycle) earliest = cycle + 1;
    if (urand(0, 99) < lost_pct) begin
      longint when;
      when = -1;

      // Look for a cycle that already holds a release of this engine or a writer resolve
      if (urand(0, 1) == 1) begin
        kind_e wanted;
        wanted = (urand(0, 1) == 1) ? EV_RELEASE : EV_WR_RESOLVE;
        for (int i = 0; i < events.size() && when < 0; i++) begin
          if (events[i].cycle >= earliest && events[i].cycle < earliest + 40 &&
              !haar_used[e].exists(events[i].cycle) && events[i].kind == wanted &&
              (wanted == EV_WR_RESOLVE || points[events[i].id].engine == e)) begin
            when = events[i].cycle;
          end
        end
      end
      if (when < 0) when = free_cycle(earliest, haar_used[e]);
      else haar_used[e][when] = 1;
      last_haar[e] = when;
      at(when, EV_ABORT, id);
    end else begin
      longint done;
      longint rel;
      done = free_cycle(earliest, haar_used[e]);
      last_haar[e] = done;
      at(done, EV_HAAR_DONE, id);
      rel = free_cycle(done + ((urand(0, 3) == 0) ? urand(40, 160) : urand(12, 30)),
                       release_used[e]);
      at(rel, EV_RELEASE, id);
      at(free_cycle(rel + urand(4, 20), wr_used), EV_WR_RESOLVE, id);
    end
  endtask

  task automatic case_random(int total, int lost_pct);
    int offered = 0;
    int frame_no[NUM_STREAMS];
    int epoch_no[NUM_STREAMS];
    int in_frame[NUM_STREAMS];
    int frame_size[NUM_STREAMS];
    bit open[NUM_STREAMS];
    longint eof_at[NUM_STREAMS];
    bit queued_any;
    int lost = 0;
    longint limit;
    start("random", '{64, 16, 8, 64});
    for (int e = 0; e < NUM_ENGINES; e++) begin
      want[e] = 1 << 30;
      haar_used[e].delete();
      release_used[e].delete();
      last_haar[e] = 0;
    end
    wr_used.delete();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      admit_used[k].delete();
      frame_no[k] = 0;
      epoch_no[k] = 0;
      in_frame[k] = 0;
      frame_size[k] = urand(2, 12);
      open[k] = 1'b1;
      eof_at[k] = 0;
    end
    limit = cycle + 400 * total;
    queued_any = 1'b0;
    while ((offered < total || unresolved != 0 || to_plan.size() != 0 || queued_any) &&
           cycle < limit) begin
      // Plan the points dispatched in the last cycle
      while (to_plan.size() != 0) begin
        int id;
        int first_event;
        id = to_plan.pop_front();
        first_event = events.size();
        plan(id, lost_pct);
        if (events[first_event].kind == EV_ABORT) lost++;
      end

      // Consumer of the rings
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (ring_fill[k] != 0 && urand(0, 99) < 20) ring_fill[k] = ring_fill[k] - 1'b1;
      end

      // Frames and points
      queued_any = 1'b0;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        bit queued;
        queued = 1'b0;
        for (int s = 0; s < NUM_SCALES; s++) if (pending[k][s].size() != 0) queued = 1'b1;
        if (queued) queued_any = 1'b1;
        if (open[k] && (in_frame[k] >= frame_size[k] || offered >= total)) begin
          // Half the frames end in the cycle of an abort of one of their points
          eof_at[k] = cycle + 4;
          if (urand(0, 1) == 1) begin
            for (int i = 0; i < events.size(); i++) begin
              if (events[i].kind == EV_ABORT && events[i].cycle >= cycle + 4 &&
                  points[events[i].id].stream == k &&
                  points[events[i].id].frame == frame_no[k] % NUM_TAGS) begin
                eof_at[k] = events[i].cycle;
                break;
              end
            end
          end
          at(eof_at[k], EV_EOF, -1, k, frame_no[k]);
          open[k] = 1'b0;
        end else if (!open[k] && !queued && offered < total && cycle > eof_at[k]) begin
          frame_no[k]++;
          if (out_epoch[k] == EPOCH_W'(epoch_no[k]) && urand(0, 99) < 25) epoch_no[k]++;
          at(cycle + 2, EV_SOF, -1, k, frame_no[k], epoch_no[k]);
          in_frame[k] = 0;
          frame_size[k] = urand(2, 12);
          open[k] = 1'b1;
        end else if (open[k] && offered < total && urand(0, 99) < 8 &&
                     !admit_used[k].exists(cycle + 3)) begin
          int id;
          id = new_point(k, urand(0, NUM_SCALES - 1), frame_no[k], epoch_no[k]);
          admit_used[k][cycle+3] = 1;
          at(cycle + 3, EV_ADMIT, id);
          in_frame[k]++;
          offered++;
        end
      end
      @(negedge clk);
    end
    if (cycle >= limit) fail("random traffic did not drain");
    $display("random: %0d points, %0d lost", offered, lost);
    settle();
    if (seen_release == 0 || seen_dispatch == 0 || seen_resolve == 0 || seen_eof == 0 ||
        (seen_aborts == 0 && NUM_ENGINES > 1) || seen_epoch == 0) begin
      fail("random traffic missed a meeting of an abort or an epoch change");
    end
  endtask

  initial begin
    string only;
    int unsigned seed;
    int total;
    int lost_pct;
    if (!$value$plusargs("case=%s", only)) only = "all";
    if (!$value$plusargs("points=%d", total)) total = 600;
    if (!$value$plusargs("lost=%d", lost_pct)) lost_pct = 35;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int e = 0; e < NUM_ENGINES; e++) begin
      haar_stream[e] = '0;
      haar_scale[e] = '0;
      abort_slot[e] = '0;
      eng_resolve[e] = '0;
    end
    release_slot = '0;
    ring_fill = '0;
    sof_frame = '0;
    sof_epoch = '0;
    eof_frame = '0;
    admit_frame = '0;
    admit_epoch = '0;
    leave_cycles = 0;
    done_late_max = 0;
    epoch_late_max = 0;
    epoch_late_min = -1;
    // The directed cases need four streams and three engines
    if (NUM_STREAMS < 4 || NUM_ENGINES < 3) only = "random";
    if (only == "all" || only == "same_stream") case_same_stream();
    if (only == "all" || only == "other_stream") case_other_stream();
    if (only == "all" || only == "last_open") case_last_open();
    if (only == "all" || only == "write_stall") case_write_stall();
    if (only == "all" || only == "back_to_back") case_back_to_back();
    if (only == "all" || only == "dispatch_sweep") case_dispatch_sweep();
    if (only == "all" || only == "random") case_random(total, lost_pct);
    if (leave_cycles > 0) begin
      $display("%0d cycles in which an engine aborted a point as a record left it", leave_cycles);
    end
    $display("frame done at most %0d cycles after the frame's last resolve", done_late_max);
    $display("output epoch moved %0d to %0d cycles after the old epoch drained", epoch_late_min,
             epoch_late_max);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #400000;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
