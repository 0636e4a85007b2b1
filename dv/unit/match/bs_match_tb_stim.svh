// Record plans of the streams and the drivers of the tap

  // One record of a stream plan
  class match_record;
    int stream;
    longint frame;
    int epoch;
    bit taken;
    bit discard;
    bit prompt;
    bit dropped;
    int ring_idx;
    bs_tlm_match_rec model_rec;
    logic [AXI_DATA_W-1:0] beats[REC_BEATS];
    bs_tlm_match_take_e take;

    // Cycles of its issue pulse, its first and last beat, its commit or discard, the
    // hand-over of its entry (or its not-stored pulse) and its end in the matcher
    longint issued = -1;
    longint first_beat = -1;
    longint last_beat = -1;
    longint end_input = -1;
    longint answered = -1;
    longint finished = -1;
  endclass

  typedef enum int {
    EVENT_RECORD,
    EVENT_DONE,
    EVENT_EPOCH
  } event_kind_e;

  // Plan events of a stream in ring order. A done with a positive gap comes exactly that
  // many cycles after the stream's previous end event, and one with a negative gap waits for
  // the test to open the barrier. A record with a positive gap commits no earlier than that
  // many cycles after the previous end event.
  class match_event;
    event_kind_e kind;
    match_record record;
    longint frame;
    int epoch;
    bs_tlm_match_set_t set;
    int gap;
    real key;
  endclass

  // Frame done as the checks follow it
  class done_info;
    longint frame;
    longint arrival;
    int prefix;
    bit required;
  endclass

  // Keypoint of a stream's scene, which its frames sample with jitter
  class scene_point;
    int x;
    int y;
    bit lap;
    shortint desc[DESC_DIM];
  endclass

  // ---------------------------------------------------------------------------
  // Knobs

  int active[$];
  int recs_min = 0;
  int recs_max = 30;
  int empty_pct = 10;
  int interleave_pct = 50;
  int discard_pct = 5;
  int dup_pct = 5;
  int border_pct = 5;
  int cluster_pct = 30;
  int disabled_pct = 20;
  int visit_small_pct = 20;
  int ready_pct = 70;
  int ended_max = 40;
  int beat_gap_pct = 20;
  int start_pct = 10;
  int end_delay_max = 12;
  int done_delay_max = 20;
  int jitter = 48;
  int noise = 200;
  int restrict_parity = -1;

  // Frames whose first record goes behind the first record of the next frame, commits held
  // back as by a write stall, and frame dones behind the records of done_lag frames later
  int swap_pct = 0;
  int hold_pct = 0;
  int hold_max = 2000;
  int done_lag = 0;

  // Records past the writer's issue decision whose beats have not all left
  int issue_ahead = 3;

  // Unanswered queries of a stream at which the writer model stops picking its records
  int open_max = 2 * MATCH_PTS - 4;

  // A record of frame f may start once the dones of the frames before f - frames_ahead have
  // been issued. A long write stall lets records run further ahead than the default.
  int frames_ahead = 1;

  // ---------------------------------------------------------------------------
  // Plan generation

  match_event plan[NUM_STREAMS][$];
  int gen_epoch[NUM_STREAMS];
  bs_tlm_match_set_t gen_set[NUM_STREAMS];
  longint gen_frame[NUM_STREAMS];
  int gen_ring[NUM_STREAMS];
  int ring_span[NUM_STREAMS];
  int gen_width[NUM_STREAMS];
  int gen_height[NUM_STREAMS];
  scene_point scene[NUM_STREAMS][$];
  int records_made;

  // Frames whose first record committed after a record of a later frame, and those of them
  // that committed before the matcher had taken the done of the frame before
  longint newest_commit[NUM_STREAMS];
  longint last_swap[NUM_STREAMS];
  int swaps;
  int swaps_before_done;

  function automatic int urand(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int clamp(input int v, input int lo, input int hi);
    return (v < lo) ? lo : (v > hi) ? hi : v;
  endfunction

  function automatic bs_tlm_match_set_t random_set(input bit enable);
    bs_tlm_match_set_t s;
    int span;
    int roll;
    s.enable = enable;
    s.sign = 1'(urand(0, 1));
    s.shift = urand(MATCH_SHIFT_MIN, MATCH_SHIFT_MAX);
    span = 1 << s.shift;
    roll = urand(0, 99);
    if (roll < 25) s.radius = span;
    else if (roll < 40) s.radius = urand(1, 8);
    else s.radius = urand(span / 4, span);
    if (urand(0, 99) < visit_small_pct) s.visit_max = urand(1, 16);
    else if (urand(0, 99) < 40) s.visit_max = MATCH_VISIT_MAX;
    else s.visit_max = urand(17, MATCH_VISIT_MAX);
    s.ratio = (urand(0, 99) < 40) ? 164 : urand(0, 255);
    return s;
  endfunction

  function automatic shortint random_component();
    int roll = urand(0, 99);
    if (roll < 3) return shortint'(urand(-32768, 32767));
    if (roll < 6) return shortint'((urand(0, 1) ? 1 : -1) * urand(16256, 16512));
    if (roll < 12) return shortint'(128 * urand(-40, 40) + (urand(0, 1) ? 63 : 64));
    return shortint'(urand(-4000, 4000));
  endfunction

  // Scene of a stream, spread over the frame with a few dense spots
  function automatic void new_scene(input int k, input int points);
    scene[k].delete();
    for (int i = 0; i < points; i++) begin
      scene_point p = new();
      if (urand(0, 99) < cluster_pct) begin
        int s = urand(0, 3);
        int cx = 16 * ((s * 7919 + k * 104729) % gen_width[k]);
        int cy = 16 * ((s * 6007 + k * 7727) % gen_height[k]);
        p.x = clamp(cx + urand(-300, 300), 0, 16 * gen_width[k] - 1);
        p.y = clamp(cy + urand(-300, 300), 0, 16 * gen_height[k] - 1);
      end else begin
        p.x = urand(0, 16 * gen_width[k] - 1);
        p.y = urand(0, 16 * gen_height[k] - 1);
      end
      p.lap = 1'(urand(0, 1));
      for (int j = 0; j < DESC_DIM; j++) p.desc[j] = random_component();
      scene[k].push_back(p);
    end
  endfunction

  // Beats of a record as they leave on W
  function automatic void fill_beats(match_record r, input int flags_extra);
    bs_rec_hdr_t hdr;
    hdr = '0;
    hdr.x = COORD_W'(r.model_rec.x);
    hdr.y = COORD_W'(r.model_rec.y);
    hdr.scale_code = 8'(urand(0, 255));
    hdr.flags = 8'({flags_extra[0], r.model_rec.lap});
    hdr.angle = ANGLE_W'(urand(0, 65535));
    hdr.response = RESP_W'($urandom);
    hdr.frame_num = FRAME_NUM_W'(r.model_rec.frame_num);
    hdr.sigma = SIGMA_W'(urand(0, 65535));
    r.beats[0] = hdr;
    for (int b = 1; b < REC_BEATS; b++) begin
      for (int j = 0; j < 8; j++) begin
        r.beats[b][16*j+:16] = r.model_rec.desc[8*(b-1)+j];
      end
    end
  endfunction

  function automatic match_record add_record(input int k, input longint frame, input int x,
                                             input int y, input bit lap,
                                             input shortint desc[DESC_DIM],
                                             input bit discard = 1'b0, input bit prompt = 1'b0);
    match_record r = new();
    match_event e = new();
    if (x < 0 || x >= 16 * MAX_WIDTH || y < 0 || y >= 16 * MAX_HEIGHT) begin
      fail($sformatf("keypoint (%0d, %0d) outside the largest frame", x, y));
    end
    r.stream = k;
    r.frame = frame;
    r.epoch = gen_epoch[k];
    r.taken = gen_set[k].enable;
    r.discard = discard;
    r.prompt = prompt;
    r.model_rec = new();
    r.model_rec.frame_num = int'(frame % 65536);
    r.model_rec.x = x;
    r.model_rec.y = y;
    r.model_rec.lap = lap;
    r.model_rec.desc = desc;
    r.model_rec.epoch = gen_epoch[k];
    r.model_rec.set = gen_set[k];
    if (!discard) begin
      r.ring_idx = gen_ring[k];
      gen_ring[k] = (gen_ring[k] + 1) % ring_span[k];
    end
    r.model_rec.ring_idx = r.ring_idx;
    fill_beats(r, urand(0, 1));
    records_made++;
    e.kind = EVENT_RECORD;
    e.record = r;
    e.frame = frame;
    plan[k].push_back(e);
    return r;
  endfunction

  function automatic void add_done(input int k, input longint frame, input int gap = 0);
    match_event e = new();
    e.kind = EVENT_DONE;
    e.frame = frame;
    e.gap = gap;
    plan[k].push_back(e);
  endfunction

  // Epochs count every change of the stream's output settings. The tap and the banks see
  // them modulo 4 and 2.
  function automatic void add_epoch(input int k, input bs_tlm_match_set_t set);
    match_event e = new();
    gen_epoch[k]++;
    gen_set[k] = set;
    e.kind = EVENT_EPOCH;
    e.epoch = gen_epoch[k];
    e.set = set;
    plan[k].push_back(e);
  endfunction

  // Start of a run after reset: frame 0, a random epoch and ring, a fresh scene
  function automatic void start_stream(input int k, input bs_tlm_match_set_t set,
                                       input int ring_start = 0);
    plan[k].delete();
    gen_epoch[k] = epoch_target[k] + urand(0, 3);
    epoch_target[k] = gen_epoch[k];
    gen_set[k] = set;
    gen_frame[k] = 0;
    ring_span[k] = 2 * urand(16, 32768);
    gen_ring[k] = ring_start % ring_span[k];
    gen_width[k] = 2 * urand(32, MAX_WIDTH / 2);
    gen_height[k] = urand(32, MAX_HEIGHT);
    new_scene(k, (recs_max > 12) ? recs_max : 12);
  endfunction

  // A keypoint of the scene with jitter, or a copy of the previous one, or one at the border
  shortint last_desc[NUM_STREAMS][DESC_DIM];
  int last_x[NUM_STREAMS];
  int last_y[NUM_STREAMS];
  bit last_lap[NUM_STREAMS];

  function automatic void make_point(input int k, output int x, output int y, output bit lap,
                                     output shortint desc[DESC_DIM], input int hint = -1);
    int xmax = 16 * gen_width[k] - 1;
    int ymax = 16 * gen_height[k] - 1;
    if (urand(0, 99) < dup_pct && records_made > 0) begin
      x = last_x[k];
      y = last_y[k];
      lap = last_lap[k];
      desc = last_desc[k];
      return;
    end
    begin
      int pick = (hint >= 0 && urand(0, 99) < 70) ? hint % scene[k].size()
               : urand(0, scene[k].size() - 1);
      scene_point p = scene[k][pick];
      x = clamp(p.x + urand(-jitter, jitter), 0, xmax);
      y = clamp(p.y + urand(-jitter, jitter), 0, ymax);
      lap = (urand(0, 99) < 5) ? !p.lap : p.lap;
      for (int j = 0; j < DESC_DIM; j++) begin
        desc[j] = shortint'(clamp(int'(p.desc[j]) + urand(-noise, noise), -32768, 32767));
      end
    end
    if (urand(0, 99) < border_pct) begin
      case (urand(0, 3))
        0: x = urand(0, 16 * 40);
        1: x = xmax - urand(0, 16 * 40);
        2: y = urand(0, 16 * 40);
        default: y = ymax - urand(0, 16 * 40);
      endcase
      if (urand(0, 3) == 0) x = urand(0, 1) ? 0 : xmax;
      if (urand(0, 3) == 0) y = urand(0, 1) ? 0 : ymax;
      x = clamp(x, 0, xmax);
      y = clamp(y, 0, ymax);
    end
    if (restrict_parity >= 0) begin
      int width = 16 << gen_set[k].shift;
      if (((x / width) % 2) != restrict_parity) x = (x + width <= xmax) ? x + width : x - width;
    end
    last_x[k] = x;
    last_y[k] = y;
    last_lap[k] = lap;
    last_desc[k] = desc;
  endfunction

  // Key of the first record of a frame, or one past every key
  function automatic real first_key(match_event events[$], input longint frame);
    real key = 1.0e9;
    foreach (events[j]) begin
      if (events[j].kind == EVENT_RECORD && events[j].frame == frame && events[j].key < key) begin
        key = events[j].key;
      end
    end
    return key;
  endfunction

  // Frames of one epoch in ring order. Each record is placed at a key in its frame's unit
  // interval, moved by up to interleave_pct of half a frame, so that neighbouring frames
  // mix and frames two apart never do. The done of a frame follows its last record and
  // may follow some records of the next frame.
  function automatic void random_frames(input int k, input int frames);
    match_event events[$];
    match_event done_list[$];
    int done_wait[$];
    int ring_start = gen_ring[k];
    real spread = 0.45 * interleave_pct / 100.0;
    real last_done = -1.0;
    longint first = gen_frame[k];
    for (int i = 0; i < frames; i++) begin
      int count = (urand(0, 99) < empty_pct) ? 0 : urand(recs_min, recs_max);
      real keys[$];
      match_event d = new();
      for (int j = 0; j < count; j++) begin
        int wiggle = urand(-1000, 1000);
        keys.push_back(i + (j + 0.5) / count + spread * wiggle / 1000.0);
      end
      keys.sort();
      for (int j = 0; j < count; j++) begin
        int x, y;
        bit lap;
        shortint desc[DESC_DIM];
        match_event e;
        make_point(k, x, y, lap, desc, j);
        void'(add_record(k, first + i, x, y, lap, desc, urand(0, 99) < discard_pct));
        e = plan[k].pop_back();
        e.key = keys[j];
        events.push_back(e);
      end
      d.kind = EVENT_DONE;
      d.frame = first + i;
      done_list.push_back(d);
      done_wait.push_back(urand(0, 1000));
    end

    // Swaps. The records of frame i that come before the first record of frame i + 1 move
    // right behind it, so long as they still end before frame i + 2 starts.
    if (swap_pct > 0) begin
      for (int i = 0; i + 1 < frames; i++) begin
        real ahead = first_key(events, first + i + 1);
        real limit = first_key(events, first + i + 2);
        int moved = 0;
        if (urand(0, 99) >= swap_pct) continue;
        if (ahead > limit - 0.01 || ahead > i + 2 - spread - 0.02) continue;
        foreach (events[j]) begin
          if (events[j].frame == first + i && events[j].key < ahead) begin
            moved++;
            events[j].key = ahead + 1.0e-7 * moved;
          end
        end
      end
    end

    // Dones behind the last record of their frame
    foreach (done_list[i]) begin
      match_event d = done_list[i];
      real last_key = -1.0;
      foreach (events[j]) begin
        if (events[j].kind == EVENT_RECORD && events[j].frame == d.frame
            && events[j].key > last_key) begin
          last_key = events[j].key;
        end
      end
      if (last_key < 0.0) last_key = i + 0.5;
      d.key = last_key + spread * done_wait[i] / 1000.0 + 1.0e-4;
      if (d.key > i + 2 - spread - 0.01) d.key = i + 2 - spread - 0.01;
      if (d.key <= last_done) d.key = last_done + 1.0e-4;
      last_done = d.key;
      events.push_back(d);
    end
    events.sort(e) with (e.key);

    // Ring indices in ring order
    gen_ring[k] = ring_start;
    foreach (events[i]) begin
      match_record r = events[i].record;
      if (r != null && !r.discard) begin
        r.ring_idx = gen_ring[k];
        r.model_rec.ring_idx = gen_ring[k];
        gen_ring[k] = (gen_ring[k] + 1) % ring_span[k];
      end
      plan[k].push_back(events[i]);
    end
    gen_frame[k] = first + frames;
  endfunction

  // Epochs of frames, some with matching off, each switch after the frames of the last
  function automatic void random_epochs(input int k, input int epochs, input int frames_min,
                                        input int frames_max);
    for (int i = 0; i < epochs; i++) begin
      int start;
      if (i > 0) add_epoch(k, random_set(urand(0, 99) >= disabled_pct));
      start = plan[k].size();
      random_frames(k, urand(frames_min, frames_max));
      if (done_lag > 0) alias_dones(k, start, done_lag);
    end
  endfunction

  // The ledger counts a stream's points by a 2-bit frame tag, so once records of frame f + 4
  // are out its done of frame f waits for them too, and after a longer stall for those of
  // f + 8 as well. Every done of the plan from event first on moves behind the last record
  // of the frames up to lag later.
  function automatic void alias_dones(input int k, input int first, input int lag);
    match_event records[$];
    match_event done_list[$];
    int last_record[$];
    int d = 0;
    while (plan[k].size() > first) begin
      match_event e = plan[k].pop_back();
      if (e.kind == EVENT_DONE) done_list.push_front(e);
      else records.push_front(e);
    end

    // Last record of frame f + lag or earlier, for each done
    foreach (done_list[j]) begin
      int last = -1;
      foreach (records[i]) if (records[i].frame <= done_list[j].frame + lag) last = i;
      last_record.push_back(last);
    end

    while (d < done_list.size() && last_record[d] < 0) plan[k].push_back(done_list[d++]);
    foreach (records[i]) begin
      plan[k].push_back(records[i]);
      while (d < done_list.size() && last_record[d] == i) plan[k].push_back(done_list[d++]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers

  bs_tlm_match model[NUM_STREAMS];
  bs_tlm_match_set_t bank_set[NUM_STREAMS][2];
  int out_gen[NUM_STREAMS];
  int epoch_target[NUM_STREAMS];
  int beat_ptr[NUM_STREAMS];
  int end_ptr[NUM_STREAMS];
  int cur_epoch[NUM_STREAMS];
  longint bank_time[NUM_STREAMS];
  longint last_end[NUM_STREAMS];
  longint head_due[NUM_STREAMS];
  bit done_held[NUM_STREAMS];
  match_record issued_records[$];
  match_record sending;
  int send_beat;
  int in_flight;
  int next_stream;
  longint issue_cycle[NUM_STREAMS];
  int records_dropped;
  longint room_waits;
  longint reset_end;
  bit first_after_reset;
  bit barrier_open;
  longint barrier_cycle;

  // Records of each stream: taken ones from their first beat until some cycles after their
  // end, every taken one since reset for the frame done checks, entries expected in order
  match_record live[NUM_STREAMS][$];
  match_record taken_list[NUM_STREAMS][$];
  match_record stored_q[NUM_STREAMS][$];
  match_record not_stored_q[NUM_STREAMS][$];
  int dones_issued[NUM_STREAMS];
  int dones_ahead;
  int taken_ends[NUM_STREAMS];
  int open_queries[NUM_STREAMS];
  done_info dones[NUM_STREAMS][$];

  // Cycle from which the done marker of a frame has left and its queries have finished
  longint release_time[NUM_STREAMS][longint];
  int release_ptr[NUM_STREAMS];

  function automatic void write_bank(input int k, input int bank, input bs_tlm_match_set_t s);
    bs_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.match_enable = s.enable;
    c.match_sign = s.sign;
    c.match_shift = MATCH_SHIFT_W'(s.shift);
    c.match_radius = MATCH_RADIUS_W'(s.radius);
    c.match_visit_max = MATCH_VISIT_W'(s.visit_max);
    c.match_ratio = MATCH_RATIO_W'(s.ratio);
    c.match_size = RING_IDX_W'(urand(2, 32768));
    c.ring_records = RING_IDX_W'(urand(2, 32768));
    cfg_next[k][bank] = c;
    bank_set[k][bank] = s;
  endfunction

  // Settings of a stream as its plan starts
  function automatic void load_banks(input int k);
    write_bank(k, gen_epoch[k] % 2, gen_set[k]);
    write_bank(k, 1 - gen_epoch[k] % 2, random_set(1'(urand(0, 1))));
    cur_epoch[k] = gen_epoch[k];
  endfunction

  // Writer rules for a record apart from room: eight records from issue to end, records of
  // the output epoch only, and a pick no earlier than three cycles after the stream's last
  // issue pulse
  function automatic bit may_start(input match_record r);
    int k = r.stream;
    if (in_flight >= 8) return 1'b0;
    if (cycle < issue_cycle[k] + 3) return 1'b0;
    if (r.epoch != out_gen[k]) return 1'b0;
    if (r.frame > dones_issued[k] + frames_ahead) return 1'b0;
    if (!r.taken) return 1'b1;
    if (open_queries[k] >= open_max) return 1'b0;
    return 1'b1;
  endfunction

  // Next record of a stream whose beats may go, or null
  function automatic match_record next_record(input int k);
    while (beat_ptr[k] < plan[k].size()) begin
      match_event e = plan[k][beat_ptr[k]];
      if (e.kind == EVENT_RECORD) return e.record;
      if (e.kind == EVENT_EPOCH && (end_ptr[k] <= beat_ptr[k] || cycle <= bank_time[k])) return null;
      beat_ptr[k]++;
    end
    return null;
  endfunction

  task automatic note_first_beat(match_record r);
    int k = r.stream;
    r.first_beat = cycle;
    if (!r.taken) return;
    taken_list[k].push_back(r);
    live[k].push_back(r);
    if (!r.discard) open_queries[k]++;
  endtask

  // Issue decision, streams in turn. A record is picked only while the matcher has room
  // for it, and its issue pulse is on the tap in the next cycle. Under halt a record
  // without room is dropped as the writer drops it for a full ring, and never sent.
  task automatic drive_issue();
    tap.issue <= '0;
    if (issued_records.size() >= issue_ahead || !(first_after_reset || urand(0, 99) < start_pct)) return;
    for (int i = 0; i < NUM_STREAMS; i++) begin
      int k = (next_stream + i) % NUM_STREAMS;
      match_record r = next_record(k);
      if (r == null || !may_start(r)) continue;
      if (!tap.room[k] && !halt) begin
        room_waits++;
        continue;
      end
      beat_ptr[k]++;
      next_stream = (k + 1) % NUM_STREAMS;
      if (tap.room[k]) begin
        tap.issue[k] <= 1'b1;
        issue_cycle[k] = cycle + 1;
        r.issued = cycle + 1;
        issued_records.push_back(r);
        in_flight++;
        progress = cycle;
      end else begin
        r.dropped = 1'b1;
        records_dropped++;
      end
      break;
    end
  endtask

  // Beats of the issued records in order, one record at a time with random gaps, the
  // first beat no earlier than the cycle after the issue pulse
  task automatic drive_beats();
    tap.beat_valid <= 1'b0;
    if (sending == null && issued_records.size() > 0 && issued_records[0].issued <= cycle) begin
      sending = issued_records.pop_front();
      send_beat = 0;
    end
    first_after_reset = 1'b0;
    if (sending != null && urand(0, 99) >= beat_gap_pct) begin
      tap.beat_valid <= 1'b1;
      tap.beat_stream <= STREAM_W'(sending.stream);
      tap.beat_epoch <= EPOCH_W'(sending.epoch);
      tap.beat <= BEAT_W'(send_beat);
      tap.beat_data <= sending.beats[send_beat];
      if (send_beat == 0) note_first_beat(sending);
      progress = cycle;
      if (send_beat == REC_BEATS - 1) begin
        sending.last_beat = cycle;
        sending = null;
      end else begin
        send_beat++;
      end
    end
  endtask

  function automatic void model_check(input int k);
    if (model[k].errors.size() > 0) begin
      fail($sformatf("stream %0d stimulus outside the rules: %s", k, model[k].errors[0]));
    end
  endfunction

  // Output epoch of each stream, one step per cycle towards the epoch of its plan while the
  // matcher holds none of its records
  task automatic drive_epochs();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (out_gen[k] < epoch_target[k] && !match_busy[k]) out_gen[k]++;
      out_epoch[k] <= EPOCH_W'(out_gen[k]);
    end
  endtask

  task automatic issue_record(input int k, match_record r);
    r.end_input = cycle;
    in_flight--;
    last_end[k] = cycle;
    progress = cycle;
    if (r.discard) begin
      tap.discard[k] <= 1'b1;
    end else begin
      // Every record of frame f comes before the first record of frame f + 2, so the
      // matcher may take the done of frame f at a commit of frame f + 2 or later
      if (r.taken) begin
        while (r.frame >= dones_issued[k] + 2) begin
          take_done(k, dones_issued[k]);
          dones_ahead++;
        end
        if (r.frame < newest_commit[k] && r.frame != last_swap[k]) begin
          logic [FRAME_NUM_W-1:0] behind;
          swaps++;
          last_swap[k] = r.frame;
          behind = FRAME_NUM_W'(r.frame - 1) - dut.u_frames.next_done[k];
          if (!behind[FRAME_NUM_W-1]) swaps_before_done++;
        end
        if (r.frame > newest_commit[k]) newest_commit[k] = r.frame;
      end
      tap.commit[k] <= 1'b1;
      tap.commit_idx[k] <= RING_IDX_W'(r.ring_idx);
      r.take = model[k].commit(r.model_rec);
      model_check(k);
    end
    if (!r.taken) return;
    taken_ends[k]++;
    if (r.discard) begin
      r.answered = cycle;
      r.finished = cycle;
    end else if (r.take == MATCH_STORED) begin
      stored_q[k].push_back(r);
    end else begin
      not_stored_q[k].push_back(r);
    end
  endtask

  // Frame done as the matcher may take it, from the ledger or from a commit two frames on
  task automatic take_done(input int k, input longint frame);
    done_info d = new();
    d.frame = frame;
    d.arrival = cycle;
    d.prefix = taken_ends[k];
    d.required = bank_set[k][cur_epoch[k]%2].enable;
    dones[k].push_back(d);
    dones_issued[k]++;
    model[k].frame_done(int'(frame % 65536));
    model_check(k);
  endtask

  // Frame done of the ledger. Frames are numbered from 0 after reset and each has one.
  task automatic issue_done(input int k, match_event e);
    if (e.frame >= dones_issued[k]) take_done(k, e.frame);
    if (e.gap < 0) barrier_cycle = cycle;
    tap.done[k] <= 1'b1;
    tap.done_tag[k] <= FTAG_W'(e.frame % 4);
    last_end[k] = cycle;
    progress = cycle;
  endtask

  // Whether nothing of the stream's older settings is left in the matcher
  function automatic bit stream_quiet(input int k);
    foreach (live[k][i]) if (live[k][i].finished < 0) return 1'b0;
    return !match_busy[k];
  endfunction

  // Commits, discards and frame done per stream in plan order
  task automatic drive_ends();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      tap.commit[k] <= 1'b0;
      tap.discard[k] <= 1'b0;
      tap.done[k] <= 1'b0;
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      bit issued = 1'b0;
      bit done_issued = 1'b0;
      while (end_ptr[k] < plan[k].size() && !issued) begin
        match_event e = plan[k][end_ptr[k]];
        case (e.kind)
          EVENT_RECORD: begin
            match_record r = e.record;
            if (!r.dropped) begin
              if (r.last_beat < 0 || r.last_beat >= cycle) break;
              if (head_due[k] < 0 && e.gap > 0) begin
                head_due[k] = last_end[k] + e.gap;
              end else if (head_due[k] < 0) begin
                head_due[k] = r.prompt ? cycle : cycle + urand(0, end_delay_max);
                if (hold_pct > 0 && urand(0, 99) < hold_pct) begin
                  head_due[k] += urand(hold_max / 2, hold_max);
                end
              end
              if (done_issued) begin
                if (urand(0, 99) >= 30) break;
              end else if (cycle < head_due[k]) begin
                break;
              end
              issue_record(k, r);
              issued = 1'b1;
            end
          end
          EVENT_DONE: begin
            if (done_issued) break;
            if (e.gap < 0 && !barrier_open) break;

            // A done also waits until the unit has taken the done of frame f - 4. Frames of a
            // few cycles are far shorter than the ingress contract allows, and their dones
            // would otherwise pile up behind records that wait for a region clear.
            if (e.frame >= 4 && (!release_time[k].exists(e.frame - 4)
                                 || cycle < release_time[k][e.frame-4])) begin
              done_held[k] = 1'b1;
              break;
            end
            if (head_due[k] < 0) begin
              if (e.gap > 0) head_due[k] = (done_held[k] ? cycle : last_end[k]) + e.gap;
              else if (e.gap < 0) head_due[k] = cycle;
              else head_due[k] = ((last_end[k] + 1 > cycle) ? last_end[k] + 1 : cycle)
                                 + urand(0, done_delay_max);
            end
            if (cycle < head_due[k]) break;
            if (e.gap > 0 && cycle != head_due[k]) begin
              fail($sformatf("stream %0d frame done %0d missed its cycle", k, e.frame));
            end
            issue_done(k, e);
            done_issued = 1'b1;
          end
          default: begin
            if (!stream_quiet(k) || out_gen[k] != epoch_target[k]) break;
            write_bank(k, e.epoch % 2, e.set);
            cur_epoch[k] = e.epoch;
            epoch_target[k] = e.epoch;
            bank_time[k] = cycle;
            issued = 1'b1;
          end
        endcase
        end_ptr[k]++;
        head_due[k] = -1;
        done_held[k] = 1'b0;
      end
    end
  endtask
