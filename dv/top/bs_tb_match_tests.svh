// Previous-frame matching at the top level

// Settings of a matching stream: the usual ones, with the match ring behind the record ring
static function automatic bs_tb_stream_cfg match_cfg(bs_tb_env env, int stream, int width,
                                                     int height, int streams);
  bs_tb_stream_cfg cfg = std_cfg(env, stream, width, height, streams);
  cfg.ring_size = 128;
  cfg.fit_window();
  cfg.match_en = 1'b1;
  cfg.match_size = 128;
  bs_tb_match_scoreboard::place(cfg);
  return cfg;
endfunction

// A moving camera: the same scene turned a little further in every frame
static task automatic send_moving(bs_tb_env env, int stream, string kind, int seed, int frames,
                                  real step = 2.0, int first = 0, int gap = -1);
  for (int f = 0; f < frames; f++) begin
    bs_tb_frame frame = bs_tb_frame::generate_frame(
        env.build_dir, kind, env.cfg[stream].width, env.cfg[stream].height, seed,
        step * real'(first + f), 1.0, 1.0
    );
    env.send_frame(stream, frame, gap < 0 ? frame_gap(env.cfg[stream]) : gap);
  end
endtask

// Generated texture with one half of the frame flat, so that its keypoints stay in the other
static function automatic bs_tb_frame half_frame(bs_tb_env env, int width, int height, int seed,
                                                 bit right);
  bs_tb_frame frame = bs_tb_frame::generate_frame(env.build_dir, "texture", width, height, seed);
  for (int y = 0; y < height; y++) begin
    for (int x = 0; x < width; x++) begin
      if ((x >= width / 2) != right) frame.pix[y*width+x] = 8'd100;
    end
  end
  frame.path = "";
  return frame;
endfunction

// A moving scene with a lattice of bright dots stamped on it, for many keypoints per frame
// whose descriptors still differ
static function automatic bs_tb_frame dotted_frame(bs_tb_env env, int width, int height, int seed,
                                                   real angle, int spacing,
                                                   string kind = "texture");
  bs_tb_frame frame = bs_tb_frame::generate_frame(env.build_dir, kind, width, height, seed, angle,
                                                  1.0, 1.0);
  for (int y = spacing / 2; y < height; y += spacing) begin
    for (int x = spacing / 2; x < width; x += spacing) frame.pix[y*width+x] = 8'd230;
  end
  frame.path = "";
  return frame;
endfunction

// Frame numbers of consecutive committed records that go back: records of frame n after
// a record of frame n + 1
static function automatic int interleavings(bs_tb_env env, int stream);
  int count = 0;
  for (int i = 1; i < env.match.committed[stream].size(); i++) begin
    if (env.match.committed[stream][i].record.frame_num() <
        env.match.committed[stream][i-1].record.frame_num())
      count++;
  end
  return count;
endfunction

// Records committed per frame number
static function automatic void records_per_frame(bs_tb_env env, int stream, output int count[int]);
  count.delete();
  foreach (env.match.committed[stream][i]) begin
    int number = env.match.committed[stream][i].record.frame_num();
    if (!count.exists(number)) count[number] = 0;
    count[number]++;
  end
endfunction

static function automatic int count_flag(bs_tb_env env, int stream, int flag_index,
                                         int frame_num = -1);
  int count = 0;
  foreach (env.match.written[stream][i]) begin
    bs_tb_match_entry entry = env.match.written[stream][i];
    if (frame_num >= 0 && entry.frame_num() != frame_num) continue;
    if (entry.flag(flag_index)) count++;
  end
  return count;
endfunction

static function automatic int entries_of_frame(bs_tb_env env, int stream, int frame_num);
  int count = 0;
  foreach (env.match.written[stream][i])
    if (env.match.written[stream][i].frame_num() == frame_num) count++;
  return count;
endfunction

static function automatic void expect_found(bs_tb_env env, int stream);
  int entries = env.match.written[stream].size();
  int found = count_flag(env, stream, MATCH_FLAG_FOUND);
  int ratio = count_flag(env, stream, MATCH_FLAG_RATIO);
  bs_tb_log::info($sformatf("stream %0d: %0d match entries, %0d found, %0d pass the ratio test",
                            stream, entries, found, ratio));
  if (entries == 0) bs_tb_log::error($sformatf("stream %0d wrote no match entry", stream));
  else if (found == 0) bs_tb_log::error($sformatf("stream %0d found no match in a moving scene", stream));
endfunction

// Query cost from entry timing: where a query's record was committed before the entry
// ahead of it, of the same frame, was written, the query waited and the two ran back to
// back, so the gap between their entries is the cost of the second. Over the longest run
// of such queries the entries may take at most the visits of the model's walks plus 16
// cycles each, and 16 cycles more for one record burst that can delay the last entry.
static function automatic void measure_query_cost(bs_tb_env env, int stream, int min_run);
  bs_tb_match_entry entries[$] = env.match.written[stream];
  bs_tb_match_entry model_entries[$];
  longint unsigned commit_of[string];
  int visits_of[string];
  int not_stored;
  int best_run = 0;
  longint best_time = 0;
  longint best_bound = 0;
  int run = 0;
  longint run_bound = 0;
  longint unsigned run_start = 0;
  if (!env.match.predict(stream, model_entries, not_stored)) return;
  foreach (model_entries[i])
    visits_of[$sformatf("%0d/%0d", model_entries[i].frame_num(), model_entries[i].record_index())] =
        model_entries[i].visits;
  foreach (env.match.committed[stream][i]) begin
    bs_tb_match_record item = env.match.committed[stream][i];
    commit_of[$sformatf("%0d/%0d", item.record.frame_num(), item.ring_index)] = item.cycle;
  end
  for (int i = 1; i <= entries.size(); i++) begin
    bit queued = 1'b0;
    string key;
    if (i < entries.size()) begin
      key = $sformatf("%0d/%0d", entries[i].frame_num(), entries[i].record_index());
      queued = commit_of.exists(key) && visits_of.exists(key) &&
          commit_of[key] + 64 < entries[i-1].w_cycle &&
          entries[i].frame_num() == entries[i-1].frame_num() &&
          !entries[i].flag(MATCH_FLAG_NO_PREV);
    end
    if (queued) begin
      if (run == 0) begin
        run_start = entries[i-1].w_cycle;
        run_bound = 16;
      end
      run++;
      run_bound += visits_of[key] + 16;
    end else if (run > 0) begin
      if (run > best_run) begin
        best_run = run;
        best_time = longint'(entries[i-1].w_cycle - run_start);
        best_bound = run_bound;
      end
      run = 0;
    end
  end
  bs_tb_log::info($sformatf(
                  "MATCH cost stream %0d: longest run of waiting queries %0d, their entries took %0d cycles (%0.1f each), bound %0d",
                  stream,
                  best_run,
                  best_time,
                  best_run > 0 ? real'(best_time) / real'(best_run) : 0.0,
                  best_bound
                  ));
  if (best_run < min_run)
    bs_tb_log::error($sformatf("query cost not measured: the longest run of waiting queries is %0d, %0d needed",
                               best_run, min_run));
  else if (best_time > best_bound)
    bs_tb_log::error($sformatf("%0d queries took %0d cycles, bound %0d", best_run, best_time,
                               best_bound));
endfunction

// Every stream matches a moving scene, with its own bucket size, radius and sign rule
static task automatic test_match_streams(bs_tb_env env);
  string kinds[4] = '{"mixed", "texture", "blobs", "texture"};
  int shifts[4] = '{5, 6, 7, 5};
  int radii[4] = '{16, 24, 48, 32};
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = match_cfg(env, k, stream_width(env, k), 64, env.build.num_streams);
    cfg.weight = k + 1;
    cfg.match_shift = shifts[k];
    cfg.match_radius = radii[k];
    cfg.match_sign = (k != 2);
    env.configure(k, cfg);
  end
  for (int k = 0; k < env.build.num_streams; k++)
    send_moving(env, k, kinds[k], 3000 + k, 3, 1.5 + 0.5 * real'(k));
  env.finish_checks();
  for (int k = 0; k < env.build.num_streams; k++) expect_found(env, k);
  env.end_test();
endtask

// A frame without keypoints between two textured ones: the frame after it has no previous
// frame, and the flat frame still gets its MATCH_DONE
static task automatic test_match_prev_empty(bs_tb_env env);
  env.reset_dut();
  env.configure(0, match_cfg(env, 0, 128, 64, 1));
  send_moving(env, 0, "texture", 3100, 1);
  env.send_frame(0, bs_tb_frame::flat(128, 64), frame_gap(env.cfg[0]));
  send_moving(env, 0, "texture", 3100, 2, 2.0, 1);
  env.finish_checks();
  if (entries_of_frame(env, 0, 1) != 0) bs_tb_log::error("the flat frame has match entries");
  if (entries_of_frame(env, 0, 2) == 0) bs_tb_log::error("no entry of the frame after the flat one");
  if (count_flag(env, 0, MATCH_FLAG_NO_PREV, 2) != entries_of_frame(env, 0, 2))
    bs_tb_log::error("entries after the flat frame without NO_PREV");
  if (count_flag(env, 0, MATCH_FLAG_FOUND, 3) == 0) bs_tb_log::error("frame 3 found no match");
  env.end_test();
endtask

// More records in a frame than MATCH_PTS: the first MATCH_PTS get entries, the rest count
// as not stored, and the next frame's entries carry PREV_CUT
static task automatic test_match_over_pts(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  logic [31:0] param;
  int count[int];
  int over = 0;
  int not_stored = 0;
  env.reset_dut();
  if (env.build.match_pts > 512)
    bs_tb_log::fatal($sformatf("MATCH_PTS %0d: this test needs a build of at most 512",
                               env.build.match_pts));
  expect_reg(env, REG_PARAM2, 32'(env.build.match_pts), "PARAM2");
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_DEADLINE] = 1'b1;
  cfg = match_cfg(env, 0, env.build.max_width < 320 ? env.build.max_width : 320, 192, 1);
  cfg.line_period = 1500;
  cfg.max_pts = env.build.match_pts + 150;
  cfg.th_init = 32'h8000;
  cfg.th_min = cfg.th_init;
  cfg.th_max = cfg.th_init;
  cfg.ring_size = 1024;
  cfg.match_size = 1024;
  cfg.match_shift = 7;
  cfg.match_radius = 24;
  cfg.fit_window();
  bs_tb_match_scoreboard::place(cfg);
  env.configure(0, cfg);
  for (int f = 0; f < 3; f++)
    env.send_frame(0, dotted_frame(env, cfg.width, 192, 3200, 1.0 * real'(f), 5), frame_gap(cfg));
  env.finish_checks();

  records_per_frame(env, 0, count);
  foreach (count[f]) begin
    int entries = entries_of_frame(env, 0, f);
    int stored = count[f] > env.build.match_pts ? env.build.match_pts : count[f];
    bs_tb_log::info($sformatf("frame %0d: %0d records, %0d entries", f, count[f], entries));
    if (count[f] > env.build.match_pts) begin
      over++;
      not_stored += count[f] - env.build.match_pts;
      if (count.exists(f + 1) && count_flag(env, 0, MATCH_FLAG_PREV_CUT, f + 1) !=
          entries_of_frame(env, 0, f + 1))
        bs_tb_log::error($sformatf("entries of frame %0d without PREV_CUT", f + 1));
    end
    if (entries != stored)
      bs_tb_log::error($sformatf("frame %0d: %0d entries, %0d records stored", f, entries, stored));
  end
  if (over == 0) bs_tb_log::error("no frame had more records than MATCH_PTS");
  if (env.last_stats[0] != null && env.last_stats[0].match_not_stored != not_stored)
    bs_tb_log::error($sformatf("STAT_MATCH_NOT_STORED %0d, records past MATCH_PTS %0d",
                               env.last_stats[0].match_not_stored, not_stored));
  env.end_test();
endtask

// A match ring that nobody reads fills: its entries are dropped and counted while the
// records go on unaffected, and reading it again lets entries through
static task automatic test_match_ring_full(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  logic [31:0] status;
  bs_tb_stats stats;
  env.reset_dut();
  cfg = match_cfg(env, 0, 128, 64, 2);
  cfg.match_size = 4;
  cfg.fit_window();
  bs_tb_match_scoreboard::place(cfg);
  env.configure(0, cfg);
  env.configure(1, match_cfg(env, 1, 128, 64, 2));
  env.match.drain[0] = 1'b0;
  env.match.allow_full[0] = 1'b1;
  for (int k = 0; k < 2; k++) send_moving(env, k, "texture", 3300 + k, 2);
  env.wait_cameras();
  wait_frames_done(env, 0, 2, 2_000_000);
  env.wait_cycles(20000);
  env.regs.sread(0, SREG_MATCH_STATUS, status);
  env.regs.bs_stream_stats(0, stats);
  bs_tb_log::info($sformatf("match ring of stream 0: status %h, %0d entries, %0d dropped as full",
                            status, stats.match_entries, stats.match_drop_full));
  if (status[24] != 1'b1 || status[16:0] != 4)
    bs_tb_log::error($sformatf("MATCH_STATUS %h with the ring of 4 never read", status));
  if (stats.match_entries != 4) bs_tb_log::error("the unread match ring did not take 4 entries");
  if (stats.match_drop_full == 0) bs_tb_log::error("no entry dropped to the full match ring");
  if (stats.dropped() != 0) bs_tb_log::error("records dropped while only the match ring was full");
  env.match.drain[0] = 1'b1;
  send_moving(env, 0, "texture", 3300, 1, 2.0, 2);
  env.finish();
endtask

// Dense frames back to back on one engine, all keypoints in one bucket: the engine falls
// behind, so that the first points of frame n + 1 meet their deadlines before the last
// large-scale points of frame n, the records of the two frames interleave in ring order,
// and queries of frame n + 1 wait on the same bucket for the last inserts of frame n
static task automatic test_match_interleave(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  int total = 0;
  env.reset_dut();
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
  end
  cfg = match_cfg(env, 0, 128, 64, 1);
  cfg.max_pts = 250;
  cfg.th_init = 32'h4000;
  cfg.th_min = cfg.th_init;
  cfg.th_max = cfg.th_init;
  cfg.match_shift = 7;
  cfg.match_radius = 32;
  cfg.ring_size = 256;
  cfg.match_size = 256;
  cfg.fit_window();
  bs_tb_match_scoreboard::place(cfg);
  env.configure(0, cfg);
  for (int f = 0; f < 5; f++)
    env.send_frame(0, dotted_frame(env, 128, 64, 3400, 1.0 * real'(f), 6, "mixed"),
                   2 * cfg.line_period);
  env.finish_checks();
  total = interleavings(env, 0);
  bs_tb_log::info($sformatf("MATCH interleave: %0d places where ring order goes back a frame", total));
  if (total == 0) bs_tb_log::error("the frames never interleaved in ring order");
  expect_found(env, 0);
  env.end_test();
endtask

// About 200 keypoints of the previous frame in one bucket with VISIT_MAX 128: every walk
// is capped. Three frames of a moving dotted scene are sent. Twice per frame the memory stops
// taking addresses for 8,000 cycles, so that the finished records of the engines commit
// together when it takes them again and their queries run back to back, which shows
// their cost in the entry timing.
static task automatic test_match_capped(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  int count[int];
  env.reset_dut();
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_DEADLINE] = 1'b1;
  env.mem.aw_ready_pct = 100;
  env.mem.w_ready_pct = 100;
  env.mem.b_lat_max = 4;
  cfg = match_cfg(env, 0, 128, 128, 1);
  cfg.line_period = 1200;
  cfg.max_pts = 240;
  cfg.th_init = 32'h1000;
  cfg.th_min = cfg.th_init;
  cfg.th_max = cfg.th_init;
  cfg.match_shift = 7;
  cfg.match_radius = 128;
  cfg.match_visit = 128;
  cfg.ring_size = 1024;
  cfg.match_size = 1024;
  cfg.fit_window();
  bs_tb_match_scoreboard::place(cfg);
  env.configure(0, cfg);
  for (int f = 0; f < 3; f++)
    env.send_frame(0, dotted_frame(env, 128, 128, 3600, 0.5 * real'(f), 4), 2 * cfg.line_period);
  while (env.cameras[0].frames_started < 2) env.wait_cycles(500);
  while (env.cameras[0].pending > 0) begin
    env.wait_cycles(40 * cfg.line_period);
    env.mem.aw_ready_pct = 0;
    env.wait_cycles(8000);
    env.mem.aw_ready_pct = 100;
  end
  env.finish_checks();

  records_per_frame(env, 0, count);
  foreach (count[f]) begin
    int capped = count_flag(env, 0, MATCH_FLAG_CAPPED, f + 1);
    bs_tb_log::info($sformatf("frame %0d: %0d records, next frame %0d capped walks", f, count[f],
                              capped));
    if (count.exists(f + 1) && count[f] > cfg.match_visit &&
        capped != entries_of_frame(env, 0, f + 1))
      bs_tb_log::error($sformatf("frame %0d had %0d keypoints in one bucket, but only %0d of %0d walks of frame %0d are capped",
                                 f, count[f], capped, entries_of_frame(env, 0, f + 1), f + 1));
  end
  if (count_flag(env, 0, MATCH_FLAG_CAPPED) == 0) bs_tb_log::error("no walk was capped");
  measure_query_cost(env, 0, 8);
  env.end_test();
endtask

// Equal distances: a periodic tile gives many keypoints with the same descriptor, and a
// static scene gives each its twin
static task automatic test_match_ties(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  int ties = 0;
  env.reset_dut();
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_DEADLINE] = 1'b1;
  cfg = match_cfg(env, 0, 128, 64, 1);
  cfg.max_pts = 120;
  cfg.th_init = 32'h1000;
  cfg.th_min = cfg.th_init;
  cfg.th_max = cfg.th_init;
  cfg.match_shift = 5;
  cfg.match_radius = 24;
  cfg.match_ratio = 255;
  env.configure(0, cfg);
  for (int f = 0; f < 3; f++)
    env.send_frame(0, bs_tb_frame::tiled(128, 64, DENSE_TILE, 8, 8, "dense"), frame_gap(cfg));
  env.finish_checks();
  foreach (env.match.written[0][i]) begin
    bs_tb_match_entry entry = env.match.written[0][i];
    if (entry.flag(MATCH_FLAG_FOUND) && entry.second_dist() == entry.best_dist()) begin
      ties++;
      if (entry.flag(MATCH_FLAG_RATIO))
        bs_tb_log::error({"RATIO set with the best and second distances equal: ", entry.sprint()});
    end
  end
  bs_tb_log::info($sformatf("MATCH ties: %0d entries with equal best and second distances", ties));
  if (ties == 0) bs_tb_log::error("no entry had equal best and second distances");
  env.end_test();
endtask

// Keypoints within the radius of every edge, so that walks skip buckets outside the frame
static task automatic test_match_border(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  int near = 0;
  int near_found = 0;
  int reach;
  env.reset_dut();
  cfg = match_cfg(env, 0, 98, 67, 1);
  cfg.match_shift = 5;
  cfg.match_radius = 32;
  cfg.match_sign = 1'b0;
  env.configure(0, cfg);
  for (int f = 0; f < 3; f++)
    env.send_frame(0, bs_tb_frame::border_blobs(98, 67, 1.6 + 0.2 * real'(f % 2)), frame_gap(cfg));
  env.finish_checks();
  reach = 16 * cfg.match_radius;
  foreach (env.match.committed[0][i]) begin
    bs_tb_record record = env.match.committed[0][i].record;
    if (record.x() < reach || record.y() < reach || record.x() >= 98 * 16 - reach ||
        record.y() >= 67 * 16 - reach) begin
      near++;
      foreach (env.match.written[0][j]) begin
        bs_tb_match_entry entry = env.match.written[0][j];
        if (entry.frame_num() == record.frame_num() &&
            entry.record_index() == env.match.committed[0][i].ring_index &&
            entry.flag(MATCH_FLAG_FOUND))
          near_found++;
      end
    end
  end
  bs_tb_log::info($sformatf("MATCH border: %0d records within the radius of an edge, %0d of them matched",
                            near, near_found));
  if (near_found == 0) bs_tb_log::error("no record near an edge was matched");
  env.end_test();
endtask

// New settings between two frames, a width change and then a radius change alone: the
// first frame of each has no previous frame
static task automatic test_match_width_change(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  env.reset_dut();
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_DEADLINE] = 1'b1;
  cfg = match_cfg(env, 0, 128, 64, 1);
  env.configure(0, cfg);
  send_moving(env, 0, "texture", 3700, 2);
  cfg = env.cfg[0].copy();
  cfg.width = 96;
  cfg.line_period = line_period_for(env, 96, 1);
  env.configure(0, cfg);
  send_moving(env, 0, "texture", 3700, 2, 2.0, 2);
  cfg = env.cfg[0].copy();
  cfg.match_radius = 8;
  env.configure(0, cfg);
  send_moving(env, 0, "texture", 3700, 2, 2.0, 4);
  env.finish_checks();
  foreach (env.match.written[0][i]) begin
    bs_tb_match_entry entry = env.match.written[0][i];
    bit first = entry.frame_num() % 2 == 0;
    if (entry.flag(MATCH_FLAG_NO_PREV) != first)
      bs_tb_log::error({"NO_PREV not as the settings give: ", entry.sprint()});
  end
  for (int f = 1; f < 6; f += 2)
    if (count_flag(env, 0, MATCH_FLAG_FOUND, f) == 0)
      bs_tb_log::error($sformatf("frame %0d found no match under settings it shares", f));
  env.end_test();
endtask

// HALT with queries waiting, IDLE, reset of the block alone, then a second run whose
// frame 0 has keypoints only in the left half and frame 1 only in the right half. Run 1
// filled every bucket of region 0, so a head left over from it would show as a candidate.
static task automatic test_match_halt_reset(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  bs_tb_stats stats;
  longint unsigned deadline;
  int waiting;
  bit idle;
  int width = 192;
  env.reset_dut();
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
  end
  cfg = match_cfg(env, 0, width, 64, 1);
  cfg.match_shift = 5;
  cfg.match_radius = 16;
  env.configure(0, cfg);
  for (int f = 0; f < 2; f++)
    env.send_frame(0, dotted_frame(env, width, 64, 3800, 1.0 * real'(f), 6), 2 * cfg.line_period);

  // HALT right behind a commit of frame 1, while more of its points are in the engines
  deadline = env.sys.cycle + 2_000_000;
  forever begin
    int seen = env.match.committed[0].size();
    env.wait_cycles(1);
    if (env.match.committed[0].size() > seen &&
        env.match.committed[0][seen].record.frame_num() == 1 && seen > 40)
      break;
    if (env.sys.cycle > deadline) bs_tb_log::fatal("frame 1 committed no record");
  end
  env.regs.set_halt(1'b1);
  deadline = env.sys.cycle + 200000;
  do begin
    env.wait_cycles(50);
    env.regs.read_idle(idle);
    if (env.sys.cycle > deadline) bs_tb_log::fatal("IDLE never rose under HALT");
  end while (!idle);
  env.wait_cycles(2000);
  env.regs.bs_stream_stats(0, stats);
  waiting = env.match.matching_commits[0] -
      int'(stats.match_entries + stats.match_dropped() + stats.match_not_stored);
  bs_tb_log::info($sformatf("IDLE under HALT with %0d queries waiting, %0d bursts outstanding",
                            waiting, env.mem.outstanding));
  if (waiting <= 0) bs_tb_log::error("no query was waiting when IDLE rose under HALT");
  env.reset_dut(6, 1'b0);
  env.wait_cameras();
  foreach (env.cameras[k]) env.cameras[k].reset_count();
  env.scoreboard.reset();
  env.model.reset();
  env.match.clear();
  foreach (env.frames_expected[k]) env.frames_expected[k] = 0;

  // Second run from the first cycle after reset
  env.configure(0, cfg);
  env.send_frame(0, half_frame(env, width, 64, 3810, 1'b0), frame_gap(cfg));
  env.send_frame(0, half_frame(env, width, 64, 3811, 1'b1), frame_gap(cfg));
  env.send_frame(0, half_frame(env, width, 64, 3811, 1'b1), frame_gap(cfg));
  env.finish_checks();
  foreach (env.match.written[0][i]) begin
    bs_tb_match_entry entry = env.match.written[0][i];
    foreach (env.match.committed[0][j]) begin
      bs_tb_match_record item = env.match.committed[0][j];
      if (item.record.frame_num() == 1 && entry.frame_num() == 1 &&
          item.ring_index == entry.record_index() &&
          item.record.x() > 16 * (width / 2 + cfg.match_radius + 8) && entry.candidates() != 0)
        bs_tb_log::error({"a walk of frame 1 far right of frame 0's keypoints found candidates: ",
                          entry.sprint()});
    end
  end
  if (entries_of_frame(env, 0, 1) == 0) bs_tb_log::error("no entry of frame 1 after the reset");
  env.end_test();
endtask

// The camera stops in mid-frame: the stopped frame's records still get their entries, and
// a later frame ends the cut frame and is matched against it
static task automatic test_match_camera_stop(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  bs_tb_camera_job job;
  bs_tb_stats stats;
  longint unsigned deadline;
  bit idle;
  env.reset_dut();
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_ROW_LOST] = 1'b1;
  cfg = match_cfg(env, 0, 128, 64, 1);
  env.configure(0, cfg);
  send_moving(env, 0, "texture", 3900, 2);

  // The model does not follow a cut frame, so records are compared with it up to here
  wait_frames_done(env, 0, 2, 2_000_000);
  env.wait_cycles(2000);
  env.scoreboard.tlm_checks = 1'b0;
  job = env.make_job(0, bs_tb_frame::generate_frame(env.build_dir, "texture", 128, 64, 3900,
                                                    4.0, 1.0, 1.0));
  job.last_row = 50;
  job.gap_before = frame_gap(cfg);
  env.send(0, job);
  env.frames_expected[0] = -1;
  env.wait_cameras();
  deadline = env.sys.cycle + 400000;
  forever begin
    env.wait_cycles(1000);
    env.regs.bs_stream_stats(0, stats);
    if (env.match.settled(0, stats) && env.mem.quiet()) break;
    if (env.sys.cycle > deadline) begin
      bs_tb_log::error($sformatf("entries of the stopped stream not resolved: %s", stats.sprint()));
      break;
    end
  end
  env.regs.read_idle(idle);
  bs_tb_log::info($sformatf("camera stopped in frame 2: every entry resolved, IDLE %0d, %s", idle,
                            stats.sprint()));
  if (entries_of_frame(env, 0, 2) == 0) bs_tb_log::error("no entry of the stopped frame");

  // The next frame ends the cut one with an ingress error
  send_moving(env, 0, "texture", 3900, 1, 2.0, 3);
  env.finish_checks();
  env.end_test();
endtask

// A window that ends inside the match ring of stream 0, and an error response to an entry
// of stream 1, which halts its output until it is armed again
static task automatic test_match_window_bus(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  logic [31:0] status;
  env.reset_dut();
  env.allow_drop[1][DROP_BUS_ERROR] = 1'b1;
  env.allow_drop[1][DROP_DEADLINE] = 1'b1;
  env.match.allow_window[0] = 1'b1;
  cfg = match_cfg(env, 0, 128, 64, 2);
  cfg.match_size = 16;
  cfg.fit_window();
  bs_tb_match_scoreboard::place(cfg);
  cfg.win_limit = cfg.match_base + 40'(5 * MATCH_BYTES);
  env.configure(0, cfg);
  cfg = match_cfg(env, 1, 128, 64, 2);
  env.configure(1, cfg);
  env.mem.error_from[1] = 64'(cfg.match_base);
  env.mem.inject_errors(1, 6, 1);
  for (int k = 0; k < 2; k++) send_moving(env, k, "texture", 4000 + k, 2);
  env.wait_cameras();
  env.wait_cycles(30000);
  env.regs.sread(1, SREG_RING_STATUS, status);
  if (status[25] != 1'b1) bs_tb_log::error("RING_STATUS does not show the halt by an entry's bus error");
  if (env.irq_monitor.errors_seen[1][ERR_BUS] != 1'b1)
    bs_tb_log::error("no bus error interrupt for the entry");
  if (env.irq_monitor.errors_seen[0][ERR_WINDOW] != 1'b1)
    bs_tb_log::error("no window error interrupt for the entries outside the window");

  // Re-arm lifts the halt
  env.configure(1, env.cfg[1].copy());
  send_moving(env, 1, "texture", 4001, 2, 2.0, 2);
  env.finish_checks();
  if (env.last_stats[0].match_entries != 5)
    bs_tb_log::error($sformatf("stream 0 wrote %0d entries, its window holds 5",
                               env.last_stats[0].match_entries));
  if (env.last_stats[0].match_drop_window == 0) bs_tb_log::error("no entry dropped by the window");
  if (env.last_stats[0].dropped() != 0) bs_tb_log::error("stream 0 dropped records");
  if (env.last_stats[1].match_drop_bus == 0) bs_tb_log::error("no entry dropped by the bus error");
  if (env.match.written[1].size() == 0 || env.match.written[1][$].frame_num() < 2)
    bs_tb_log::error("stream 1 wrote no entry after the re-arm");
  env.end_test();
endtask

// STAT_CLEAR of stream 0 while entries flow: the totals firmware keeps across it still
// match the entries and the model
static task automatic test_match_stat_clear(bs_tb_env env);
  env.reset_dut();
  for (int k = 0; k < 2; k++) env.configure(k, match_cfg(env, k, 128, 64, 2));
  for (int k = 0; k < 2; k++) send_moving(env, k, "texture", 4100 + k, 3);
  wait_frames_done(env, 0, 1, 2_000_000);
  env.wait_cycles(env.cfg[0].line_period * 50);
  env.regs.bs_stream_stats_clear(0);
  bs_tb_log::info($sformatf("stream 0 cleared at cycle %0d with %0d entries written", env.sys.cycle,
                            env.regs.cleared[0].match_entries));
  if (env.regs.cleared[0].match_entries == 0) bs_tb_log::error("no entry written before the clear");
  env.finish_checks();
  env.end_test();
endtask

// Rings of +full runs: some record ring reached full, some entry was dropped to a full
// match ring, and entries still found matches
static function automatic void expect_full_rings(bs_tb_env env);
  int ring_full = 0;
  int drop_full = 0;
  int match_full = 0;
  int found = 0;
  for (int k = 0; k < env.build.num_streams; k++) begin
    if (env.last_stats[k] == null) continue;
    ring_full += env.last_stats[k].ring_full;
    drop_full += env.last_stats[k].drop[DROP_RING_FULL];
    match_full += env.last_stats[k].match_drop_full;
    found += count_flag(env, k, MATCH_FLAG_FOUND);
  end
  bs_tb_log::info($sformatf(
                  "MATCH full rings: %0d ring-full events, %0d points dropped as RING_FULL, %0d entries dropped to a full match ring, %0d entries with a match",
                  ring_full,
                  drop_full,
                  match_full,
                  found
                  ));
  if (ring_full == 0) bs_tb_log::error("no record ring became full");
  if (match_full == 0) bs_tb_log::error("no entry was dropped to a full match ring");
  if (found == 0) bs_tb_log::error("no entry found a match");
endfunction

// Frames of the smallest legal size, line period and blanking from reset on, upright, so
// that the first records of the frames that take regions 1 and 2 come as early as the
// ingress contract lets them. Each must come after the latest time at which its region's
// heads are clear, and at least 2,828 cycles after its frame's first line (Matcher, Load
// contract). The camera adds a cycle or two to every line.
static task automatic test_match_reset_fast(bs_tb_env env);
  int region_free[3] = '{2049, 4257, 6563};
  bs_tb_stream_cfg cfg;
  bs_tb_camera_job jobs[4];
  longint unsigned reset_end;
  longint unsigned first_commit[int];
  int region = 0;
  env.reset_dut();
  reset_end = env.sys.cycle;
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
  end
  cfg = match_cfg(env, 0, 64, 32, 1);
  cfg.line_period = 64;
  cfg.upright = 1'b1;
  env.configure(0, cfg);
  foreach (jobs[f]) begin
    jobs[f] = env.make_job(0, dotted_frame(env, 64, 32, 3900, 1.0 * real'(f), 6));
    jobs[f].gap_before = (f == 0) ? 0 : cfg.line_period;
    env.send(0, jobs[f]);
  end
  env.finish_checks();

  foreach (env.match.committed[0][i]) begin
    int frame = env.match.committed[0][i].record.frame_num();
    if (!first_commit.exists(frame)) first_commit[frame] = env.match.committed[0][i].cycle;
  end
  foreach (first_commit[frame]) begin
    longint unsigned start = jobs[frame].first_line_cycle;
    bs_tb_log::info($sformatf(
                    "frame %0d starts %0d cycles after reset, first commit %0d after reset, %0d after its start",
                    frame,
                    start - reset_end,
                    first_commit[frame] - reset_end,
                    first_commit[frame] - start
                    ));
    if (first_commit[frame] - start < 2828)
      bs_tb_log::error($sformatf("frame %0d committed a record %0d cycles after its start", frame,
                                 first_commit[frame] - start));
    if (region < 3 && first_commit[frame] - reset_end <= longint'(region_free[region]))
      bs_tb_log::error($sformatf("frame %0d committed before region %0d can be clear", frame,
                                 region));
    region++;
  end
  if (first_commit.size() < 3) bs_tb_log::error("fewer than three frames committed records");
  env.end_test();
endtask

// Two matching streams of the layout build with frames in flight, HALT until IDLE, then
// rst_n low for exactly one cycle. Checker history taken in the reset cycle must not
// reach past it, and the frames after the reset run as after any other reset.
static task automatic test_match_reset_one_cycle(bs_tb_env env);
  longint unsigned deadline;
  bit idle;
  env.reset_dut();
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
  end
  for (int k = 0; k < 2; k++) env.configure(k, match_cfg(env, k, 128, 64, 2));
  for (int k = 0; k < 2; k++) send_moving(env, k, "texture", 4300 + k, 3);

  // HALT once frame 1 is being matched on both streams
  deadline = env.sys.cycle + 2_000_000;
  while (entries_of_frame(env, 0, 1) == 0 || entries_of_frame(env, 1, 1) == 0) begin
    env.wait_cycles(100);
    if (env.sys.cycle > deadline) bs_tb_log::fatal("no entry of frame 1 on both streams");
  end
  env.regs.set_halt(1'b1);
  deadline = env.sys.cycle + 200000;
  do begin
    env.wait_cycles(50);
    env.regs.read_idle(idle);
    if (env.sys.cycle > deadline) bs_tb_log::fatal("IDLE never rose under HALT");
  end while (!idle);
  if (env.mem.outstanding != 0) bs_tb_log::error("IDLE with bursts outstanding");
  if (env.cameras[0].pending == 0 && !env.cameras[0].busy)
    bs_tb_log::error("stream 0 has no frame in flight at the reset");
  env.reset_dut(1, 1'b0);
  bs_tb_log::info($sformatf("one-cycle reset ended at cycle %0d", env.sys.cycle));
  env.wait_cameras();
  foreach (env.cameras[k]) env.cameras[k].reset_count();
  env.scoreboard.reset();
  env.model.reset();
  env.match.clear();
  foreach (env.frames_expected[k]) env.frames_expected[k] = 0;

  // Second run on the same settings
  expect_reg(env, REG_CTRL, 32'h0, "CTRL after reset");
  for (int k = 0; k < 2; k++) env.configure(k, match_cfg(env, k, 128, 64, 2));
  for (int k = 0; k < 2; k++) send_moving(env, k, "texture", 4310 + k, 3);
  env.finish_checks();
  for (int k = 0; k < 2; k++) begin
    expect_found(env, k);
    if (count_flag(env, k, MATCH_FLAG_NO_PREV, 0) != entries_of_frame(env, k, 0))
      bs_tb_log::error($sformatf("stream %0d: an entry of the first frame after reset without NO_PREV", k));
  end
  env.end_test();
endtask

// A reset of exactly one cycle in mid-traffic, with the interconnect reset alongside, while
// every stream is matching and bursts are outstanding. A B latency of 100 to 300 cycles
// keeps bursts outstanding while records flow.
static task automatic test_reset_one_cycle(bs_tb_env env);
  longint unsigned deadline;
  int streams = env.build.num_streams;
  env.reset_dut();
  env.mem.b_lat_min = 100;
  env.mem.b_lat_max = 300;
  for (int k = 0; k < streams; k++) env.configure(k, match_cfg(env, k, 128, 64, streams));
  for (int k = 0; k < streams; k++) send_moving(env, k, "texture", 4400 + k, 3);

  // Reset once frame 1 is being matched
  deadline = env.sys.cycle + 2_000_000;
  while (entries_of_frame(env, 0, 1) == 0) begin
    env.wait_cycles(50);
    if (env.sys.cycle > deadline) bs_tb_log::fatal("no entry of frame 1");
  end
  env.reset_dut(1, 1'b1);
  bs_tb_log::info($sformatf("one-cycle reset ended at cycle %0d, %0d bursts were outstanding",
                            env.sys.cycle, env.reset_outstanding));
  if (env.reset_outstanding == 0) bs_tb_log::error("no burst outstanding at the reset");
  env.wait_cameras();
  foreach (env.cameras[k]) env.cameras[k].reset_count();
  env.scoreboard.reset();
  env.model.reset();
  env.match.clear();
  foreach (env.frames_expected[k]) env.frames_expected[k] = 0;

  // Traffic again on every stream
  for (int k = 0; k < streams; k++) env.configure(k, match_cfg(env, k, 128, 64, streams));
  for (int k = 0; k < streams; k++) send_moving(env, k, "texture", 4410 + k, 3);
  env.finish_checks();
  for (int k = 0; k < streams; k++) expect_found(env, k);
  env.end_test();
endtask

// Random runs with matching on: stream settings, match settings, AXI backpressure, small
// record and match rings read at random intervals, re-arms at frame boundaries and a reset
// in mid-frame with +reset. With +full the rings hold 2 to 4 records or entries and are
// read every 10,000 to 30,000 cycles, and each stream keeps its scene and, three times in
// four, its settings, so that the rings fill while the frames still match. A frame then
// admits at most twice the ring size, because a record's ring index counts modulo twice
// the ring size and the scoreboards know a record of a frame by that index.
static task automatic test_match_random(bs_tb_env env);
  int frames = 4;
  bit with_reset = $test$plusargs("reset");
  bit full = $test$plusargs("full");
  string kinds[4] = '{"blobs", "mixed", "texture", "grating"};
  env.reset_dut();
  env.mem.aw_ready_pct = 40 + $urandom_range(60);
  env.mem.w_ready_pct = 40 + $urandom_range(60);
  env.mem.b_lat_min = $urandom_range(20, 1);
  env.mem.b_lat_max = $urandom_range(300, env.mem.b_lat_min);
  env.ring_monitor.interval = $urandom_range(2000, 100);
  env.match.interval = $urandom_range(3000, 200);
  if (full) begin
    env.ring_monitor.interval = $urandom_range(30000, 10000);
    env.match.interval = $urandom_range(30000, 10000);
  end
  bs_tb_log::info($sformatf(
                  "AXI awready %0d%% wready %0d%% latency %0d..%0d, ring reads every %0d cycles, match rings every %0d",
                  env.mem.aw_ready_pct,
                  env.mem.w_ready_pct,
                  env.mem.b_lat_min,
                  env.mem.b_lat_max,
                  env.ring_monitor.interval,
                  env.match.interval
                  ));
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
    env.match.allow_full[k] = 1'b1;
  end
  void'($value$plusargs("frames=%d", frames));
  for (int f = 0; f < frames; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      int change = (f == 0) ? 0 :
          (full ? ($urandom_range(3) == 0 ? $urandom_range(2) : 3) : $urandom_range(5));
      bs_tb_stream_cfg cfg = null;
      if (change <= 1) begin
        cfg = new(k);
        cfg.max_width = env.build.max_width < 192 ? env.build.max_width : 192;
        cfg.period_factor = 2 * env.build.num_streams / env.build.det_lanes + 1;
        if (!cfg.randomize()) bs_tb_log::fatal("randomize() failed");
        if (full) begin
          cfg.ring_size = $urandom_range(4, 2);
          cfg.ring_thresh = $urandom_range(cfg.ring_size, 1);
          cfg.max_pts = 2 * cfg.ring_size;
          if (cfg.min_pts > cfg.max_pts) cfg.min_pts = cfg.max_pts;
        end
        cfg.width = cfg.width & ~1;
        cfg.enable = 1'b1;
        if (!env.build.orient_en) cfg.upright = 1'b1;
        if (cfg.line_period < line_period_for(env, cfg.width, env.build.num_streams))
          cfg.line_period = line_period_for(env, cfg.width, env.build.num_streams);
        cfg.place(k, $urandom_range(3));
        cfg.fit_window();
      end else if (change == 2) begin
        cfg = env.cfg[k].copy();
      end
      if (cfg != null) begin
        cfg.match_en = 1'b1;
        cfg.match_sign = $urandom_range(1);
        cfg.match_shift = $urandom_range(7, 5);
        cfg.match_radius = $urandom_range(1 << cfg.match_shift, 1);
        cfg.match_visit = $urandom_range(3) == 0 ? 128 : $urandom_range(128, 1);
        cfg.match_ratio = $urandom_range(255);
        if (full) cfg.match_size = $urandom_range(4, 2);
        else cfg.match_size = $urandom_range(3) == 0 ? $urandom_range(8, 2) : $urandom_range(256, 16);
        cfg.fit_window();
        bs_tb_match_scoreboard::place(cfg);
        bs_tb_log::info($sformatf("frame %0d stream %0d: %s, match sign %0d k %0d R %0d visits %0d ratio %0d ring %0d",
                                  f, k, cfg.sprint(), cfg.match_sign, cfg.match_shift,
                                  cfg.match_radius, cfg.match_visit, cfg.match_ratio,
                                  cfg.match_size));
        env.configure(k, cfg);
      end
      send_moving(env, k, kinds[full ? k : (k + f) % 4], 4200 + 10 * k, 1, 1.5, f);
    end
    if (with_reset && f == frames / 2) begin
      env.wait_cycles($urandom_range(60000, 5000));
      bs_tb_log::info("random reset with the interconnect");
      env.reset_dut(4, 1'b1);
      env.wait_cameras();
      foreach (env.cameras[k]) env.cameras[k].reset_count();
      env.scoreboard.reset();
      env.model.reset();
      env.match.clear();
      foreach (env.frames_expected[k]) env.frames_expected[k] = 0;
      f = -1;
      frames = frames - frames / 2 - 1;
      with_reset = 1'b0;
    end
  end
  env.finish_checks();
  if (full) expect_full_rings(env);
  env.end_test();
endtask

// Records and entries of a stream as the block left them in memory, in ring order and in
// the line formats of match_float.py. Both rings are sized never to wrap in the test, and
// what memory holds must be what the scoreboards saw acknowledged.
static function automatic void dump_match_rings(bs_tb_env env, int stream, int records_fd,
                                                int entries_fd);
  bs_tb_stream_cfg cfg = env.cfg[stream];
  int records = env.match.committed[stream].size();
  int entries = env.match.written[stream].size();
  int differ = 0;
  if (records > int'(cfg.ring_size) || entries > int'(cfg.match_size)) begin
    bs_tb_log::error($sformatf("stream %0d wrote %0d records and %0d entries, rings of %0d and %0d",
                               stream, records, entries, cfg.ring_size, cfg.match_size));
    return;
  end

  for (int i = 0; i < records; i++) begin
    bs_tb_match_record item = env.match.committed[stream][i];
    string line = "";
    for (int b = 0; b < REC_BYTES; b++) begin
      byte unsigned value = env.mem.read_byte(cfg.slot_addr(i) + 64'(b));
      if (value != item.record.bytes[b]) differ++;
      line = {line, $sformatf("%02x", value)};
    end
    if (item.ring_index != i) differ++;
    $fdisplay(records_fd, "%0d %0d %s", stream, i, line);
  end

  for (int i = 0; i < entries; i++) begin
    bs_tb_match_entry entry = env.match.written[stream][i];
    longint unsigned addr = 64'(cfg.match_base) + 64'(i * MATCH_BYTES);
    string line = "";
    for (int b = 0; b < MATCH_BYTES; b++) begin
      byte unsigned value = env.mem.read_byte(addr + 64'(b));
      if (value != entry.bytes[b] || entry.addr != addr) differ++;
      line = {line, $sformatf("%02x", value)};
    end
    $fdisplay(entries_fd, "%0d %s", stream, line);
  end
  if (differ != 0)
    bs_tb_log::error($sformatf("stream %0d: memory differs from the acknowledged records and entries in %0d places",
                               stream, differ));
  bs_tb_log::info($sformatf("stream %0d: %0d records and %0d entries read back from memory", stream,
                            records, entries));
endfunction

// Homography sequences of gen_sequence.py on every stream, each with its own kind, seed
// and motion, matched by the block with R 32, buckets of 32 pixels, VISIT_MAX 128, SIGN and
// RATIO 164. match_float.py then judges the block's own entries: int8 best against the
// exact int16 best, and precision and recall against the homography beside a float
// matcher. +kinds rotates the kinds over the streams for a second run, and +upright is a
// mask of upright streams, which turn by at most a degree a frame.
static task automatic test_match_sequence(bs_tb_env env);
  string kinds[4] = '{"texture", "mixed", "blobs", "texture"};
  // Thresholds that give about 260 records a frame of texture or mixed kind, so that the
  // four streams use about two thirds of the pool
  logic [31:0] thresholds[string];
  real rotate[4] = '{3.0, 4.0, 2.0, 1.0};
  real scale[4] = '{0.03, 0.05, 0.03, 0.02};
  real shift[4] = '{4.0, 3.0, 4.0, 6.0};
  int width = 320;
  int height = 240;
  int frames = 4;
  int first_kind = 0;
  int upright = 0;
  int min_queries = 1000;
  int ring = 2048;
  int manifest_fd;
  int records_fd;
  int entries_fd;
  int status;
  string dir;
  string command;
  thresholds["texture"] = 32'h8_0000;
  thresholds["mixed"] = 32'h10_0000;
  thresholds["blobs"] = 32'h2_0000;
  void'($value$plusargs("width=%d", width));
  void'($value$plusargs("height=%d", height));
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("kinds=%d", first_kind));
  void'($value$plusargs("upright=%d", upright));
  void'($value$plusargs("min_queries=%d", min_queries));
  if (width > env.build.max_width) width = env.build.max_width;
  dir = $sformatf("%s_%0d", env.base, env.seed);
  env.reset_dut();
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_DEADLINE] = 1'b1;

  // Sequences and settings
  for (int k = 0; k < env.build.num_streams; k++) begin
    string kind = kinds[(k + first_kind) % 4];
    real turn = upright[k] ? 1.0 : rotate[k];
    bs_tb_stream_cfg cfg = std_cfg(env, k, width, height, env.build.num_streams);
    command = $sformatf(
        {
          "python3 dv/model/gen_sequence.py --kind %s --width %0d --height %0d --frames %0d",
          " --seed %0d --rotate %f --scale %f --shift %f --noise 1.5 --stream %0d --out %s/s%0d"
        },
        kind,
        width,
        height,
        frames,
        10 * env.seed + k,
        turn,
        scale[k],
        shift[k],
        k,
        dir,
        k
    );
    $fflush();
    status = $system(command);
    if (status != 0)
      bs_tb_log::fatal($sformatf("sequence generator failed (%0d): %s", status, command));
    cfg.upright = upright[k];
    cfg.max_pts = 4000;
    cfg.th_init = thresholds[kind];
    cfg.th_min = cfg.th_init;
    cfg.th_max = cfg.th_init;
    cfg.ring_size = ring;
    cfg.fit_window();
    cfg.match_en = 1'b1;
    cfg.match_sign = 1'b1;
    cfg.match_shift = 5;
    cfg.match_radius = 32;
    cfg.match_visit = 128;
    cfg.match_ratio = 164;
    cfg.match_size = ring;
    bs_tb_match_scoreboard::place(cfg);
    bs_tb_log::info($sformatf("stream %0d: %s sequence, seed %0d, turn %0.1f degrees, scale %0.2f, shift %0.1f px, %s",
                              k, kind, 10 * env.seed + k, turn, scale[k], shift[k],
                              cfg.sprint()));
    env.configure(k, cfg);
  end

  // Frames are numbered from 0 after the reset, so frame f of a sequence is frame f
  manifest_fd = $fopen({dir, "/manifest.txt"}, "w");
  if (manifest_fd == 0) bs_tb_log::fatal({"cannot write into ", dir});
  for (int f = 0; f < frames; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      string path = $sformatf("%s/s%0d/frame%0d", dir, k, f);
      bs_tb_frame frame = bs_tb_frame::load(path, width, height, kinds[(k + first_kind) % 4]);
      $fdisplay(manifest_fd, "%0d %0d %s", k, f, path);
      env.send_frame(k, frame, frame_gap(env.cfg[k]));
    end
  end
  $fclose(manifest_fd);
  env.finish_checks();

  // The block's rings, then the targets on its own entries
  records_fd = $fopen({dir, "/records.txt"}, "w");
  entries_fd = $fopen({dir, "/entries.txt"}, "w");
  if (records_fd == 0 || entries_fd == 0) bs_tb_log::fatal({"cannot write into ", dir});
  for (int k = 0; k < env.build.num_streams; k++)
    dump_match_rings(env, k, records_fd, entries_fd);
  $fclose(records_fd);
  $fclose(entries_fd);
  command = $sformatf(
      {
        "python3 dv/model/match_float.py --records %s/records.txt --entries %s/entries.txt",
        " --manifest %s/manifest.txt --radius 32 --bucket-shift 5 --visit-max 128 --sign 1",
        " --ratio 164 --match-pts %0d --min-queries %0d"
      },
      dir,
      dir,
      dir,
      env.build.match_pts,
      min_queries
  );
  bs_tb_log::info(command);
  $fflush();
  status = $system(command);
  if (status != 0)
    bs_tb_log::error($sformatf("matching accuracy targets not met (match_float.py %0d)", status));
  env.end_test();
endtask
