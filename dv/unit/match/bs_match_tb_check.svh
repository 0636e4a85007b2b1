// Writer model on the entry port and the checks of every output

  // Latency allowed for match_busy after a record's first beat and after its end
  localparam int BUSY_RISE = 4;
  localparam int BUSY_FALL = 4;

  // Entries handed over and not yet ended, per stream in order
  match_record ended_q[NUM_STREAMS][$];
  longint ended_due[NUM_STREAMS][$];

  // Running maximum of the answer cycles over each stream's taken records in order
  longint answer_max[NUM_STREAMS][$];

  // Frame done events whose entries have all ended, match_done pulses, and the events the
  // last pulse covers
  int done_ready[NUM_STREAMS];
  int done_pulses[NUM_STREAMS];
  int done_covered[NUM_STREAMS];

  // Entries and not-stored pulses seen, and a log of hand-over cycles for the timing tests
  int entries_seen[NUM_STREAMS];
  int found_seen;
  int capped_seen;
  int no_prev_seen;
  int prev_cut_seen;
  int ratio_seen;
  int tie_seen;
  int not_stored_seen[NUM_STREAMS];
  bit measure;
  longint handover_cycle[$];
  int handover_visits[$];
  bit handover_capped[$];

  // Halt: the cycle it rose, entries handed over while halted, halts with queries waiting
  longint halt_since;
  int halts_with_waiting;
  int stale_index_base;

  // Entry output of the previous cycle, for the stability check
  logic entry_valid_q;
  logic entry_ready_q;
  bs_match_entry_t entry_data_q;
  logic [STREAM_W-1:0] entry_stream_q;
  logic rst_n_q;

  function automatic bit is_active(input int k);
    foreach (active[i]) if (active[i] == k) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string entry_text(input bs_match_entry_t e);
    return $sformatf("idx %0d frame %0d best %0d flags %b cand %0d distances %0d %0d",
                     e.ring_idx, e.frame_num, e.best_idx, e.flags[4:0], e.candidates,
                     e.best_dist, e.second_dist);
  endfunction

  task automatic take_entry(input int k, input bs_match_entry_t got, input longint c);
    bs_tlm_match_out_t expected;
    match_record r;
    if (!is_active(k)) fail($sformatf("entry on idle stream %0d", k));
    if (model[k].out.size() == 0) begin
      fail($sformatf("stream %0d entry before its previous frame was done, or none due: %s", k,
                     entry_text(got)));
    end
    expected = model[k].out.pop_front();
    if (got !== expected.entry) begin
      fail($sformatf("stream %0d entry mismatch\n  expected %s\n  seen     %s", k,
                     entry_text(expected.entry), entry_text(got)));
    end
    if (stale_index_base > 0 && got.flags[MFLAG_FOUND] && int'(got.best_idx) < stale_index_base) begin
      fail($sformatf("stream %0d entry reports candidate %0d from before the reset", k,
                     got.best_idx));
    end
    r = stored_q[k].pop_front();
    r.answered = c;
    open_queries[k]--;
    entries_seen[k]++;
    found_seen += got.flags[MFLAG_FOUND];
    ratio_seen += got.flags[MFLAG_RATIO];
    no_prev_seen += got.flags[MFLAG_NO_PREV];
    prev_cut_seen += got.flags[MFLAG_PREV_CUT];
    capped_seen += got.flags[MFLAG_CAPPED];
    tie_seen += got.flags[MFLAG_FOUND] && got.best_dist == got.second_dist;
    if (measure) begin
      handover_cycle.push_back(c);
      handover_visits.push_back(expected.visits);
      handover_capped.push_back(got.flags[MFLAG_CAPPED]);
    end
    if (halt && c > halt_since + HALT_DRAIN) begin
      fail($sformatf("stream %0d entry %0d cycles after halt rose", k, c - halt_since));
    end
    ended_q[k].push_back(r);
    ended_due[k].push_back(c + 1 + urand(0, ended_max));
    progress = cycle;
  endtask

  // Records of a stream still in the matcher, for a failure report
  function automatic void dump_stream(input int k);
    $display("stream %0d at cycle %0d (reset end %0d): room %0d, open queries %0d, regions %0d", k,
             cycle, reset_end, tap.room[k], open_queries[k], model[k].region_count());
    foreach (dones[k][i]) begin
      done_info d = dones[k][i];
      $display("  done of frame %0d at %0d after %0d records, released %0d", d.frame, d.arrival,
               d.prefix, release_time[k].exists(d.frame) ? release_time[k][d.frame] : -1);
    end
    foreach (taken_list[k][i]) begin
      match_record r = taken_list[k][i];
      if (r.finished >= 0 && r.first_beat < reset_end + 4000) continue;
      $display("  ring %0d frame %0d issue %0d beats %0d to %0d end %0d answered %0d discard %0d",
               r.ring_idx, r.frame, r.issued, r.first_beat, r.last_beat, r.end_input, r.answered,
               r.discard);
    end
  endfunction

  task automatic take_not_stored(input int k, input longint c);
    match_record r;
    if (not_stored_q[k].size() == 0) begin
      dump_stream(k);
      fail($sformatf("stream %0d not_stored pulse that the model does not expect", k));
    end
    r = not_stored_q[k].pop_front();
    r.answered = c;
    r.finished = c;
    open_queries[k]--;
    not_stored_seen[k]++;
    progress = cycle;
  endtask

  // Prefix maxima of the answer cycles, as far as every record has one
  task automatic update_prefix(input int k);
    while (answer_max[k].size() < taken_list[k].size() &&
           taken_list[k][answer_max[k].size()].answered >= 0) begin
      longint t = taken_list[k][answer_max[k].size()].answered;
      if (answer_max[k].size() > 0 && answer_max[k][$] > t) t = answer_max[k][$];
      answer_max[k].push_back(t);
    end

    // A frame's region is free once its done and every query before that done are through
    while (release_ptr[k] < dones[k].size()) begin
      done_info d = dones[k][release_ptr[k]];
      longint t = d.arrival;
      if (d.prefix > answer_max[k].size()) break;
      if (d.prefix > 0 && answer_max[k][d.prefix-1] > t) t = answer_max[k][d.prefix-1];
      release_time[k][d.frame] = t + 64;
      release_ptr[k]++;
    end
  endtask

  // Checks of the outputs of cycle c
  task automatic check_outputs(input longint c);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      bit need_high = 1'b0;
      bit may_high = 1'b0;
      update_prefix(k);

      // match_done: never ahead of a done whose frame and every frame before it have all
      // their entries ended. Records of the next frame committed before the done may or
      // may not be waited for.
      while (done_ready[k] < dones[k].size()) begin
        done_info d = dones[k][done_ready[k]];
        bit open = 1'b0;
        if (d.arrival > c) break;
        foreach (live[k][i]) begin
          if (live[k][i].frame <= d.frame && (live[k][i].finished < 0 || live[k][i].finished > c)) open = 1'b1;
        end
        if (open) break;
        done_ready[k]++;
      end
      if (match_done[k]) begin
        done_pulses[k]++;
        if (done_pulses[k] > done_ready[k]) begin
          fail($sformatf("stream %0d match_done pulse %0d, %0d frame done events complete", k,
                         done_pulses[k], done_ready[k]));
        end
        done_covered[k] = done_ready[k];
      end

      // match_busy: high while a taken record has not ended, low soon after the last end
      foreach (live[k][i]) begin
        match_record r = live[k][i];
        if (r.first_beat > c) continue;
        if (r.first_beat <= c - BUSY_RISE && (r.finished < 0 || r.finished > c)) need_high = 1'b1;
        if (r.finished < 0 || r.finished >= c - BUSY_FALL || r.first_beat >= c - BUSY_FALL) begin
          may_high = 1'b1;
        end
      end
      if (need_high && !match_busy[k]) fail($sformatf("stream %0d match_busy low with a record held", k));
      if (!may_high && match_busy[k]) fail($sformatf("stream %0d match_busy high with no record held", k));
      while (live[k].size() > 0 && live[k][0].finished >= 0 && live[k][0].finished < c - 16) begin
        void'(live[k].pop_front());
      end
    end

    // idle never with an entry waiting
    if (entry.valid && idle) fail("idle high with an entry waiting");
  endtask

  // STATUS.IDLE as the register file shows it, one flop behind idle. Once it reads 1 with
  // halt set, idle must stay high and no entry may come until halt falls.
  logic idle_view;
  bit halted_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_view = 1'b0;
      halted_idle = 1'b0;
    end else begin
      if (!halt) halted_idle = 1'b0;
      else if (idle_view) halted_idle = 1'b1;
      if (halted_idle && (!idle || entry.valid)) begin
        fail($sformatf("under halt after STATUS.IDLE read 1: idle %0d, entry valid %0d", idle,
                       entry.valid));
      end
      idle_view = idle;
    end
  end

  // Outputs during reset, from its second cycle
  task automatic check_reset_outputs();
    if (idle) fail("idle high in reset");
    if (entry.valid) fail("entry valid in reset");
    if (match_busy != '0 || not_stored != '0 || match_done != '0) fail("event output in reset");
  endtask

  // Entry port: hand-over and stability of the cycle that ended, not-stored pulses
  task automatic observe_entries();
    longint c = cycle - 1;
    if (entry_valid_q && !entry_ready_q && rst_n_q) begin
      if (!entry.valid) fail("entry valid dropped before ready");
      if (entry.entry !== entry_data_q || entry.stream !== entry_stream_q) begin
        fail("entry changed while waiting for ready");
      end
    end
    if (entry.valid && entry.ready) take_entry(int'(entry.stream), entry.entry, c);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (not_stored[k]) take_not_stored(k, c);
    end
    entry_valid_q = entry.valid;
    entry_ready_q = entry.ready;
    entry_data_q = entry.entry;
    entry_stream_q = entry.stream;
  endtask

  // Ready with random backpressure, and the end of each entry after a random delay
  task automatic drive_writer();
    entry.ready <= force_ready || urand(0, 99) < ready_pct;
    for (int k = 0; k < MAX_STREAMS; k++) begin
      entry.ended[k] <= 1'b0;
      if (k < NUM_STREAMS && ended_q[k].size() > 0 && ended_due[k][0] <= cycle) begin
        match_record r = ended_q[k].pop_front();
        void'(ended_due[k].pop_front());
        r.finished = cycle;
        entry.ended[k] <= 1'b1;
        progress = cycle;
      end
    end
  endtask

  // Everything sent has ended and every expected entry came
  function automatic bit drained();
    if (sending != null || issued_records.size() > 0) return 1'b0;
    foreach (active[i]) begin
      int k = active[i];
      if (end_ptr[k] < plan[k].size()) return 1'b0;
      if (model[k].out.size() > 0 || model[k].waiting() > 0) return 1'b0;
      if (stored_q[k].size() > 0 || not_stored_q[k].size() > 0 || ended_q[k].size() > 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Checks once traffic has stopped
  task automatic final_checks();
    repeat (64) @(negedge clk);
    if (!idle) fail("idle low after the traffic ended");
    foreach (active[i]) begin
      int k = active[i];
      if (match_busy[k]) fail($sformatf("stream %0d match_busy high after the traffic ended", k));
      for (int j = dones[k].size() - 1; j >= 0; j--) begin
        if (dones[k][j].required) begin
          if (j >= done_covered[k]) begin
            fail($sformatf("stream %0d no match_done after the done of frame %0d", k,
                           dones[k][j].frame % 65536));
          end
          break;
        end
      end
    end
  endtask
