// Test sequences


  task automatic read_knobs();
    void'($value$plusargs("recs_min=%d", recs_min));
    void'($value$plusargs("recs_max=%d", recs_max));
    void'($value$plusargs("empty=%d", empty_pct));
    void'($value$plusargs("interleave=%d", interleave_pct));
    void'($value$plusargs("discard=%d", discard_pct));
    void'($value$plusargs("dup=%d", dup_pct));
    void'($value$plusargs("border=%d", border_pct));
    void'($value$plusargs("cluster=%d", cluster_pct));
    void'($value$plusargs("disabled=%d", disabled_pct));
    void'($value$plusargs("visit_small=%d", visit_small_pct));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("ended_max=%d", ended_max));
    void'($value$plusargs("beat_gap=%d", beat_gap_pct));
    void'($value$plusargs("start=%d", start_pct));
    void'($value$plusargs("end_delay=%d", end_delay_max));
    void'($value$plusargs("done_delay=%d", done_delay_max));
    void'($value$plusargs("swap=%d", swap_pct));
    void'($value$plusargs("hold=%d", hold_pct));
    void'($value$plusargs("hold_max=%d", hold_max));
    void'($value$plusargs("done_lag=%d", done_lag));
    void'($value$plusargs("ahead=%d", frames_ahead));
  endtask

  function automatic int total_entries();
    int n = 0;
    for (int k = 0; k < NUM_STREAMS; k++) n += entries_seen[k];
    return n;
  endfunction

  function automatic int total_not_stored();
    int n = 0;
    for (int k = 0; k < NUM_STREAMS; k++) n += not_stored_seen[k];
    return n;
  endfunction

  // Active streams: a random choice of count streams
  function automatic void choose_streams(input int count);
    int all[$];
    active.delete();
    for (int k = 0; k < NUM_STREAMS; k++) all.push_back(k);
    all.shuffle();
    for (int i = 0; i < count && i < NUM_STREAMS; i++) active.push_back(all[i]);
    active.sort();
  endfunction

  task automatic wait_reset_done();
    while (reset_request > 0 || reset_left > 0 || !rst_n) @(negedge clk);
  endtask

  task automatic run_all();
    while (!drained()) @(negedge clk);
    final_checks();
  endtask

  // Settings with every field fixed
  function automatic bs_tlm_match_set_t fixed_set(input int shift, input int radius,
                                                  input int visit_max, input bit sign = 1'b0,
                                                  input int ratio = 164);
    bs_tlm_match_set_t s;
    s.enable = 1'b1;
    s.sign = sign;
    s.shift = shift;
    s.radius = radius;
    s.visit_max = visit_max;
    s.ratio = ratio;
    return s;
  endfunction

  function automatic void random_desc(output shortint desc[DESC_DIM]);
    for (int j = 0; j < DESC_DIM; j++) desc[j] = random_component();
  endfunction

  // Random streams over several epochs, optionally with halts
  task automatic test_random();
    int streams = NUM_STREAMS;
    int epochs = 3;
    int frames_min = 3;
    int frames_max = 8;
    int halts = 0;
    void'($value$plusargs("streams=%d", streams));
    void'($value$plusargs("epochs=%d", epochs));
    void'($value$plusargs("frames_min=%d", frames_min));
    void'($value$plusargs("frames_max=%d", frames_max));
    void'($value$plusargs("halts=%d", halts));
    choose_streams(streams);

    // A record may not wait for a done that the plan puts behind it
    if (frames_ahead <= done_lag) frames_ahead = done_lag + 1;
    wait_reset_done();
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, random_set(1'b1));
      load_banks(k);
      random_epochs(k, epochs, frames_min, frames_max);
    end
    if (halts > 0) begin
      fork
        halt_sequence(halts);
      join_none
    end
    run_all();
    if (halts > 0 && halts_with_waiting == 0) fail("no halt found queries waiting");
    if (swap_pct > 0 && swaps == 0) fail("no frame committed after the next frame");
  endtask

  // Halts that rise on the edge after a query starts on an empty compare engine, which is
  // the case of a HALT write in the start cycle
  task automatic test_halt_start();
    int halts = 8;
    int races = 0;
    void'($value$plusargs("halts=%d", halts));
    choose_streams(2);
    wait_reset_done();
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, random_set(1'b1));
      load_banks(k);
      random_epochs(k, 1, 6, 8);
    end
    fork
      begin
        for (int h = 0; h < halts; h++) begin
          repeat (urand(20, 200)) @(negedge clk);
          while (!(dut.q_valid && dut.q_ready && idle_view) && !drained()) @(negedge clk);
          if (drained()) break;
          races++;
          force_ready = 1'b1;
          halt_request = 1'b1;
          repeat (HALT_DRAIN + 8) @(negedge clk);
          if (!idle) fail("idle low while halted after the running query finished");
          halt_request = 1'b0;
          force_ready = 1'b0;
          progress = cycle;
        end
      end
    join_none
    run_all();
    $display("%0d halts rose on the edge after a query start", races);
    if (races == 0) fail("no halt met a query start");
  endtask

  // Halts while queries wait: no entry after the running queries, idle once they are out
  task automatic halt_sequence(input int halts);
    for (int h = 0; h < halts; h++) begin
      int waiting_entries = 0;
      repeat (urand(1000, 4000)) @(negedge clk);
      while (1) begin
        waiting_entries = 0;
        foreach (active[i]) waiting_entries += model[active[i]].out.size() + model[active[i]].waiting();
        if (waiting_entries >= 2 || drained()) break;
        @(negedge clk);
      end
      if (drained()) break;
      force_ready = 1'b1;
      halt_request = 1'b1;
      repeat (HALT_DRAIN + 8) @(negedge clk);
      if (!idle) fail("idle low while halted after the running query finished");
      repeat (urand(500, 2500)) @(negedge clk);
      if (!idle) fail("idle low while halted");
      waiting_entries = 0;
      foreach (active[i]) waiting_entries += model[active[i]].out.size();
      if (waiting_entries > 0) halts_with_waiting++;
      $display("halt %0d: %0d entries held", h, waiting_entries);
      halt_request = 1'b0;
      force_ready = 1'b0;
      progress = cycle;
    end
  endtask

  // Frame n - 1 with count keypoints in one bucket and frame n with queries in it. The
  // done of frame n - 1 waits at the barrier, so that every query is in the order when it
  // comes. With ready always high every entry leaves in the cycle it is offered, and the
  // gap between two entries is the engine's time for the later query.
  task automatic one_bucket_frames(input int k, input int bx, input int by, input int count,
                                   input int queries);
    longint f0 = gen_frame[k];
    for (int i = 0; i < count + queries; i++) begin
      shortint desc[DESC_DIM];
      random_desc(desc);
      void'(add_record(k, (i < count) ? f0 : f0 + 1, bx * 1024 + urand(0, 1023),
                       by * 1024 + urand(0, 1023), 1'(urand(0, 1)), desc));
    end
    add_done(k, f0, -1);
    add_done(k, f0 + 1, 0);
    gen_frame[k] = f0 + 2;
  endtask

  // Open the barrier once every active stream waits at it
  task automatic open_barrier();
    forever begin
      bit all = 1'b1;
      foreach (active[i]) begin
        int k = active[i];
        if (end_ptr[k] >= plan[k].size() || plan[k][end_ptr[k]].gap >= 0 ||
            plan[k][end_ptr[k]].kind != EVENT_DONE) all = 1'b0;
      end
      if (all) break;
      @(negedge clk);
    end
    repeat (300) @(negedge clk);
    barrier_open = 1'b1;
    @(negedge clk);
    foreach (active[i]) begin
      int k = active[i];
      if (end_ptr[k] < plan[k].size() && plan[k][end_ptr[k]].gap < 0) fail("barrier missed");
    end
    barrier_open = 1'b0;
  endtask

  function automatic void measure_gaps(input string label, input bit per_gap);
    longint first = -1;
    longint last = -1;
    longint bound = 0;
    longint worst = 0;
    int count = 0;
    int worst_visits = 0;
    foreach (handover_cycle[i]) begin
      if (!handover_capped[i]) continue;
      if (first >= 0) begin
        longint gap = handover_cycle[i] - last;
        bound += handover_visits[i] + 16;
        if (per_gap && gap > handover_visits[i] + 16) begin
          fail($sformatf("%s: %0d cycles between entries for a query of %0d visits", label, gap,
                         handover_visits[i]));
        end
        if (gap > worst) begin
          worst = gap;
          worst_visits = handover_visits[i];
        end
      end else begin
        first = handover_cycle[i];
      end
      last = handover_cycle[i];
      count++;
    end
    if (count < 2) fail($sformatf("%s: only %0d entries measured", label, count));
    $display("%s: %0d entries in %0d cycles, %.1f per entry, bound %0d", label, count,
             last - first, real'(last - first) / (count - 1), bound);
    $display("  largest gap %0d at %0d visits, first entry %0d cycles after the frame done",
             worst, worst_visits, first - barrier_cycle);
    if (last - first > bound) fail($sformatf("%s: over visits + 16 cycles per query", label));
  endfunction

  function automatic void clear_log();
    handover_cycle.delete();
    handover_visits.delete();
    handover_capped.delete();
  endfunction

  task automatic test_one_bucket();
    choose_streams(NUM_STREAMS);
    wait_reset_done();
    force_ready = 1'b1;
    measure = 1'b1;
    start_pct = 60;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      start_stream(k, fixed_set(6, 64, (k == 1) ? 16 : MATCH_VISIT_MAX, 1'b0));
      gen_width[k] = MAX_WIDTH;
      gen_height[k] = MAX_HEIGHT;
      load_banks(k);
    end

    // One stream at a time, then all together
    for (int k = 0; k < NUM_STREAMS && k < 2; k++) begin
      clear_log();
      active.delete();
      active.push_back(k);
      one_bucket_frames(k, 3, 2, 200, 40);
      fork
        open_barrier();
      join_none
      run_all();
      measure_gaps($sformatf("stream %0d, VISIT_MAX %0d", k, gen_set[k].visit_max), 1'b1);
    end
    clear_log();
    choose_streams(NUM_STREAMS);
    foreach (active[i]) one_bucket_frames(active[i], 5 + 2 * i, 4, 200, 40);
    fork
      open_barrier();
    join_none
    run_all();
    measure_gaps($sformatf("%0d streams", NUM_STREAMS), 1'b0);
  endtask

  // The last record of frame n - 1 commits one cycle before its frame done, in the bucket
  // of queries of frame n that wait for that done. It is their exact match and the newest
  // keypoint of the bucket, so a walk that starts before its insert lands misses it.
  task automatic test_done_race();
    int frames = 12;
    void'($value$plusargs("frames=%d", frames));
    choose_streams(NUM_STREAMS);
    wait_reset_done();
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, fixed_set(5, 32, MATCH_VISIT_MAX, 1'b0));
      load_banks(k);
      for (int f = 0; f < frames; f++) begin
        int bx = urand(0, gen_width[k] / 32 - 1);
        int by = urand(0, gen_height[k] / 32 - 1);
        int body = urand(3, 12);
        int early = urand(1, 3);
        int qx, qy;
        shortint first_desc[DESC_DIM];
        for (int j = 0; j < body; j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          make_point(k, x, y, lap, desc);
          if (urand(0, 2) == 0) begin
            x = bx * 512 + urand(0, 511);
            y = by * 512 + urand(0, 511);
          end
          void'(add_record(k, f, x, y, lap, desc));
        end
        if (f == frames - 1) begin
          add_done(k, f, 0);
          break;
        end
        qx = bx * 512 + urand(100, 411);
        qy = by * 512 + urand(100, 411);
        for (int j = 0; j < early; j++) begin
          shortint desc[DESC_DIM];
          random_desc(desc);
          if (j == 0) first_desc = desc;
          void'(add_record(k, f + 1, (j == 0) ? qx : bx * 512 + urand(0, 511),
                           (j == 0) ? qy : by * 512 + urand(0, 511), 1'(urand(0, 1)), desc));
        end
        void'(add_record(k, f, qx + urand(-100, 100), qy + urand(-100, 100), 1'b0, first_desc,
                         1'b0, 1'b1));
        add_done(k, f, 1);
      end
      gen_frame[k] = frames;
    end
    run_all();
  endtask

  // Frames with records between frames without, so that regions are taken every second
  // frame number
  task automatic test_sparse();
    int frames = 12;
    void'($value$plusargs("frames=%d", frames));
    choose_streams(1);
    wait_reset_done();
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, random_set(1'b1));
      load_banks(k);
      for (int f = 0; f < frames; f++) begin
        int count = (f % 2 == 1) ? urand(5, 20) : 0;
        for (int j = 0; j < count; j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          make_point(k, x, y, lap, desc, j);
          void'(add_record(k, f, x, y, lap, desc));
        end
        add_done(k, f, 0);
      end
      gen_frame[k] = frames;
    end
    run_all();
  endtask

  // Right after reset, the first record of frame 2 commits ahead of the last record of
  // frame 1, while the third region may still be clearing. With +rereset the reset comes
  // a second time while the heads are being cleared after the first.
  task automatic test_third_region();
    int streams = NUM_STREAMS;
    int rereset = 0;
    void'($value$plusargs("streams=%d", streams));
    void'($value$plusargs("rereset=%d", rereset));
    choose_streams(streams);
    start_pct = 100;
    wait_reset_done();
    if (rereset) begin
      repeat (urand(CLEAR_CYCLES, 2 * CLEAR_CYCLES)) @(negedge clk);
      reset_request = urand(1, 8);
      $display("second reset of %0d cycles at cycle %0d", reset_request, cycle);
      @(negedge clk);
      wait_reset_done();
    end
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, random_set(1'b1));
      load_banks(k);
      for (int f = 0; f < 6; f++) begin
        int count = urand(3, 6);

        // Frame 1 ends with two records of frame 2 and its own last record
        for (int j = 0; j < count + ((f == 1) ? 3 : 0); j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          make_point(k, x, y, lap, desc, j);
          void'(add_record(k, (f == 1 && j >= count && j < count + 2) ? 2 : f, x, y, lap, desc));
        end
        add_done(k, f, 0);
      end
      gen_frame[k] = 6;
    end
    run_all();
  endtask

  // Frames cut at MATCH_PTS, the first before new settings and the second before a frame of
  // the same settings
  task automatic test_cut_epoch();
    choose_streams(NUM_STREAMS);
    wait_reset_done();
    foreach (active[i]) begin
      int k = active[i];
      int sizes[3] = '{MATCH_PTS + 4, MATCH_PTS + 2, 5};
      start_stream(k, random_set(1'b1));
      load_banks(k);
      for (int f = 0; f < 3; f++) begin
        if (f == 1) add_epoch(k, random_set(1'b1));
        for (int j = 0; j < sizes[f]; j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          make_point(k, x, y, lap, desc, j);
          void'(add_record(k, f, x, y, lap, desc));
        end
        add_done(k, f, 0);
      end
      gen_frame[k] = 3;
    end
    run_all();
  endtask

  // Reset in mid-traffic, then a second run whose keypoints lie only in the buckets between
  // those of the first, so that every walk of the second run reads buckets the first wrote
  task automatic test_reset();
    int streams = NUM_STREAMS;
    int waiting_entries = 0;
    int clearing = 0;
    void'($value$plusargs("streams=%d", streams));
    choose_streams(streams);
    wait_reset_done();
    restrict_parity = 0;
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, fixed_set(6, 64, urand(16, MATCH_VISIT_MAX), 1'(urand(0, 1))));
      gen_width[k] = 2 * urand(128, MAX_WIDTH / 2);
      new_scene(k, recs_max);
      ring_span[k] = 2 * urand(16, 15000);
      gen_ring[k] = 0;
      load_banks(k);
      random_frames(k, 8);
    end

    // Reset once entries have come, with queries waiting and a record in flight, or with
    // +clearing while the heads are still being cleared after the first reset
    void'($value$plusargs("clearing=%d", clearing));
    if (clearing) begin
      longint at = reset_end + urand(CLEAR_CYCLES, 2 * CLEAR_CYCLES);
      while (cycle < at || (in_flight == 0 && cycle < at + 200)) @(negedge clk);
    end
    while (!clearing) begin
      waiting_entries = 0;
      foreach (active[i]) waiting_entries += model[active[i]].out.size() + model[active[i]].waiting();
      if (total_entries() >= 20 && waiting_entries > 0 && in_flight > 0) break;
      if (drained()) fail("first run ended before the reset");
      @(negedge clk);
    end
    reset_request = urand(1, 8);
    $display("reset of %0d cycles at cycle %0d, %0d entries expected, %0d records in flight",
             reset_request, cycle, waiting_entries, in_flight);
    foreach (active[i]) begin
      int k = active[i];
      $display("  stream %0d: %0d frame done events, %0d regions taken, %0d queries open", k,
               dones_issued[k], model[k].region_count(), open_queries[k]);
    end
    @(negedge clk);
    restrict_parity = 1;
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, fixed_set(6, 64, urand(16, MATCH_VISIT_MAX), 1'(urand(0, 1))));
      gen_width[k] = 2 * urand(128, MAX_WIDTH / 2);
      new_scene(k, recs_max);
      ring_span[k] = 65536;
      gen_ring[k] = 30000;
      load_banks(k);
      random_frames(k, 8);
    end
    stale_index_base = 30000;
    wait_reset_done();
    run_all();
  endtask

  // Head clearing after reset with no traffic. Region r of every stream must be free for
  // inserts within r + 1 clears of CLEAR_CYCLES heads, each followed by one cycle that
  // starts the next, counted from the first cycle with rst_n high.
  task automatic test_clear_time();
    longint free_at[NUM_STREAMS][MATCH_REGIONS];
    longint start;
    int left = NUM_STREAMS * MATCH_REGIONS;
    wait_reset_done();
    start = cycle;
    foreach (free_at[k, r]) free_at[k][r] = -1;
    while (left > 0 && cycle - start <= MATCH_REGIONS * (CLEAR_CYCLES + 1) + 8) begin
      foreach (free_at[k, r]) begin
        if (free_at[k][r] < 0 && dut.u_frames.regions[k][r].state == bs_match_pkg::REGION_FREE) begin
          free_at[k][r] = cycle - start;
          left--;
        end
      end
      @(negedge clk);
    end
    foreach (free_at[k, r]) begin
      if (free_at[k][r] < 0) fail($sformatf("stream %0d region %0d never free", k, r));
      if (free_at[k][r] > (r + 1) * (CLEAR_CYCLES + 1)) begin
        fail($sformatf("stream %0d region %0d free after %0d cycles, bound %0d", k, r,
                       free_at[k][r], (r + 1) * (CLEAR_CYCLES + 1)));
      end
    end
    for (int r = 0; r < MATCH_REGIONS; r++) begin
      $display("region %0d free %0d cycles after reset (%0d heads a region)", r, free_at[0][r],
               CLEAR_CYCLES);
    end
    run_all();
  endtask

  // A write stall holds the records of frames 2 to 6, which then commit back to back ahead
  // of their dones. Records of frame f + 4 sit in the pending queue while the done of frame
  // f waits for its inserts, and they wait for a region that only that done can release.
  task automatic test_stall();
    int streams = NUM_STREAMS;
    void'($value$plusargs("streams=%d", streams));
    choose_streams(streams);
    frames_ahead = 5;
    wait_reset_done();
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, random_set(1'b1));
      load_banks(k);

      // Two frames before the stall
      for (int f = 0; f < 2; f++) begin
        int count = urand(2, 6);
        for (int j = 0; j < count; j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          make_point(k, x, y, lap, desc, j);
          void'(add_record(k, f, x, y, lap, desc));
        end
        add_done(k, f, 0);
      end

      // Held records, then their dones
      for (int f = 2; f < 7; f++) begin
        int count = urand(1, 2);
        for (int j = 0; j < count; j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          make_point(k, x, y, lap, desc, j);
          void'(add_record(k, f, x, y, lap, desc, 1'b0, 1'b1));
        end
      end
      for (int f = 2; f < 7; f++) add_done(k, f, 0);
      gen_frame[k] = 7;

      // Recovery
      random_frames(k, 3);
    end
    run_all();
  endtask

  // Frames with records, 65,530 empty frames, then frames with records across the wrap of
  // the frame number, whose numbers had records in the first frames
  task automatic test_wrap();
    active.delete();
    active.push_back(urand(0, NUM_STREAMS - 1));
    wait_reset_done();
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, random_set(1'b1));
      load_banks(k);
      random_frames(k, 4);
      for (int f = 4; f < 65533; f++) add_done(k, f, urand(4, 12));
      gen_frame[k] = 65533;
      random_frames(k, 10);
    end
    run_all();
  endtask

  // A write stall holds the records of frames 0 to 13 of one stream in the writer, and they
  // leave back to back once every region is clear. Frames 0 to 2 take the three regions,
  // and frame 3 waits for the region of frame 0, whose clear starts only when the done
  // marker of frame 1 has left. Every later frame waits for a clear too, so the pending
  // queue fills and the stream's records wait in the writer for room. No record within
  // MATCH_PTS may go without its entry.
  task automatic test_backlog();
    int region_waits = 0;
    choose_streams(1);
    frames_ahead = 16;
    start_pct = 100;
    wait_reset_done();
    repeat (MATCH_REGIONS * (CLEAR_CYCLES + 1) + 100) @(negedge clk);
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, fixed_set(5, 32, 32));
      gen_width[k] = 64;
      gen_height[k] = 32;
      new_scene(k, 8);
      load_banks(k);
      for (int f = 0; f < 14; f++) begin
        for (int j = 0; j < ((f < 8) ? 2 : 8); j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          make_point(k, x, y, lap, desc, j);
          void'(add_record(k, f, x, y, lap, desc, 1'b0, 1'b1));
        end
        add_done(k, f, 0);
      end
      gen_frame[k] = 14;
    end
    fork
      forever begin
        @(negedge clk);
        foreach (active[i]) begin
          int k = active[i];
          if (dut.u_insert.judged[k] && dut.u_insert.action[k] == bs_match_pkg::INS_WAIT) begin
            region_waits++;
          end
        end
      end
    join_none
    run_all();
    $display("cycles with a committed keypoint waiting for its region %0d", region_waits);
    if (region_waits == 0) fail("no frame waited for its region");
    if (room_waits == 0) fail("the pending queue never held a record back");
    if (total_not_stored() != 0) fail("records within MATCH_PTS not stored");
  endtask

  // Frames 0 and 1 under one setting, then four or eight arms taken by frames that the
  // front end refuses, so that no frame number is spent, the last arm with the first
  // settings again. The 2-bit epoch of frame 2 equals that of frame 1, but frame 2 is the
  // first frame of new settings and has no previous frame. Frame 3 is matched against 2.
  task automatic test_arms();
    int points = 6;
    choose_streams(NUM_STREAMS);
    wait_reset_done();
    foreach (active[i]) begin
      int k = active[i];
      int arms = 4 * urand(1, 2);
      bs_tlm_match_set_t first = fixed_set(5, 32, MATCH_VISIT_MAX);
      start_stream(k, first);
      gen_width[k] = 64;
      gen_height[k] = 48;
      new_scene(k, points);
      load_banks(k);
      for (int f = 0; f < 4; f++) begin
        if (f == 2) begin
          for (int a = 1; a < arms; a++) add_epoch(k, random_set(1'(urand(0, 1))));
          add_epoch(k, first);
        end
        for (int j = 0; j < points; j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          make_point(k, x, y, lap, desc, j);
          void'(add_record(k, f, x, y, lap, desc));
        end
        add_done(k, f, 0);
      end
      gen_frame[k] = 4;
      $display("stream %0d: %0d arms between frames 1 and 2", k, arms);
    end
    run_all();
    if (no_prev_seen != 2 * points * active.size()) begin
      fail($sformatf("%0d entries without a previous frame, frames 0 and 2 have %0d", no_prev_seen,
                     2 * points * active.size()));
    end
  endtask

  // Every frame done comes after the records of the frame four later, as the ledger gives it
  // after a long write stall. Frame f + 2 waits for the region that the done marker of frame
  // f releases, its records and those of frame f + 3 fill the pending queue, and the writer
  // holds the records of frame f + 4 back for room. The matcher must take the done of frame
  // f at the first commit of frame f + 2, or the stream never moves again. With +lag=8 the
  // done of frame f also waits for frame f + 8, so the dones of frames f and f + 4 are both
  // taken ahead of the ledger's.
  task automatic test_done_alias();
    int streams = 2;
    int frames = 14;
    int lag = 4;
    int region_waits = 0;
    void'($value$plusargs("streams=%d", streams));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("lag=%d", lag));
    recs_min = 4;
    recs_max = 12;
    read_knobs();
    choose_streams(streams);
    frames_ahead = 16;
    start_pct = 100;
    wait_reset_done();
    repeat (MATCH_REGIONS * (CLEAR_CYCLES + 1) + 100) @(negedge clk);
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, random_set(1'b1));
      load_banks(k);
      random_frames(k, frames);
      alias_dones(k, 0, lag);
    end
    fork
      forever begin
        @(negedge clk);
        foreach (active[i]) begin
          int k = active[i];
          if (dut.u_insert.judged[k] && dut.u_insert.action[k] == bs_match_pkg::INS_WAIT) begin
            region_waits++;
          end
        end
      end
    join_none
    run_all();
    $display("cycles with a committed keypoint waiting for its region %0d", region_waits);
    $display("frame dones due ahead of the ledger %0d", dones_ahead);
    if (region_waits == 0) fail("no frame waited for its region");
    if (room_waits == 0) fail("the pending queue never held a record back");
    if (dones_ahead == 0) fail("no frame done was due ahead of the ledger");
  endtask

  // From frame 2 on, every third frame n commits its first record after the first record of
  // frame n + 1, while frames n - 2 and n - 1 still hold two of the three regions. Frame n
  // then waits for a release with frame n + 1 holding a region, and every record of both
  // frames is stored. Frames start a region clear apart, so the third region is free when
  // frame n + 1 commits, and the done of frame n - 1 comes behind that commit, so frame
  // n + 1 waits a few cycles for its marker. With +late=1 the frames come back to back, each
  // waiting for a clear, the ledger's dones come behind the records of four frames later
  // and every commit is prompt, so the done of frame n - 1 comes from the commit of frame
  // n + 1 and is still to be taken when frame n commits. Frame n then has enough records to
  // fill the pending queue, and a done that waits for the ledger never comes. With +full=1
  // as well, frame n stores MATCH_PTS records and frame n + 1 has twice as many, so that
  // the queries of both frames wait behind the first query of frame n + 1 and fill the
  // query order, and the writer model picks records by room alone.
  task automatic test_swap();
    int streams = NUM_STREAMS;
    int frames = 14;
    int late = 0;
    int full = 0;
    int swap_waits = 0;
    int marker_waits = 0;
    int first_records = 0;
    void'($value$plusargs("streams=%d", streams));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("late=%d", late));
    void'($value$plusargs("full=%d", full));
    if (full) begin
      late = 1;
      open_max = 1 << 30;
    end
    choose_streams(streams);
    frames_ahead = 16;
    start_pct = 100;
    wait_reset_done();
    repeat (MATCH_REGIONS * (CLEAR_CYCLES + 1) + 100) @(negedge clk);
    foreach (active[i]) begin
      int k = active[i];
      start_stream(k, fixed_set(5, 32, 32));
      gen_width[k] = 64;
      gen_height[k] = 64;
      new_scene(k, 16);
      load_banks(k);
      for (int f = 0; f < frames; f++) begin
        bit swapped = (f % 3 == 2) && (f + 1 < frames);
        bit behind = (f % 3 == 0) && (f >= 3);
        bit precedes = (f % 3 == 1) && (f + 2 < frames);
        int count = 3;
        if (swapped && full) count = MATCH_PTS;
        else if (behind && full) count = 2 * MATCH_PTS;
        else if (swapped && late) count = bs_match_pkg::PEND_DEPTH;
        for (int j = 0; j < count + swapped; j++) begin
          int x, y;
          bit lap;
          shortint desc[DESC_DIM];
          if (behind && j == 0) continue;
          make_point(k, x, y, lap, desc, j);
          void'(add_record(k, (swapped && j == 0) ? f + 1 : f, x, y, lap, desc, 1'b0, 1'(late)));
          if (!late && j == int'(behind)) plan[k][$].gap = CLEAR_CYCLES + 500;
          if (!late && swapped && j == 0) add_done(k, f - 1, 0);
        end
        if (late || !precedes) add_done(k, f, 0);
      end
      if (late) alias_dones(k, 0, 4);
      gen_frame[k] = frames;
      first_records += 3;
    end

    // Heads that wait for a region while the frame after theirs holds one, or while a region
    // is free. The insert stage judged the regions as they were one edge earlier.
    fork
      begin
        bit next_held[NUM_STREAMS];
        bit free[NUM_STREAMS];
        forever begin
          @(negedge clk);
          foreach (active[i]) begin
            int k = active[i];
            if (dut.u_insert.judged[k] && dut.u_insert.action[k] == bs_match_pkg::INS_WAIT) begin
              swap_waits += next_held[k];
              marker_waits += free[k];
            end
            next_held[k] = 1'b0;
            free[k] = 1'b0;
            for (int r = 0; r < MATCH_REGIONS; r++) begin
              if (dut.u_frames.regions[k][r].state == bs_match_pkg::REGION_HELD
                  && dut.u_frames.regions[k][r].frame_num
                     == dut.u_insert.head[k].frame_num + 1'b1) begin
                next_held[k] = 1'b1;
              end
              if (dut.u_frames.regions[k][r].state == bs_match_pkg::REGION_FREE) free[k] = 1'b1;
            end
          end
        end
      end
    join_none
    run_all();
    $display("cycles with a frame waiting for its region behind the next frame %0d", swap_waits);
    $display("cycles with a frame waiting beside a free region %0d", marker_waits);
    if (swaps != active.size() * ((frames - 1) / 3)) begin
      fail($sformatf("%0d frames committed after the next frame, %0d planned", swaps,
                     active.size() * ((frames - 1) / 3)));
    end
    if (swap_waits == 0) fail("no frame waited for a region behind the next frame");
    if (late && swaps_before_done == 0) fail("no frame committed ahead of the done before it");
    if (!late && marker_waits == 0) fail("no frame waited for its marker beside a free region");
    if (!full && total_not_stored() != 0) fail("records within MATCH_PTS not stored");
    if (no_prev_seen != first_records) begin
      fail($sformatf("%0d entries without a previous frame, frame 0 has %0d", no_prev_seen,
                     first_records));
    end
  endtask
