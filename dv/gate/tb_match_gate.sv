// Previous-frame matcher of the layout build, netlist against RTL
`timescale 1ns / 1ps
module tb_match_gate;
  localparam int NUM_STREAMS = 2;
  localparam int LANES = 4;
  localparam int STREAM_W = 2;
  localparam int EPOCH_W = 2;
  localparam int BEAT_W = 4;
  localparam int DATA_W = 128;
  localparam int RING_IDX_W = 16;
  localparam int FTAG_W = 2;
  localparam int CFG_W = 430;
  localparam int TAP_W = LANES + 1 + STREAM_W + EPOCH_W + BEAT_W + DATA_W
      + LANES * (3 + RING_IDX_W) + LANES * FTAG_W;
  localparam int STIM_W = 2 + 2 * NUM_STREAMS * CFG_W + NUM_STREAMS * EPOCH_W + TAP_W + 1 + LANES;
  localparam int RESULT_W = 1 + STREAM_W + DATA_W + 1 + 3 * NUM_STREAMS + LANES;
  localparam int CYCLES = 5800;
  localparam logic [RESULT_W-1:0] CONTROL = {1'b1, {(STREAM_W + DATA_W) {1'b0}}, 1'b1,
                                             {(3 * NUM_STREAMS + LANES) {1'b1}}};
  localparam logic [RESULT_W-1:0] VALID = {1'b1, {(STREAM_W + DATA_W + 1 + NUM_STREAMS) {1'b0}},
                                           {(2 * NUM_STREAMS + LANES) {1'b1}}};
  localparam int NUM_FIELDS = 8;

  logic                                     clk;
  logic                                     rst_n;
  logic                                     halt;
  logic [2*NUM_STREAMS*CFG_W-1:0]           cfg;
  logic [NUM_STREAMS*EPOCH_W-1:0]           out_epoch;
  logic [        LANES-1:0]                 issue;
  logic [        LANES-1:0]                 room;
  logic                                     beat_valid;
  logic [     STREAM_W-1:0]                 beat_stream;
  logic [      EPOCH_W-1:0]                 beat_epoch;
  logic [       BEAT_W-1:0]                 beat;
  logic [       DATA_W-1:0]                 beat_data;
  logic [        LANES-1:0]                 commit;
  logic [        LANES-1:0][RING_IDX_W-1:0] commit_idx;
  logic [        LANES-1:0]                 discard;
  logic [        LANES-1:0]                 done;
  logic [        LANES-1:0][    FTAG_W-1:0] done_tag;
  logic                                     entry_valid;
  logic [     STREAM_W-1:0]                 entry_stream;
  logic [       DATA_W-1:0]                 entry_data;
  logic                                     entry_ready;
  logic [        LANES-1:0]                 entry_ended;
  logic                                     idle;
  logic [  NUM_STREAMS-1:0]                 match_busy;
  logic [  NUM_STREAMS-1:0]                 not_stored;
  logic [  NUM_STREAMS-1:0]                 match_done;

`ifdef BS_GATE_RTL
  bs_match_flat dut (
`else
  bs_match dut (
`endif
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (cfg),
      .out_epoch        (out_epoch),
      .halt             (halt),
      .idle             (idle),
      .\tap.issue       (issue),
      .\tap.room        (room),
      .\tap.beat_valid  (beat_valid),
      .\tap.beat_stream (beat_stream),
      .\tap.beat_epoch  (beat_epoch),
      .\tap.beat        (beat),
      .\tap.beat_data   (beat_data),
      .\tap.commit      (commit),
      .\tap.commit_idx  (commit_idx),
      .\tap.discard     (discard),
      .\tap.done        (done),
      .\tap.done_tag    (done_tag),
      .\entry.valid     (entry_valid),
      .\entry.stream    (entry_stream),
      .\entry.entry     (entry_data),
      .\entry.ready     (entry_ready),
      .\entry.ended     (entry_ended),
      .match_busy       (match_busy),
      .not_stored       (not_stored),
      .match_done       (match_done)
  );

`define BS_GATE_BENCH "tb_match_gate"
`define BS_GATE_INPUTS {rst_n, halt, cfg, out_epoch, issue, beat_valid, beat_stream, \
    beat_epoch, beat, beat_data, commit, commit_idx, discard, done, done_tag, entry_ready, \
    entry_ended}
`define BS_GATE_OUTPUTS {entry_valid, entry_stream, entry_data, idle, match_busy, \
    not_stored, match_done, room}

  function automatic string field_name(input int field);
    case (field)
      0: return "entry.valid";
      1: return "entry.stream";
      2: return "entry.entry";
      3: return "idle";
      4: return "match_busy";
      5: return "not_stored";
      6: return "match_done";
      default: return "tap.room";
    endcase
  endfunction

  function automatic int field_width(input int field);
    case (field)
      0, 3: return 1;
      1: return STREAM_W;
      2: return DATA_W;
      7: return LANES;
      default: return NUM_STREAMS;
    endcase
  endfunction

`include "bs_gate_vec.svh"

`ifdef BS_GATE_RTL
  import bs_pkg::*;

  initial begin
    if (CFG_W != $bits(bs_cfg_t) || DATA_W != AXI_DATA_W || DATA_W != $bits(bs_match_entry_t)
        || LANES != MAX_STREAMS || TAP_W != $bits({
          issue, beat_valid, beat_stream, beat_epoch, beat, beat_data, commit, commit_idx,
          discard, done, done_tag
        })) begin
      $fatal(1, "widths differ from bs_pkg");
    end
  end

  localparam int TRACKS = 20;
  localparam int MAX_RECORDS = 40;
  localparam int MAX_IN_FLIGHT = 8;
  localparam int RUN1_FIRST_FRAME = 60;
  localparam int RUN2_FIRST_FRAME = 380;
  localparam int REGION_WAIT_MAX = 1500;
  localparam int POS_MAX_X = 320 * 16 - 1;
  localparam int POS_MAX_Y = 800 * 16 - 1;

  // Settings. Stream 0 switches to bank 1 at frame 4, with 128-pixel buckets and a walk
  // capped at six visits. Stream 1 turns matching off in epoch 1 and back on with bank 0
  // in epoch 2, so its next frame has no previous frame.
  function automatic bs_cfg_t settings(input int stream, input int bank);
    bs_cfg_t c;
    c = bs_cfg_t'(CFG_W'({7{random64()}}));
    c.match_enable = 1'b1;
    c.match_sign = 1'b0;
    if (stream == 0 && bank == 0) begin
      c.match_sign = 1'b1;
      c.match_shift = 3'd5;
      c.match_radius = 8'd24;
      c.match_visit_max = 8'd128;
      c.match_ratio = 8'd164;
    end else if (stream == 0) begin
      c.match_shift = 3'd7;
      c.match_radius = 8'd100;
      c.match_visit_max = 8'd6;
      c.match_ratio = 8'd230;
    end else if (bank == 0) begin
      c.match_shift = 3'd6;
      c.match_radius = 8'd40;
      c.match_visit_max = 8'd20;
      c.match_ratio = 8'd200;
    end else begin
      c.match_enable = 1'b0;
      c.match_shift = 3'd5;
      c.match_radius = 8'd16;
      c.match_visit_max = 8'd64;
      c.match_ratio = 8'd164;
    end
    return c;
  endfunction

  // Frames of the first run: epoch of each frame, -1 for a frame without records. The
  // reset in mid-traffic comes during frame 6 of stream 0. The second run has frames 0
  // and 1 in epoch 0 on both streams.
  localparam int RUN1_FRAMES = 8;
  localparam int RUN2_FRAMES = 2;
  localparam int RESET_FRAME = 6;
  int epoch_plan[NUM_STREAMS][RUN1_FRAMES] = '{'{0, 0, 0, 0, 1, 1, 1, 1},
                                               '{0, 0, -1, 0, 1, 2, 2, 2}};

  // Run state
  int run = 0;
  int run_start = 10;
  int reset_left = 0;
  bit finished = 1'b0;

  // Frames per stream
  int frame_num[NUM_STREAMS];
  int frame_epoch[NUM_STREAMS];
  bit frame_open[NUM_STREAMS];
  int frame_start_ok[NUM_STREAMS];
  int frame_wait[NUM_STREAMS];
  int last_epoch[NUM_STREAMS];
  int regions_taken[NUM_STREAMS];

  // Records whose beats have left, to their commit or discard
  int end_due[NUM_STREAMS][$];
  bit end_discard[NUM_STREAMS][$];
  int end_frame[NUM_STREAMS][$];
  int in_flight;
  int quiet[NUM_STREAMS];
  int ring_index[NUM_STREAMS];
  int outstanding[NUM_STREAMS][int];

  // Frame dones waiting for their records to end
  int done_frame[NUM_STREAMS][$];
  int done_delay[NUM_STREAMS][$];
  int last_end[NUM_STREAMS];

  // Record on the tap
  int tap_stream = -1;
  int tap_record;
  int tap_beat;

  // Entries taken and their ends in the writer
  bit seen_valid = 1'b0;
  bit seen_ready = 1'b0;
  logic [DATA_W-1:0] seen_entry;
  logic [STREAM_W-1:0] seen_stream;
  int ended_due[NUM_STREAMS][$];

  // Figures of the run
  int records_sent = 0;
  int records_discarded = 0;
  int entries = 0;
  int flag_count[8];
  int not_stored_count = 0;
  int match_done_count = 0;
  int room_holds = 0;

  function automatic int pick(input int low, input int high);
    return low + int'(random64() % 64'(high - low + 1));
  endfunction

  function automatic int clamp(input int value, input int high);
    return value < 0 ? 0 : value > high ? high : value;
  endfunction

  // Keypoint tracks: most in the top left, a few on the left and top borders and a group
  // in the bottom right. Each frame moves them a little and adds noise to their
  // descriptors, so that queries find their own track and its neighbours.
  int track_x[NUM_STREAMS][TRACKS];
  int track_y[NUM_STREAMS][TRACKS];
  bit track_sign[NUM_STREAMS][TRACKS];
  int track_desc[NUM_STREAMS][TRACKS][64];

  task automatic make_tracks();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int t = 0; t < TRACKS; t++) begin
        if (t < 3) begin
          track_x[k][t] = pick(0, 12 * 16);
          track_y[k][t] = pick(0, 150 * 16);
        end else if (t < 5) begin
          track_x[k][t] = pick(0, 180 * 16);
          track_y[k][t] = pick(0, 8 * 16);
        end else if (t < 15) begin
          track_x[k][t] = pick(0, 180 * 16);
          track_y[k][t] = pick(0, 150 * 16);
        end else begin
          track_x[k][t] = pick(230 * 16, POS_MAX_X);
          track_y[k][t] = pick(680 * 16, POS_MAX_Y);
        end
        track_sign[k][t] = chance(50);
        for (int c = 0; c < 64; c++) begin
          track_desc[k][t][c] = chance(5) ? (chance(50) ? 20000 : -20000) : pick(-12000, 12000);
        end
      end
    end
  endtask

  // Records of the frame being issued on each stream
  int rec_x[NUM_STREAMS][MAX_RECORDS];
  int rec_y[NUM_STREAMS][MAX_RECORDS];
  bit rec_sign[NUM_STREAMS][MAX_RECORDS];
  bit rec_discard[NUM_STREAMS][MAX_RECORDS];
  int rec_desc[NUM_STREAMS][MAX_RECORDS][64];
  int rec_count[NUM_STREAMS];
  int rec_next[NUM_STREAMS];

  function automatic void add_record(input int k, input int x, input int y, input bit sign,
                                     input int t, input int noise);
    int n;
    n = rec_count[k];
    rec_x[k][n] = clamp(x, POS_MAX_X);
    rec_y[k][n] = clamp(y, POS_MAX_Y);
    rec_sign[k][n] = sign;
    rec_discard[k][n] = chance(7);
    for (int c = 0; c < 64; c++) begin
      rec_desc[k][n][c] = t < 0 ? pick(-16000, 16000)
          : clamp(track_desc[k][t][c] + pick(-noise, noise) + 32768, 65535) - 32768;
    end
    rec_count[k] = n + 1;
  endfunction

  // Tracks present with a probability of 65 %, two to four new points, now and then an
  // exact copy of a record so that the next frame sees equal distances, in random order
  function automatic void plan_records(input int k);
    int order[MAX_RECORDS];
    int n;
    rec_count[k] = 0;
    rec_next[k] = 0;
    for (int t = 0; t < TRACKS; t++) begin
      track_x[k][t] = clamp(track_x[k][t] + pick(-24, 24), POS_MAX_X);
      track_y[k][t] = clamp(track_y[k][t] + pick(-24, 24), POS_MAX_Y);
      if (chance(65)) begin
        add_record(k, track_x[k][t], track_y[k][t], track_sign[k][t], t, 500);
      end
    end
    n = pick(2, 4);
    for (int i = 0; i < n; i++) begin
      add_record(k, pick(0, 200 * 16), pick(0, 160 * 16), chance(50), -1, 0);
    end
    if (chance(40) && rec_count[k] > 0) begin
      int copy;
      copy = pick(0, rec_count[k] - 1);
      n = rec_count[k];
      rec_x[k][n] = rec_x[k][copy];
      rec_y[k][n] = rec_y[k][copy];
      rec_sign[k][n] = rec_sign[k][copy];
      rec_discard[k][n] = 1'b0;
      rec_desc[k][n] = rec_desc[k][copy];
      rec_discard[k][copy] = 1'b0;
      rec_count[k] = n + 1;
    end
    for (int i = 0; i < rec_count[k]; i++) order[i] = i;
    for (int i = rec_count[k] - 1; i > 0; i--) begin
      int j;
      int swap;
      j = pick(0, i);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    begin
      int x_copy[MAX_RECORDS];
      int y_copy[MAX_RECORDS];
      bit sign_copy[MAX_RECORDS];
      bit discard_copy[MAX_RECORDS];
      int desc_copy[MAX_RECORDS][64];
      x_copy = rec_x[k];
      y_copy = rec_y[k];
      sign_copy = rec_sign[k];
      discard_copy = rec_discard[k];
      desc_copy = rec_desc[k];
      for (int i = 0; i < rec_count[k]; i++) begin
        rec_x[k][i] = x_copy[order[i]];
        rec_y[k][i] = y_copy[order[i]];
        rec_sign[k][i] = sign_copy[order[i]];
        rec_discard[k][i] = discard_copy[order[i]];
        rec_desc[k][i] = desc_copy[order[i]];
      end
    end
  endfunction

  function automatic logic [DATA_W-1:0] beat_word(input int k, input int r, input int b);
    logic [DATA_W-1:0] word;
    bs_rec_hdr_t header;
    if (b == 0) begin
      header = bs_rec_hdr_t'({2{random64()}});
      header.x = COORD_W'(rec_x[k][r]);
      header.y = COORD_W'(rec_y[k][r]);
      header.flags[FLAG_LAP] = rec_sign[k][r];
      header.frame_num = FRAME_NUM_W'(frame_num[k]);
      return DATA_W'(header);
    end
    for (int j = 0; j < 8; j++) word[16*j+:16] = 16'(rec_desc[k][r][8*(b-1)+j]);
    return word;
  endfunction

  function automatic bit region_free(input int k, input int region);
    return dut.u_match.regions[k][region].state == 2'd0;
  endfunction

  function automatic int run_frames(input int k);
    return run == 0 ? (k == 0 ? RESET_FRAME + 1 : RUN1_FRAMES) : RUN2_FRAMES;
  endfunction

  function automatic int plan_epoch(input int k, input int f);
    return run == 0 ? epoch_plan[k][f] : 0;
  endfunction

  task automatic start_run(input int cycle);
    run_start = cycle;
    in_flight = 0;
    tap_stream = -1;
    seen_valid = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      frame_num[k] = 0;
      frame_open[k] = 1'b0;
      frame_start_ok[k] = cycle + (run == 0 ? RUN1_FIRST_FRAME : RUN2_FIRST_FRAME) + 30 * k;
      frame_wait[k] = 0;
      last_epoch[k] = 0;
      regions_taken[k] = 0;
      end_due[k].delete();
      end_discard[k].delete();
      end_frame[k].delete();
      outstanding[k].delete();
      done_frame[k].delete();
      done_delay[k].delete();
      ended_due[k].delete();
      quiet[k] = 0;
      ring_index[k] = 0;
      last_end[k] = cycle;
    end
  endtask

  // A frame opens after a gap behind the previous one, and once the region it will take
  // is free. Frame 0 of a run starts before the head clear has finished, so that its
  // first records wait in the pending queue. In the first run they wait long enough to
  // fill it, and the later records wait for room.
  task automatic open_frames(input int cycle);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      int epoch;
      bit takes_region;
      if (frame_open[k] || frame_num[k] >= run_frames(k) || cycle < frame_start_ok[k]) continue;
      epoch = plan_epoch(k, frame_num[k]);
      if (epoch < 0) begin
        // A frame without records has its done only
        done_frame[k].push_back(frame_num[k]);
        done_delay[k].push_back(pick(2, 20));
        frame_num[k]++;
        frame_start_ok[k] = cycle + pick(20, 60);
        continue;
      end
      takes_region = !(run == 0 && k == 1 && epoch == 1);
      if (takes_region && frame_num[k] > 0 && !region_free(k, regions_taken[k] % 3)
          && frame_wait[k] < REGION_WAIT_MAX) begin
        frame_wait[k]++;
        continue;
      end
      frame_wait[k] = 0;
      plan_records(k);
      frame_epoch[k] = epoch;
      frame_open[k] = 1'b1;
      $display("cycle %0d: stream %0d frame %0d of epoch %0d, %0d records", cycle, k, frame_num[k],
               epoch, rec_count[k]);
      if (takes_region) regions_taken[k]++;
    end
  endtask

  // Beats: one record at a time, gaps of one beat in seven, at most eight records from
  // issue to their end. A record is picked only while the matcher has room for it, and its
  // beats start in the cycle after its issue pulse. The first record of a new epoch waits
  // until the stream has no record in the writer and match_busy is low, and the output
  // epoch moves to it then.
  task automatic send_beats(input int cycle);
    if (tap_stream < 0 && in_flight < MAX_IN_FLIGHT && !chance(10)) begin
      int first;
      first = pick(0, NUM_STREAMS - 1);
      for (int i = 0; i < NUM_STREAMS; i++) begin
        int k;
        k = (first + i) % NUM_STREAMS;
        if (!frame_open[k] || rec_next[k] >= rec_count[k]) continue;
        if (frame_epoch[k] != last_epoch[k] && (end_due[k].size() > 0 || quiet[k] < 4
                                                || match_busy[k])) continue;
        if (!room[k]) begin
          room_holds++;
          continue;
        end
        if (frame_epoch[k] != last_epoch[k]) ring_index[k] = 0;
        last_epoch[k] = frame_epoch[k];
        out_epoch[k*EPOCH_W+:EPOCH_W] = EPOCH_W'(frame_epoch[k]);
        issue[k] = 1'b1;
        tap_stream = k;
        tap_record = rec_next[k];
        tap_beat = 0;
        rec_next[k]++;
        in_flight++;
        outstanding[k][frame_num[k]]++;
        return;
      end
    end
    if (tap_stream < 0 || (tap_beat > 0 && chance(14))) return;

    beat_valid = 1'b1;
    beat_stream = STREAM_W'(tap_stream);
    beat_epoch = EPOCH_W'(frame_epoch[tap_stream]);
    beat = BEAT_W'(tap_beat);
    beat_data = beat_word(tap_stream, tap_record, tap_beat);
    tap_beat++;
    if (tap_beat == 9) begin
      int k;
      int due;
      k = tap_stream;
      due = end_due[k].size() > 0 ? end_due[k][$] + 1 : 0;
      if (due < cycle + 3) due = cycle + pick(3, 40);
      end_due[k].push_back(due);
      end_discard[k].push_back(rec_discard[k][tap_record]);
      end_frame[k].push_back(frame_num[k]);
      records_sent++;
      if (rec_discard[k][tap_record]) records_discarded++;
      tap_stream = -1;
      if (rec_next[k] == rec_count[k]) begin
        done_frame[k].push_back(frame_num[k]);
        done_delay[k].push_back(pick(1, 20));
        frame_open[k] = 1'b0;
        frame_num[k]++;
        frame_start_ok[k] = cycle + pick(10, 60);
      end
    end
  endtask

  // Commits and discards in order per stream, then the frame dones behind them
  task automatic send_ends(input int cycle);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      quiet[k]++;
      if (end_due[k].size() > 0 && end_due[k][0] <= cycle) begin
        int f;
        f = end_frame[k].pop_front();
        void'(end_due[k].pop_front());
        if (end_discard[k].pop_front()) begin
          discard[k] = 1'b1;
        end else begin
          commit[k] = 1'b1;
          commit_idx[k] = RING_IDX_W'(ring_index[k]);
          ring_index[k]++;
        end
        outstanding[k][f]--;
        in_flight--;
        quiet[k] = 0;
        last_end[k] = cycle;
        continue;
      end
      if (done_frame[k].size() > 0 && outstanding[k][done_frame[k][0]] == 0
          && cycle >= last_end[k] + done_delay[k][0]) begin
        done[k] = 1'b1;
        done_tag[k] = FTAG_W'(done_frame[k].pop_front());
        void'(done_delay[k].pop_front());
        last_end[k] = cycle;
      end
    end
  endtask

  // Entries: ready three times in four, and low for 150 cycles once so that the entry FIFO
  // fills and the compare engine stops. Each entry taken ends in the writer 1 to 16 cycles
  // later, in order per stream.
  task automatic take_entries(input int cycle);
    if (seen_valid && seen_ready) begin
      int k;
      bs_match_entry_t taken;
      k = int'(seen_stream);
      taken = bs_match_entry_t'(seen_entry);
      entries++;
      for (int f = 0; f < 8; f++) if (taken.flags[f]) flag_count[f]++;
      ended_due[k].push_back(
          (ended_due[k].size() > 0 ? ended_due[k][$] : cycle) + pick(1, 16));
    end
    entry_ready = (cycle - run_start >= 1400 && cycle - run_start < 1550) ? 1'b0 : chance(75);
    seen_valid = entry_valid;
    seen_ready = entry_ready;
    seen_entry = entry_data;
    seen_stream = entry_stream;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (ended_due[k].size() > 0 && ended_due[k][0] <= cycle) begin
        void'(ended_due[k].pop_front());
        entry_ended[k] = 1'b1;
      end
    end
  endtask

  function automatic bit traffic_left();
    bit left;
    left = tap_stream >= 0 || in_flight > 0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      left = left || frame_open[k] || frame_num[k] < run_frames(k) || done_frame[k].size() > 0
          || ended_due[k].size() > 0;
    end
    return left;
  endfunction

  task automatic drive(input int cycle);
    {beat_stream, beat_epoch, beat, beat_data} = (STREAM_W + EPOCH_W + BEAT_W + DATA_W)'(
        random_wide());
    commit_idx = (LANES * RING_IDX_W)'(random64());
    done_tag = (LANES * FTAG_W)'(random64());
    issue = '0;
    beat_valid = 1'b0;
    commit = '0;
    discard = '0;
    done = '0;
    entry_ended = '0;
    entry_ready = 1'b0;

    if (cycle == 0) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int b = 0; b < 2; b++) cfg[(2*k+b)*CFG_W+:CFG_W] = settings(k, b);
      end
      make_tracks();
      start_run(10);
    end

    // Halt for 250 cycles in the first run, while queries wait
    halt = run == 0 && cycle >= 1900 && cycle < 2150;

    // Reset in mid-traffic, in the middle of frame 6 of stream 0
    if (run == 0 && frame_open[0] && frame_num[0] == RESET_FRAME && rec_next[0] == rec_count[0] / 2
        && tap_stream < 0) begin
      run = 1;
      reset_left = 4;
      $display("reset in mid-traffic at cycle %0d", cycle);
    end
    rst_n = !(cycle < 10 || reset_left > 0);
    if (!rst_n) begin
      out_epoch = '0;
      if (reset_left > 0) begin
        reset_left--;
        if (reset_left == 0) start_run(cycle + 1);
      end
      return;
    end

    if (not_stored[0]) not_stored_count++;
    if (not_stored[1]) not_stored_count++;
    if (match_done[0]) match_done_count++;
    if (match_done[1]) match_done_count++;

    open_frames(cycle);
    send_beats(cycle);
    send_ends(cycle);
    take_entries(cycle);

    if (!finished && run == 1 && !traffic_left() && idle && match_busy == '0) begin
      finished = 1'b1;
      $display("traffic done at cycle %0d", cycle);
    end
    if (cycle == CYCLES - 1) report();
  endtask

  task automatic report();
    $display("%0d records sent, %0d discarded, %0d entries, %0d not stored, %0d MATCH_DONE",
             records_sent, records_discarded, entries, not_stored_count, match_done_count);
    $display("%0d picks held for room", room_holds);
    $display("flags: %0d found, %0d ratio, %0d no previous frame, %0d previous cut, %0d capped",
             flag_count[MFLAG_FOUND], flag_count[MFLAG_RATIO], flag_count[MFLAG_NO_PREV],
             flag_count[MFLAG_PREV_CUT], flag_count[MFLAG_CAPPED]);
    if (!finished) vec_fail("traffic not finished by the last cycle");
    if (flag_count[MFLAG_FOUND] == 0 || flag_count[MFLAG_RATIO] == flag_count[MFLAG_FOUND]
        || flag_count[MFLAG_NO_PREV] == 0 || flag_count[MFLAG_CAPPED] == 0
        || room_holds == 0 || match_done_count == 0) begin
      vec_fail("the traffic missed one of its cases");
    end
  endtask

  // Entries matter while valid, and nothing before reset has been applied
  function automatic logic [RESULT_W-1:0] care();
    if (vec_cycle < 2) return '0;
    return {1'b1, {(STREAM_W + DATA_W) {entry_valid}}, 1'b1, {(3 * NUM_STREAMS + LANES) {1'b1}}};
  endfunction
`endif

endmodule
