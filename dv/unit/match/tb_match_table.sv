// Directed testbench of the matcher's table side: a writer model that sends record beats,
// commits, discards and frame dones on the tap and moves the output epochs, a sink for the
// entries, and a reference of the matching rules that predicts every entry from the ring
// order alone.
module tb_match_table
  import bs_pkg::*;
  import bs_match_pkg::*;
  import tb_match_table_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH   = 320,
    parameter int MAX_HEIGHT  = 240,
    parameter int MATCH_PTS   = 32
);
  localparam int WATCHDOG = 4000000;
  localparam int MAX_IN_FLIGHT = 8;
  localparam int CLEAR_WAIT = 2 * 256 + 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg;
  logic    [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch;
  logic                           halt;
  logic                           idle;
  logic    [NUM_STREAMS-1:0]      match_busy;
  logic    [NUM_STREAMS-1:0]      not_stored;
  logic    [NUM_STREAMS-1:0]      match_done;

  bs_mtap_if tap ();
  bs_mentry_if ment ();

  bs_match #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (MAX_HEIGHT),
      .MATCH_PTS  (MATCH_PTS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .out_epoch (out_epoch),
      .halt      (halt),
      .idle      (idle),
      .tap       (tap),
      .entry     (ment),
      .match_busy(match_busy),
      .not_stored(not_stored),
      .match_done(match_done)
  );

  // Knobs
  int seed;
  string test_name;
  int beat_gap_pct;
  int ready_pct;
  int ended_delay_max;
  int errors;

  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic int urand(input int lo, input int hi);
    return lo + int'($urandom % 32'(hi - lo + 1));
  endfunction

  task automatic fail(input string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1);
  endtask

  // Settings
  function automatic bs_cfg_t match_cfg(input bit enable, input int shift, input int radius,
                                        input int visit_max, input int ratio, input bit sign);
    bs_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.match_enable = enable;
    c.match_shift = MATCH_SHIFT_W'(shift);
    c.match_radius = MATCH_RADIUS_W'(radius);
    c.match_visit_max = MATCH_VISIT_W'(visit_max);
    c.match_ratio = MATCH_RATIO_W'(ratio);
    c.match_sign = sign;
    return c;
  endfunction

  typedef table_model#(NUM_STREAMS, MAX_WIDTH, MAX_HEIGHT, MATCH_PTS) model_t;
  model_t                                   m;
  int                                       dones_given     [NUM_STREAMS];

  // Writer model: issue, beats, then ends in ring order per stream, then frame dones
  logic   [MAX_STREAMS-1:0]                 drv_issue;
  logic                                     drv_beat_valid;
  logic   [   STREAM_W-1:0]                 drv_beat_stream;
  logic   [    EPOCH_W-1:0]                 drv_beat_epoch;
  logic   [     BEAT_W-1:0]                 drv_beat;
  logic   [ AXI_DATA_W-1:0]                 drv_beat_data;
  logic   [MAX_STREAMS-1:0]                 drv_commit;
  logic   [MAX_STREAMS-1:0][RING_IDX_W-1:0] drv_commit_idx;
  logic   [MAX_STREAMS-1:0]                 drv_discard;
  logic   [MAX_STREAMS-1:0]                 drv_done;
  logic   [MAX_STREAMS-1:0][    FTAG_W-1:0] drv_done_tag;

  assign tap.issue = drv_issue;
  assign tap.beat_valid = drv_beat_valid;
  assign tap.beat_stream = drv_beat_stream;
  assign tap.beat_epoch = drv_beat_epoch;
  assign tap.beat = drv_beat;
  assign tap.beat_data = drv_beat_data;
  assign tap.commit = drv_commit;
  assign tap.commit_idx = drv_commit_idx;
  assign tap.discard = drv_discard;
  assign tap.done = drv_done;
  assign tap.done_tag = drv_done_tag;

  bit driving;
  int send_pos;
  int cur_id;
  int cur_beat;
  int in_flight;
  int sent_cycle[int];
  int item_pos[NUM_STREAMS];
  int last_end[NUM_STREAMS];
  int out_gen[NUM_STREAMS];
  int got_cycle[NUM_STREAMS][$];
  int ready_at;
  bit paced;
  int stream_in_flight[NUM_STREAMS];
  int room_waits;
  int records_dropped;

  // Newest done marker that has left each stream's query order, and when
  int released_frame[NUM_STREAMS];
  int release_cycle[NUM_STREAMS];

  always @(posedge clk) begin
    if (rst_n && dut.release_valid) begin
      released_frame[int'(dut.release_stream)] = int'(dut.release_frame);
      release_cycle[int'(dut.release_stream)] = cycle;
    end
  end

  function automatic bit marker_left(input int k, input int frame);
    if (released_frame[k] < 0) return 1'b0;
    return ((released_frame[k] - frame) & 16'hFFFF) < 32768;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] beat_of(input rec_t r, input int b);
    logic [AXI_DATA_W-1:0] data;
    bs_rec_hdr_t hdr;
    if (b == 0) begin
      hdr = '0;
      hdr.x = COORD_W'(r.x);
      hdr.y = COORD_W'(r.y);
      hdr.flags[FLAG_LAP] = r.sign;
      hdr.frame_num = FRAME_NUM_W'(r.frame);
      hdr.response = 32'hDEAD_0000 + 32'(r.x);
      return AXI_DATA_W'(hdr);
    end
    for (int j = 0; j < 8; j++) begin
      data[16*j+:16] = r.desc[8*(b-1)+j];
    end
    return data;
  endfunction

  // A record dropped under halt gets no ring index, so the entries not yet received are
  // worked out again without it
  function automatic void drop_record(input int id);
    m.recs[id].dropped = 1'b1;
    records_dropped++;
    m.build_expected();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int i = 0; i < got[k]; i++) void'(m.expected[k].pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) out_epoch <= '0;
    if (!rst_n || !driving) begin
      drv_issue <= '0;
      drv_beat_valid <= 1'b0;
      drv_commit <= '0;
      drv_discard <= '0;
      drv_done <= '0;
    end else begin
      bit issue_now;
      issue_now = 1'b0;
      drv_issue <= '0;
      drv_beat_valid <= 1'b0;

      // Issue. A stream's output epoch steps towards that of its next record only with no
      // record of the stream in the writer and none held by the matcher, and a record is
      // picked only while the matcher has room for it. Under halt a record without room is
      // dropped as for a full ring and never sent.
      if (cur_id < 0 && send_pos < m.send_order.size() && in_flight < MAX_IN_FLIGHT) begin
        int id;
        int k;
        id = m.send_order[send_pos];
        k  = m.recs[id].stream;
        if (m.recs[id].epoch > out_gen[k] && stream_in_flight[k] == 0 && !match_busy[k]) begin
          out_gen[k] = out_gen[k] + 1;
        end
        out_epoch[k] <= EPOCH_W'(out_gen[k]);
        // Within the load contract a frame finds its region released and cleared
        if (paced && m.need_entries[id] > 0) begin
          ready_at = (got[k] < m.need_entries[id]) ? cycle + 1
              : got_cycle[k][m.need_entries[id]-1] + CLEAR_WAIT;

          // The done marker of frame f - 2 releases the region only once the compare engine
          // holds no query of any stream, so busy streams can hold it long after the entries
          if (!marker_left(k, m.recs[id].frame - 2)) ready_at = cycle + 1;
          else if (release_cycle[k] + CLEAR_WAIT > ready_at)
            ready_at = release_cycle[k] + CLEAR_WAIT;
        end else begin
          ready_at = 0;
        end
        if (m.recs[id].epoch == out_gen[k] && cycle >= ready_at) begin
          if (tap.room[k]) begin
            cur_id = id;
            send_pos++;
            cur_beat = 0;
            drv_issue[k] <= 1'b1;
            issue_now = 1'b1;
          end else if (halt) begin
            send_pos++;
            drop_record(id);
          end else begin
            room_waits++;
          end
        end
      end

      // Beats, from the cycle after the issue
      if (cur_id >= 0 && !issue_now && urand(0, 99) >= beat_gap_pct) begin
        drv_beat_valid <= 1'b1;
        drv_beat_stream <= STREAM_W'(m.recs[cur_id].stream);
        drv_beat_epoch <= EPOCH_W'(m.recs[cur_id].epoch);
        drv_beat <= BEAT_W'(cur_beat);
        drv_beat_data <= beat_of(m.recs[cur_id], cur_beat);
        if (cur_beat == REC_BEATS - 1) begin
          sent_cycle[cur_id] = cycle;
          in_flight++;
          stream_in_flight[m.recs[cur_id].stream]++;
          cur_id = -1;
        end else begin
          cur_beat++;
        end
      end

      // Ends and dones
      drv_commit <= '0;
      drv_discard <= '0;
      drv_done <= '0;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (item_pos[k] < m.items[k].size()) begin
          item_t it;
          it = m.items[k][item_pos[k]];
          if (it.is_done) begin
            if (cycle >= last_end[k] + 1 + it.delay) begin
              drv_done[k] <= 1'b1;
              drv_done_tag[k] <= FTAG_W'(it.frame);
              dones_given[k]++;
              last_end[k] = cycle;
              item_pos[k]++;
            end
          end else if (m.recs[it.id].dropped) begin
            item_pos[k]++;
          end else if (sent_cycle.exists(it.id) && cycle >= sent_cycle[it.id] + 1 + it.delay) begin
            if (m.recs[it.id].discard) begin
              drv_discard[k] <= 1'b1;
            end else begin
              drv_commit[k] <= 1'b1;
              drv_commit_idx[k] <= RING_IDX_W'(m.recs[it.id].ring_idx);
            end
            in_flight--;
            stream_in_flight[k]--;
            last_end[k] = cycle;
            item_pos[k]++;
          end
        end
      end
    end
  end

  // Entry sink and the ends of the entries
  int got[NUM_STREAMS];
  int flag_count[8];
  int ended_due[NUM_STREAMS][$];
  int ns_seen[NUM_STREAMS];
  int done_pulses[NUM_STREAMS];
  int last_done_pulse[NUM_STREAMS];
  int last_ended[NUM_STREAMS];
  logic drv_ready;
  logic [MAX_STREAMS-1:0] drv_ended;

  assign ment.ready = drv_ready;
  assign ment.ended = drv_ended;

  always @(posedge clk) begin
    if (!rst_n) begin
      drv_ready <= 1'b0;
      drv_ended <= '0;
      foreach (ended_due[k]) ended_due[k].delete();
    end else begin
      if (ment.valid && drv_ready) begin
        int k;
        k = int'(ment.stream);
        if (k >= NUM_STREAMS) fail("entry of a stream that does not exist");
        if (m.expected[k].size() == 0) begin
          $display("stream %0d: unexpected entry %p", k, ment.entry);
          fail("entry beyond the expected ones");
        end else if (ment.entry !== m.expected[k][0]) begin
          $display("stream %0d entry %0d:\n  seen     %p\n  expected %p", k, got[k], ment.entry,
                   m.expected[k][0]);
          errors++;
          if (errors > 5) fail("entry mismatch");
        end
        if (m.expected[k].size() > 0) void'(m.expected[k].pop_front());
        got[k]++;
        for (int f = 0; f < 8; f++) if (ment.entry.flags[f]) flag_count[f]++;
        got_cycle[k].push_back(cycle);
        ended_due[k].push_back(cycle + urand(1, ended_delay_max));
      end
      drv_ready <= (urand(0, 99) < ready_pct);
      for (int k = 0; k < NUM_STREAMS; k++) begin
        drv_ended[k] <= 1'b0;
        if (ended_due[k].size() > 0 && ended_due[k][0] <= cycle) begin
          void'(ended_due[k].pop_front());
          drv_ended[k] <= 1'b1;
          last_ended[k] = cycle;
        end
        if (not_stored[k]) ns_seen[k]++;
        if (match_done[k]) begin
          done_pulses[k]++;
          last_done_pulse[k] = cycle;
        end
      end
    end
  end

  // Measurements
  int last_pick;
  int min_insert_gap;
  int push_cycle[NUM_STREAMS][$];
  int start_latency_min;
  int start_latency_max;
  bit measure_start;
  int last_fin[NUM_STREAMS];
  int taken_frame[NUM_STREAMS];
  int taken_cycle[NUM_STREAMS];
  int fin_take_min;
  int take_start_min;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_insert.pick_store) begin
        if (last_pick >= 0 && cycle - last_pick < min_insert_gap)
          min_insert_gap = cycle - last_pick;
        last_pick = cycle;
      end
      if (dut.u_order.push_valid && measure_start) begin
        push_cycle[int'(dut.u_order.push_stream)].push_back(cycle);
      end
      // Last head write of a frame, its done taken, the start of a query of the next frame
      if (dut.push_valid) last_fin[int'(dut.push_stream)] = cycle;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (dut.u_frames.take[k]) begin
          taken_frame[k] = int'(dut.u_frames.next_done[k]);
          taken_cycle[k] = cycle;
          if (cycle - last_fin[k] < fin_take_min) fin_take_min = cycle - last_fin[k];
        end
      end
      if (dut.q_valid && dut.q_ready) begin
        int k;
        k = int'(dut.q.stream);
        if (int'(dut.q.frame_num) == ((taken_frame[k] + 1) & 16'hFFFF) && taken_cycle[k] >= 0) begin
          if (cycle - taken_cycle[k] < take_start_min) take_start_min = cycle - taken_cycle[k];
          taken_cycle[k] = -1;
        end
      end
      if (dut.q_valid && dut.q_ready && measure_start) begin
        int k;
        k = int'(dut.q.stream);
        if (push_cycle[k].size() > 0) begin
          int lat;
          lat = cycle - push_cycle[k].pop_front();
          if (lat < start_latency_min) start_latency_min = lat;
          if (lat > start_latency_max) start_latency_max = lat;
        end
      end
    end
  end

  // Event trace with +trace
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (rst_n && trace) begin
      if (dut.rsv_valid)
        $display(
            "%0d rsv s%0d r%0d take %0d frame %0d",
            cycle,
            dut.rsv_stream,
            dut.rsv_region,
            dut.rsv_take,
            dut.rsv_frame
        );
      if (dut.ns_valid)
        $display("%0d not stored s%0d frame %0d", cycle, dut.ns_stream, dut.ns_frame);
      if (dut.release_valid)
        $display("%0d release s%0d frame %0d", cycle, dut.release_stream, dut.release_frame);
      if (dut.marker_valid && dut.marker_ack)
        $display("%0d marker s%0d frame %0d", cycle, dut.marker_stream, dut.marker_frame);
      if (dut.q_valid && dut.q_ready)
        $display(
            "%0d query s%0d frame %0d r%0d slot %0d prev %0d/%0d",
            cycle,
            dut.q.stream,
            dut.q.frame_num,
            dut.q.q_region,
            dut.q.q_slot,
            dut.q.prev_valid,
            dut.q.p_region
        );
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (drv_done[k]) $display("%0d done s%0d tag %0d", cycle, k, drv_done_tag[k]);
        if (drv_issue[k]) $display("%0d issue s%0d", cycle, k);
      end
    end
  end

  // Run control
  function automatic void reset_model();
    int delay_max;
    delay_max = (m == null) ? 4 : m.end_delay_max;
    m = new();
    m.end_delay_max = delay_max;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      item_pos[k] = 0;
      last_end[k] = 0;
      got[k] = 0;
      ns_seen[k] = 0;
      done_pulses[k] = 0;
      dones_given[k] = 0;
      last_ended[k] = 0;
      out_gen[k] = 0;
      got_cycle[k].delete();
      stream_in_flight[k] = 0;
      push_cycle[k].delete();
      released_frame[k] = -1;
      release_cycle[k] = 0;
    end
    sent_cycle.delete();
    send_pos = 0;
    cur_id = -1;
    in_flight = 0;
  endfunction

  task automatic apply_reset();
    driving = 0;
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic run_and_check(input int limit);
    int start;
    m.cfg = cfg;
    m.build_expected();
    m.build_send_order();
    driving = 1;
    start   = cycle;
    forever begin
      bit all_done;
      @(posedge clk);
      all_done = (send_pos == m.send_order.size()) && (cur_id < 0) && (in_flight == 0);
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (item_pos[k] < m.items[k].size() || ended_due[k].size() > 0) all_done = 0;
        if (m.expected[k].size() > 0) all_done = 0;
      end
      if (all_done) break;
      if (cycle - start > limit) begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          $display("stream %0d: items %0d/%0d, entries %0d, %0d expected left", k, item_pos[k],
                   m.items[k].size(), got[k], m.expected[k].size());
        end
        fail("run did not finish");
      end
    end
    repeat (40) @(posedge clk);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (ns_seen[k] != m.exp_not_stored[k]) begin
        $display("stream %0d: %0d records not stored, expected %0d", k, ns_seen[k],
                 m.exp_not_stored[k]);
        fail("not-stored count");
      end
      if (match_busy[k]) fail($sformatf("match_busy of stream %0d still high", k));
      if (dones_given[k] > 0 && done_pulses[k] == 0)
        fail($sformatf("no MATCH_DONE on stream %0d", k));
      if (got[k] > 0 && last_done_pulse[k] < last_ended[k])
        fail($sformatf("last MATCH_DONE of stream %0d before its last entry ended", k));
    end
    if (!idle) fail("idle low after the run");
    $display(
        "entries %0d, not stored %0d, flags found %0d ratio %0d no_prev %0d prev_cut %0d capped %0d",
        got.sum(), ns_seen.sum(), flag_count[MFLAG_FOUND], flag_count[MFLAG_RATIO],
        flag_count[MFLAG_NO_PREV], flag_count[MFLAG_PREV_CUT], flag_count[MFLAG_CAPPED]);
    if (errors > 0) fail("entry mismatch");
  endtask

  int ids  [$];
  int other[$];
  int mixed[$];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    void'($urandom(seed));
    beat_gap_pct = 0;
    ready_pct = 100;
    ended_delay_max = 3;
    errors = 0;
    halt = 1'b0;
    last_pick = -1;
    min_insert_gap = 1 << 30;
    start_latency_min = 1 << 30;
    start_latency_max = 0;
    fin_take_min = 1 << 30;
    take_start_min = 1 << 30;
    room_waits = 0;
    records_dropped = 0;
    foreach (taken_cycle[k]) begin
      taken_cycle[k] = -1;
      last_fin[k] = -1000;
    end
    measure_start = 0;
    paced = 1;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      cfg[k][0] = match_cfg(1'b1, 5, 24, 128, 164, 1'b1);
      cfg[k][1] = match_cfg(1'b1, 6, 40, 64, 200, 1'b0);
    end
    reset_model();
    m.cfg = cfg;
    apply_reset();
    // Records from the first cycle after reset wait for the clear of their region
    if (test_name != "early") repeat (MATCH_REGIONS * 256 + 20) @(posedge clk);

    // A first run stopped in mid-traffic by a reset
    if (test_name == "reset") begin
      m.plain_frames(NUM_STREAMS, 4, 8, 20, 0);
      m.build_expected();
      m.build_send_order();
      driving = 1;
      repeat (urand(600, 1500)) @(posedge clk);
      driving = 0;
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      reset_model();
      m.cfg = cfg;
      apply_reset();
      repeat (MATCH_REGIONS * 256 + 20) @(posedge clk);
    end

    case (test_name)
      "basic": begin
        m.plain_frames(1, 6, 10, 24, 0);
        measure_start   = 1;
        m.end_delay_max = 30;
      end
      "streams": begin
        beat_gap_pct = 20;
        ready_pct = 70;
        ended_delay_max = 12;
        m.plain_frames(NUM_STREAMS, 6, 4, 28, 10);
      end
      "burst": begin
        // Records back to back with quick commits, so that inserts queue up
        m.end_delay_max = 0;
        m.plain_frames(NUM_STREAMS, 3, 24, 30, 0);
      end
      "cut": begin
        m.add_frame(0, 0, 0, 20, 0, 0);
        m.add_frame(0, 0, 1, MATCH_PTS + 9, 0, 0);
        m.add_frame(0, 0, 2, 20, 0, 0);
        m.add_frame(0, 0, 3, 20, 0, 0);
        for (int f = 0; f < 4; f++) begin
          m.frame_ids(0, f, ids);
          m.queue_records(ids);
          m.queue_done(0, f, 2);
        end
      end
      "capped": begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          cfg[k][0] = match_cfg(1'b1, 5, 32, 8, 164, 1'b0);
        end
        for (int f = 0; f < 3; f++) begin
          m.add_frame(0, 0, f, 20, 0, 40);
          m.frame_ids(0, f, ids);
          m.queue_records(ids);
          m.queue_done(0, f, 0);
        end
      end
      "epoch": begin
        // Frames 2 and 3 run under settings without matching on stream 0 and with other
        // matching settings on stream 1, frame 4 on under the first settings again. On
        // streams 2 and 3 four epochs without records pass before frames 2 and 4, so that
        // their 2-bit epochs and settings banks repeat those of the frames before.
        int epoch_plan[NUM_STREAMS][3] = '{'{0, 1, 2}, '{0, 1, 2}, '{0, 4, 5}, '{1, 5, 9}};
        cfg[0][1] = match_cfg(1'b0, 6, 40, 64, 200, 1'b0);
        cfg[1][1] = match_cfg(1'b1, 6, 40, 64, 200, 1'b0);
        for (int k = 0; k < NUM_STREAMS; k++) begin
          for (int f = 0; f < 7; f++) begin
            m.add_frame(k, epoch_plan[k][(f < 2) ? 0 : (f < 4) ? 1 : 2], f, urand(6, 14), 0, 0);
            m.frame_ids(k, f, ids);
            m.queue_records(ids);
            m.queue_done(k, f, urand(0, 5));
          end
        end
      end
      "empty": begin
        // Frames 1 and 4 of stream 0 have no records
        for (int f = 0; f < 6; f++) begin
          if (f != 1 && f != 4) begin
            m.add_frame(0, 0, f, urand(5, 12), 0, 0);
            m.frame_ids(0, f, ids);
            m.queue_records(ids);
          end
          m.queue_done(0, f, urand(0, 3));
        end
      end
      "interleave": begin
        // Frames 1 and 2 interleave in ring order. The last record of frame 1 shares a
        // bucket with the first queries of frame 2 and commits one cycle before its done.
        m.end_delay_max = 0;
        m.add_frame(0, 0, 0, 12, 0, 0);
        m.add_frame(0, 0, 1, 14, 0, 60);
        m.add_frame(0, 0, 2, 14, 0, 60);
        m.frame_ids(0, 0, ids);
        m.queue_records(ids);
        m.queue_done(0, 0, 0);
        m.frame_ids(0, 1, ids);
        m.frame_ids(0, 2, other);
        for (int i = 0; i < 13; i++) mixed.push_back(ids[i]);
        for (int i = 0; i < 6; i++) mixed.push_back(other[i]);
        mixed.push_back(ids[13]);
        m.queue_records(mixed);
        m.queue_done(0, 1, 0);
        mixed.delete();
        for (int i = 6; i < 14; i++) mixed.push_back(other[i]);
        m.queue_records(mixed);
        m.queue_done(0, 2, 0);
      end
      "halt": begin
        m.plain_frames(2, 4, 8, 16, 0);
        fork
          begin
            repeat (300) @(posedge clk);
            halt <= 1'b1;
            repeat (3000) @(posedge clk);
            halt <= 1'b0;
          end
        join_none
      end
      "reset": begin
        m.plain_frames(NUM_STREAMS, 3, 8, 20, 0);
      end
      "late_done": begin
        // The done of frame 2 arrives after that of frame 3, as the ledger reports it when
        // a record of frame 2 is held long in the writer
        for (int f = 0; f < 6; f++) begin
          m.add_frame(0, 0, f, m.urand(6, 12), 0, 0);
        end
        for (int f = 0; f < 6; f++) begin
          m.frame_ids(0, f, ids);
          m.queue_records(ids);
          if (f != 2) m.queue_done(0, f, m.urand(0, 4));
          if (f == 3) m.queue_done(0, 2, 30);
        end
      end
      "early": begin
        m.plain_frames(NUM_STREAMS, 2, 6, 10, 0);
      end
      "wrap": begin
        // Frames without records up to the frame-number wrap, then frames across it
        for (int f = 0; f < 65534; f++) m.queue_done(0, f, 8);
        for (int f = 65534; f < 65539; f++) begin
          m.add_frame(0, 0, f, m.urand(8, 16), 0, 0);
          m.frame_ids(0, f, ids);
          m.queue_records(ids);
          m.queue_done(0, f, 8);
        end
      end
      "overload": begin
        // Records back to back with no regard for the load contract. Frames wait for their
        // regions, the pending queues fill, and the records wait for room.
        paced = 0;
        m.end_delay_max = 0;
        ready_pct = 60;
        m.plain_frames(NUM_STREAMS, 6, 20, 32, 5);
      end
      "overload_halt": begin
        // As overload, with a long halt once records wait for room. The queries pile up
        // until the query order has no room, the pending queues stay full, and the
        // records that find no room under halt are dropped.
        paced = 0;
        m.end_delay_max = 0;
        ready_pct = 60;
        m.plain_frames(NUM_STREAMS, 6, 20, 32, 5);
        fork
          begin
            while (room_waits == 0) @(posedge clk);
            repeat (200) @(posedge clk);
            halt <= 1'b1;
            repeat (4000) @(posedge clk);
            halt <= 1'b0;
          end
        join_none
      end
      "late_first": begin
        // The first record of frames 2 and 4 commits before every record of frames 1 and
        // 3, so that regions are not taken in frame order
        for (int f = 0; f < 6; f++) m.add_frame(0, 0, f, m.urand(6, 12), 0, 0);
        m.frame_ids(0, 0, ids);
        m.queue_records(ids);
        m.queue_done(0, 0, 2);
        for (int f = 1; f < 5; f += 2) begin
          m.frame_ids(0, f + 1, other);
          mixed.delete();
          mixed.push_back(other[0]);
          m.queue_records(mixed);
          m.frame_ids(0, f, ids);
          m.queue_records(ids);
          m.queue_done(0, f, 2);
          void'(other.pop_front());
          m.queue_records(other);
          m.queue_done(0, f + 1, 2);
        end
        m.frame_ids(0, 5, ids);
        m.queue_records(ids);
        m.queue_done(0, 5, 2);
      end
      "order_full": begin
        // Frames 0 and 1 have MATCH_PTS records each. The first record of frame 1 comes
        // first, then all but the last record of frame 0, every other record of frame 1,
        // and the last of frame 0. The queries of frame 0 and 1 all wait in the order
        // behind the first query of frame 1, which waits for the done of frame 0.
        m.end_delay_max = 0;
        m.add_frame(0, 0, 0, MATCH_PTS, 0, 0);
        m.add_frame(0, 0, 1, MATCH_PTS, 0, 0);
        m.frame_ids(0, 0, ids);
        m.frame_ids(0, 1, other);
        mixed.push_back(other[0]);
        for (int i = 0; i < MATCH_PTS - 1; i++) mixed.push_back(ids[i]);
        for (int i = 1; i < MATCH_PTS; i++) mixed.push_back(other[i]);
        mixed.push_back(ids[MATCH_PTS-1]);
        m.queue_records(mixed);
        m.queue_done(0, 0, 0);
        m.queue_done(0, 1, 0);
      end
      "done_lag": begin
        // The ledger's dones of frames 0 to lag - 1 come back to back, as after a long
        // write stall, and the records of frames lag and lag + 1 commit while the matcher
        // is still taking them
        int lag;
        int streams;
        if (!$value$plusargs("lag_frames=%d", lag)) lag = 30000;
        if (!$value$plusargs("lag_streams=%d", streams)) streams = 1;
        paced = 0;
        m.end_delay_max = 0;
        for (int k = 0; k < streams; k++) begin
          m.add_frame(k, 0, 0, 6, 0, 0);
          m.frame_ids(k, 0, ids);
          m.queue_records(ids);
          for (int f = 0; f < lag; f++) m.queue_done(k, f, 0);
          for (int f = lag; f < lag + 2; f++) begin
            m.add_frame(k, 0, f, 16, 0, 0);
            m.frame_ids(k, f, ids);
            m.queue_records(ids);
            m.queue_done(k, f, 0);
          end
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    run_and_check((test_name == "wrap" || test_name == "done_lag") ? 2000000 : 200000);

    if (min_insert_gap < (1 << 30))
      $display("insert interval: %0d cycles at least", min_insert_gap);
    if (start_latency_max > 0) begin
      $display("insert push to query start, engine idle: %0d to %0d cycles", start_latency_min,
               start_latency_max);
    end
    if (test_name == "overload" || test_name == "overload_halt") begin
      $display("cycles a record waited for room %0d, records dropped under halt %0d", room_waits,
               records_dropped);
      if (room_waits == 0) fail("no record waited for room");
      if (test_name == "overload_halt" && records_dropped == 0) fail("no record dropped under halt");
    end
    if (test_name == "interleave") begin
      $display("last head write of a frame to its done taken: %0d cycles at least", fin_take_min);
      $display("done taken to the start of a waiting query of the next frame: %0d cycles at least",
               take_start_min);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    fail("watchdog");
  end

endmodule
