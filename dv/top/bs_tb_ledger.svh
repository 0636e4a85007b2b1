// Admission replay and frame ledger, from the candidates, queues, dispatches and record slots
// seen by the probes of bs_tb_probes.sv

class bs_tb_arrival;
  bit is_token;
  bs_pkg::bs_cand_t cand;
  bs_pkg::bs_tok_t tok;
  longint unsigned cycle;
  longint unsigned entry;
endclass

// A pulse of q_if, an engine dispatch or a slot release, replayed at the falling edge
class bs_tb_probe_event;
  int kind;
  longint unsigned cycle;
  int tag;
  int engine;
  int slot;
  bs_pkg::bs_point_t point;
endclass

localparam int EVENT_ADMIT = 0;
localparam int EVENT_SOF = 1;
localparam int EVENT_EOF = 2;
localparam int EVENT_DISPATCH = 3;
localparam int EVENT_RELEASE = 4;

// Points of one frame of one stream, by full frame number
class bs_tb_ledger_frame;
  int admitted;
  int popped;
  int in_engine;
  bit eof_passed;
  // Replayed by the rules of admission
  int replay_admitted;
  bit eof_decided;
endclass

class bs_tb_adm_stream;
  int stream;

  // Replay: holding queue, pipeline and the counts of the frame context
  bs_tb_arrival arrived[$];
  bs_tb_arrival held[$];
  bs_tb_arrival pipe[$];
  longint unsigned stall_last;
  bit stalling;
  int entry_epoch;
  int context_frame;
  int cell_count[256];
  int frame_count;
  int occupancy[4];
  longint unsigned pops[4][$];
  bit exact;
  string inexact_reason;
  int candidates;
  int admitted;
  int rej_cell;
  int rej_frame;
  int rej_queue;
  longint unsigned replay_admits[$];
  longint unsigned seen_admits[$];
  int admit_mismatches;

  // Ledger: start tokens in decision order, the frame the pulses of q_if belong to
  bs_tb_probe_event events[$];
  int sof_frames[$];
  int ledger_frame;
  bs_tb_ledger_frame frames[int];

  function new(int stream);
    this.stream = stream;
    reset();
  endfunction

  function void reset();
    arrived.delete();
    held.delete();
    pipe.delete();
    stalling = 1'b0;
    stall_last = 0;
    entry_epoch = -1;
    context_frame = -1;
    foreach (cell_count[i]) cell_count[i] = 0;
    frame_count = 0;
    foreach (occupancy[s]) begin
      occupancy[s] = 0;
      pops[s].delete();
    end
    exact = 1'b1;
    inexact_reason = "";
    candidates = 0;
    admitted = 0;
    rej_cell = 0;
    rej_frame = 0;
    rej_queue = 0;
    replay_admits.delete();
    seen_admits.delete();
    admit_mismatches = 0;
    events.delete();
    sof_frames.delete();
    ledger_frame = -1;
    frames.delete();
  endfunction

  function bs_tb_ledger_frame frame(int number);
    if (!frames.exists(number)) frames[number] = new();
    return frames[number];
  endfunction
endclass

class bs_tb_adm_monitor;
  bs_tb_build_t build;
  bs_tb_scoreboard scoreboard;
  bs_tb_model model;
  bs_tb_adm_stream streams[4];
  // Dispatched points by engine and record slot: stream and frame number, -1 when free
  int slot_stream[4][4];
  int slot_frame[4][4];
  bs_tb_probe_event engine_events[$];
  int unpredicted_reported;
  // Cycle of the newest dispatch pulse on any engine
  longint unsigned last_dispatch;

  function new(bs_tb_build_t build, bs_tb_scoreboard scoreboard, bs_tb_model model);
    this.build = build;
    this.scoreboard = scoreboard;
    this.model = model;
    foreach (streams[k]) streams[k] = new(k);
    foreach (slot_stream[e, i]) slot_stream[e][i] = -1;
  endfunction

  // Probe events, sampled at the rising edge of cycle

  function void on_cand(int stream, longint unsigned cycle, bs_pkg::bs_cand_t cand);
    bs_tb_arrival item = new();
    item.is_token = 1'b0;
    item.cand = cand;
    item.cycle = cycle;
    streams[stream].arrived.push_back(item);
  endfunction

  function void on_token(int stream, longint unsigned cycle, bs_pkg::bs_tok_t tok);
    bs_tb_arrival item = new();
    item.is_token = 1'b1;
    item.tok = tok;
    item.cycle = cycle;
    streams[stream].arrived.push_back(item);
  endfunction

  function void on_pop(int stream, longint unsigned cycle, int scale, bs_pkg::bs_point_t head);
    bs_tb_adm_stream state = streams[stream];
    bs_tb_ledger_frame entry = state.frame(int'(head.frame_num));
    state.pops[scale].push_back(cycle);
    entry.popped++;
  endfunction

  function void on_admit(int stream, longint unsigned cycle, logic [1:0] tag);
    bs_tb_probe_event event_item = new();
    event_item.kind = EVENT_ADMIT;
    event_item.cycle = cycle;
    event_item.tag = int'(tag);
    streams[stream].events.push_back(event_item);
  endfunction

  function void on_sof(int stream, longint unsigned cycle);
    bs_tb_probe_event event_item = new();
    event_item.kind = EVENT_SOF;
    event_item.cycle = cycle;
    streams[stream].events.push_back(event_item);
  endfunction

  function void on_eof(int stream, longint unsigned cycle, logic [1:0] tag);
    bs_tb_probe_event event_item = new();
    event_item.kind = EVENT_EOF;
    event_item.cycle = cycle;
    event_item.tag = int'(tag);
    streams[stream].events.push_back(event_item);
  endfunction

  function void on_dispatch(int engine, longint unsigned cycle, int slot, bs_pkg::bs_point_t point);
    bs_tb_probe_event event_item = new();
    event_item.kind = EVENT_DISPATCH;
    event_item.cycle = cycle;
    event_item.engine = engine;
    event_item.slot = slot;
    event_item.point = point;
    engine_events.push_back(event_item);
    last_dispatch = cycle;
  endfunction

  // A slot comes back at the record's last W beat, when the writer drops the record, or
  // when the engine aborts the point
  function void on_release(int engine, longint unsigned cycle, int slot);
    bs_tb_probe_event event_item = new();
    event_item.kind = EVENT_RELEASE;
    event_item.cycle = cycle;
    event_item.engine = engine;
    event_item.slot = slot;
    engine_events.push_back(event_item);
  endfunction

  // The releases of a cycle go before its dispatches, because a slot given back may be
  // taken again at once
  function void replay_engines();
    bs_tb_probe_event pending[$];
    pending = engine_events;
    engine_events.delete();
    foreach (pending[i]) if (pending[i].kind == EVENT_RELEASE) release_slot(pending[i]);
    foreach (pending[i]) if (pending[i].kind == EVENT_DISPATCH) dispatch_slot(pending[i]);
  endfunction

  function void dispatch_slot(bs_tb_probe_event event_item);
    bs_tb_ledger_frame entry;
    int stream = int'(event_item.point.stream);
    int engine = event_item.engine;
    int slot = event_item.slot;
    if (slot_stream[engine][slot] >= 0)
      bs_tb_log::error($sformatf("engine %0d record slot %0d dispatched while held", engine, slot));
    slot_stream[engine][slot] = stream;
    slot_frame[engine][slot] = int'(event_item.point.frame_num);
    entry = streams[stream].frame(slot_frame[engine][slot]);
    entry.in_engine++;
  endfunction

  function void release_slot(bs_tb_probe_event event_item);
    int stream = slot_stream[event_item.engine][event_item.slot];
    bs_tb_ledger_frame entry;
    if (stream < 0) return;
    entry = streams[stream].frame(slot_frame[event_item.engine][event_item.slot]);
    entry.in_engine--;
    slot_stream[event_item.engine][event_item.slot] = -1;
  endfunction

  // Pulses of q_if after the replay has decided the tokens they follow. A start token pulse
  // waits for its token's decision.
  function void replay_queue_events(bs_tb_adm_stream state, longint unsigned cycle);
    while (state.events.size() > 0) begin
      bs_tb_probe_event event_item = state.events[0];
      if (event_item.kind == EVENT_SOF) begin
        if (state.sof_frames.size() == 0) begin
          if (event_item.cycle + 8 < cycle) begin
            bs_tb_log::error($sformatf(
                             "stream %0d: start token pulse at admission in cycle %0d without a start token",
                             state.stream,
                             event_item.cycle
                             ));
            void'(state.events.pop_front());
            continue;
          end
          return;
        end
        begin
          int number = state.sof_frames.pop_front();
          if (number >= 0) state.ledger_frame = number;
        end
      end else if (event_item.kind == EVENT_ADMIT || event_item.kind == EVENT_EOF) begin
        if (state.ledger_frame < 0 || 2'(state.ledger_frame) != 2'(event_item.tag)) begin
          bs_tb_log::error($sformatf(
                           "stream %0d: %s pulse of frame tag %0d in cycle %0d while frame %0d is open at admission",
                           state.stream,
                           event_item.kind == EVENT_ADMIT ? "admit" : "end token",
                           event_item.tag,
                           event_item.cycle,
                           state.ledger_frame
                           ));
        end else if (event_item.kind == EVENT_ADMIT) begin
          bs_tb_ledger_frame entry = state.frame(state.ledger_frame);
          entry.admitted++;
          state.seen_admits.push_back(event_item.cycle);
        end else begin
          state.frame(state.ledger_frame).eof_passed = 1'b1;
        end
      end
      void'(state.events.pop_front());
    end
  endfunction

  // Block reset: everything restarts with the probes' first rising edge out of reset
  function void reset_stream(int stream);
    streams[stream].reset();
    if (stream == 0) begin
      foreach (slot_stream[e, i]) slot_stream[e][i] = -1;
      engine_events.delete();
    end
  endfunction

  // Replay of one cycle: decisions that fall due, then entry into stage 1
  function void step(int stream, longint unsigned cycle);
    bs_tb_adm_stream state = streams[stream];
    bs_tb_arrival item = null;
    if (stream == 0) replay_engines();
    while (state.pipe.size() > 0 && state.pipe[0].entry + ADM_DECIDE_CYCLES <= cycle)
      decide(state, state.pipe.pop_front());
    replay_queue_events(state, cycle);
    compare_admits(state, cycle);
    while (state.arrived.size() > 0 && state.arrived[0].cycle <= cycle) begin
      if (item != null) begin
        bs_tb_log::error($sformatf(
                         "stream %0d: two arrivals at admission in cycle %0d", stream, cycle));
        state.held.push_back(item);
      end
      item = state.arrived.pop_front();
    end
    if (state.stalling && cycle <= state.stall_last) begin
      if (item != null) state.held.push_back(item);
    end else if (state.held.size() > 0) begin
      enter(state, state.held.pop_front(), cycle);
      if (item != null) state.held.push_back(item);
    end else if (item != null) begin
      enter(state, item, cycle);
    end
  endfunction

  function void enter(bs_tb_adm_stream state, bs_tb_arrival item, longint unsigned cycle);
    item.entry = cycle;
    state.pipe.push_back(item);
    if (!item.is_token || item.tok.eof) return;
    if (!item.tok.epoch_only && int'(item.tok.epoch) != state.entry_epoch) begin
      state.stalling = 1'b1;
      state.stall_last = cycle + ADM_STALL_CYCLES;
    end
    state.entry_epoch = int'(item.tok.epoch);
  endfunction

  function string key_of(int stream, int frame_num, bs_pkg::bs_cand_t cand);
    return $sformatf("%0d/%0d/%0d/%0d/%0d", stream, frame_num, cand.scale, cand.x, cand.y);
  endfunction

  function void set_inexact(bs_tb_adm_stream state, string reason);
    if (!state.exact) return;
    state.exact = 1'b0;
    state.inexact_reason = reason;
    bs_tb_log::info($sformatf("stream %0d: admission replay stops: %s", state.stream, reason));
  endfunction

  function void decide(bs_tb_adm_stream state, bs_tb_arrival item);
    longint unsigned cycle = item.entry + ADM_DECIDE_CYCLES;
    if (item.is_token) begin
      if (item.tok.eof) begin
        if (state.context_frame >= 0) begin
          state.frame(state.context_frame).eof_decided = 1'b1;
          check_frame_complete(state, state.context_frame);
        end
      end else if (item.tok.epoch_only) begin
        state.sof_frames.push_back(-1);
      end else begin
        state.context_frame = int'(item.tok.frame_num);
        state.sof_frames.push_back(state.context_frame);
        foreach (state.cell_count[i]) state.cell_count[i] = 0;
        state.frame_count = 0;
        void'(state.frame(state.context_frame));
      end
      return;
    end

    // Candidates before the first start token after reset are ignored
    if (state.context_frame < 0) return;
    state.candidates++;
    if (2'(state.context_frame) != item.cand.frame)
      bs_tb_log::error($sformatf(
                       "stream %0d: candidate of frame tag %0d in frame %0d",
                       state.stream,
                       item.cand.frame,
                       state.context_frame
                       ));
    begin
      string key = key_of(state.stream, state.context_frame, item.cand);
      bs_tb_expect point;
      bs_tb_ledger_frame entry;
      int scale = int'(item.cand.scale);
      if (!model.enabled || !model.tracking[state.stream]) begin
        set_inexact(state, "the model does not follow the stream");
        return;
      end
      if (!scoreboard.expected.exists(key)) begin
        report_unpredicted(state, item);
        set_inexact(state, "a candidate the model does not predict");
        return;
      end
      point = scoreboard.expected[key];
      point.arrived = 1'b1;
      point.decision_cycle = cycle;
      if (!state.exact) return;

      // Pops up to the cycle before the decision have left the queue
      while (state.pops[scale].size() > 0 && state.pops[scale][0] < cycle) begin
        void'(state.pops[scale].pop_front());
        state.occupancy[scale]--;
      end
      if (state.cell_count[point.grid_cell] >= point.cell_cap) begin
        point.decision = ADM_CELL;
        state.rej_cell++;
      end else if (state.frame_count >= point.max_pts) begin
        point.decision = ADM_FRAME;
        state.rej_frame++;
      end else if (state.occupancy[scale] >= build.queue_depth) begin
        point.decision = ADM_QUEUE;
        state.rej_queue++;
      end else begin
        point.decision = ADM_ADMITTED;
        state.admitted++;
        state.cell_count[point.grid_cell]++;
        state.frame_count++;
        state.occupancy[scale]++;
        entry = state.frame(state.context_frame);
        entry.replay_admitted++;
        state.replay_admits.push_back(item.entry + ADM_EVENT_CYCLES);
      end
    end
  endfunction

  // Candidate filter of bs_nms against the model's threshold of the frame
  function void report_unpredicted(bs_tb_adm_stream state, bs_tb_arrival item);
    longint threshold = model.frame_threshold(state.stream, state.context_frame);
    unpredicted_reported++;
    if (unpredicted_reported > 10) return;
    bs_tb_log::error($sformatf(
                     "candidate the model does not predict, at cycle %0d: stream %0d frame %0d scale %0d x %0.4f y %0.4f response %h, the model's threshold of the frame %h",
                     item.cycle,
                     state.stream,
                     state.context_frame,
                     item.cand.scale,
                     real'(item.cand.x) / 16.0,
                     real'(item.cand.y) / 16.0,
                     item.cand.response,
                     threshold
                     ));
  endfunction

  // At a frame's end token every candidate of the model must have arrived
  function void check_frame_complete(bs_tb_adm_stream state, int frame_num);
    int missing = 0;
    longint threshold;
    if (!model.enabled || !model.tracking[state.stream]) return;
    threshold = model.frame_threshold(state.stream, frame_num);
    foreach (scoreboard.emit_order[state.stream][i]) begin
      bs_tb_expect point = scoreboard.emit_order[state.stream][i];
      if (point.frame_num != frame_num || point.arrived) continue;
      missing++;
      if (missing <= 5)
        bs_tb_log::error($sformatf(
                         "candidate of the model never reached admission: stream %0d frame %0d scale %0d x %0.4f y %0.4f response %h, the model's threshold of the frame %h",
                         state.stream,
                         frame_num,
                         point.scale,
                         real'(point.x) / 16.0,
                         real'(point.y) / 16.0,
                         point.response,
                         threshold
                         ));
    end
    if (missing > 0) begin
      bs_tb_log::error($sformatf(
                       "stream %0d frame %0d: %0d candidates of the model missing at its end token",
                       state.stream,
                       frame_num,
                       missing
                       ));
      set_inexact(state, "candidates of the model missing");
    end
  endfunction

  // The admit pulses of q_if against the replayed admissions, up to a few cycles back
  function void compare_admits(bs_tb_adm_stream state, longint unsigned cycle);
    if (!state.exact) begin
      state.seen_admits.delete();
      state.replay_admits.delete();
      return;
    end
    forever begin
      bit replay_old = state.replay_admits.size() > 0 && state.replay_admits[0] + 2 < cycle;
      bit seen_old = state.seen_admits.size() > 0 && state.seen_admits[0] + 2 < cycle;
      if (replay_old && seen_old && state.replay_admits[0] == state.seen_admits[0]) begin
        void'(state.replay_admits.pop_front());
        void'(state.seen_admits.pop_front());
      end else if (seen_old &&
                   (!replay_old || state.seen_admits[0] < state.replay_admits[0])) begin
        mismatch(state, $sformatf("admit pulse in cycle %0d that the replay rejects",
                                  state.seen_admits.pop_front()));
      end else if (replay_old) begin
        mismatch(state, $sformatf("the replay admits a candidate with its event in cycle %0d",
                                  state.replay_admits.pop_front()));
      end else begin
        break;
      end
    end
  endfunction

  function void mismatch(bs_tb_adm_stream state, string what);
    state.admit_mismatches++;
    if (state.admit_mismatches <= 5)
      bs_tb_log::error($sformatf("stream %0d admission differs from the replay: %s", state.stream,
                                 what));
  endfunction

  // Points of a frame that are certainly not resolved: queued, in an engine, or in a record
  // whose responses are due
  function int unresolved(int stream, int frame_num);
    bs_tb_adm_stream state = streams[stream];
    bs_tb_ledger_frame entry;
    int count;
    if (!state.frames.exists(frame_num)) return 0;
    entry = state.frames[frame_num];
    count = entry.admitted - entry.popped + entry.in_engine;
    foreach (scoreboard.slots[addr]) begin
      bs_tb_slot slot = scoreboard.slots[addr];
      if (slot.stream == stream && slot.complete && !slot.acked && slot.responses_due > 0 &&
          slot.record != null && slot.record.frame_num() == (frame_num & 16'hFFFF))
        count++;
    end
    return count;
  endfunction

  // Frames whose end token has passed admission and that have nothing left
  function int frames_clear(int stream, output string open_frames);
    int count = 0;
    open_frames = "";
    foreach (streams[stream].frames[f]) begin
      int left;
      if (!streams[stream].frames[f].eof_passed) continue;
      left = unresolved(stream, f);
      if (left == 0) count++;
      else open_frames = {open_frames, $sformatf(" %0d (%0d left)", f, left)};
    end
    return count;
  endfunction

  // The frame-done count of a statistics snapshot taken before now
  function void check_frames_done(int stream, int unsigned frames_done);
    string open_frames;
    int clear = frames_clear(stream, open_frames);
    if (frames_done > clear)
      bs_tb_log::error($sformatf(
                       "stream %0d: STAT_FRAMES %0d, but only %0d frames have every point resolved; points left in frames%s",
                       stream,
                       frames_done,
                       clear,
                       open_frames
                       ));
  endfunction
endclass
