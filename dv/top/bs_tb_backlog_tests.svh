// Matching streams whose records back up in the writer behind a long write stall

// Blobs of alternating sign, spread evenly from left to right and placed in turn on the
// rows top and bottom, moved right by shift pixels. A faint texture under them makes their
// descriptors differ.
static function automatic bs_tb_frame spots_frame(bs_tb_env env, int width, int height, int count,
                                                  real shift, int seed, real sigma, real contrast,
                                                  real top, real bottom, real left, real right);
  bs_tb_frame texture = bs_tb_frame::generate_frame(env.build_dir, "texture", width, height, seed);
  bs_tb_frame frame = new(width, height, "spots");
  foreach (frame.level[i]) frame.level[i] = 100.0 + contrast * (real'(texture.pix[i]) - 100.0);
  for (int i = 0; i < count; i++) begin
    real x = (count == 1) ? (left + right) / 2.0 :
        left + (right - left) * real'(i) / real'(count - 1);
    frame.add_blob(x + shift, (i % 2 == 0) ? top : bottom, sigma, (i % 2 == 0) ? 90.0 : -70.0);
  end
  frame.finish();
  return frame;
endfunction

// Settings of the backlog runs: upright 64 x 32 frames, record and match rings of 512,
// R 32, buckets of 32 pixels and VISIT_MAX 32
static function automatic bs_tb_stream_cfg backlog_cfg(bs_tb_env env, int stream, int line_period);
  bs_tb_stream_cfg cfg = match_cfg(env, stream, 64, 32, 1);
  cfg.upright = 1'b1;
  cfg.line_period = line_period;
  cfg.max_pts = 16;
  cfg.ring_size = 512;
  cfg.fit_window();
  cfg.match_size = 512;
  cfg.match_shift = 5;
  cfg.match_radius = 32;
  cfg.match_visit = 32;
  bs_tb_match_scoreboard::place(cfg);
  env.allow_drop[stream][DROP_DEADLINE] = 1'b1;
  env.allow_drop[stream][DROP_STALE] = 1'b1;
  return cfg;
endfunction

// Up to three strong blobs on the middle row give about one point each. More go on two
// rows, where eight give six to eight points.
static function automatic bs_tb_frame backlog_frame(bs_tb_env env, int blobs, int frame, int seed);
  real shift = 0.5 * real'(frame);
  if (blobs <= 3)
    return spots_frame(env, 64, 32, blobs, shift, seed, 2.6, 0.15, 16.0, 16.0, 16.0, 48.0);
  return spots_frame(env, 64, 32, blobs, shift, seed, 2.4, 0.15, 12.5, 19.5, 12.0, 52.0);
endfunction

static task automatic send_backlog_frames(bs_tb_env env, int stream, int blobs[$], int seed);
  foreach (blobs[f])
    env.send_frame(stream, backlog_frame(env, blobs[f], f, seed), 2 * env.cfg[stream].line_period);
endtask

// Write stall of cycles from offset cycles after the camera of stream has sent after_frames
// frames. Holding AW and W fills the record slots, holding B fills the eight outstanding
// bursts first.
static task automatic backlog_stall(bs_tb_env env, int stream, int after_frames, int offset,
                                    int cycles, bit hold_b, bit hold_aw_w,
                                    output longint unsigned released);
  bs_tb_camera_job job;
  longint unsigned start;
  string where;
  longint unsigned deadline =
      env.sys.cycle + 64'(4 * (after_frames + 1) * 34 * env.cfg[stream].line_period);
  while (env.cameras[stream].history.size() < after_frames) begin
    env.wait_cycles(1);
    if (env.sys.cycle > deadline)
      bs_tb_log::fatal($sformatf("stream %0d never sent frame %0d", stream, after_frames - 1));
  end
  env.wait_cycles(offset);
  start = env.sys.cycle;
  env.mem.stall(cycles, hold_aw_w, hold_aw_w, hold_b);
  env.wait_cycles(cycles);
  released = env.sys.cycle;
  job = env.cameras[stream].current;
  if (env.cameras[stream].busy && env.cameras[stream].sof_sent)
    where = $sformatf("%0d cycles after the first line of frame %0d",
                      released - job.first_line_cycle, job.frame_index);
  else where = $sformatf("after frame %0d", env.cameras[stream].history.size() - 1);
  bs_tb_log::info($sformatf("STALL of%s%s from cycle %0d to %0d, %0d cycles, released %s",
                            hold_aw_w ? " awready wready" : "", hold_b ? " bvalid" : "", start,
                            released, released - start, where));
endtask

// Frames of a stream whose records were all sent before the release and committed in the
// 1,000 cycles after it, so that the stall held them
static function automatic int frames_held(bs_tb_env env, int stream, longint unsigned released);
  bit held[int];
  foreach (env.match.committed[stream][i]) begin
    bs_tb_match_record item = env.match.committed[stream][i];
    int number = item.record.frame_num();
    if (item.cycle < released || item.cycle > released + 1000) continue;
    if (number < env.cameras[stream].history.size() &&
        env.cameras[stream].history[number].eof_cycle < released)
      held[number] = 1'b1;
  end
  return held.size();
endfunction

// Every committed record within MATCH_PTS has its entry: the records not stored are the
// model's, which with none_expected must be none, and no entry carries PREV_CUT. The
// stream's records must have waited min_wait cycles at least once for a pending place
// outside the write stall.
static function automatic void check_backlog(bs_tb_env env, int stream, int min_held,
                                             longint unsigned released, bit none_expected,
                                             int min_wait);
  int flagged[5];
  int held = frames_held(env, stream, released);
  bs_tb_stats stats = env.last_stats[stream];
  int records[int];
  string summary = "";
  bs_tb_match_entry model_entries[$];
  int not_stored = -1;
  void'(env.match.predict(stream, model_entries, not_stored));
  foreach (flagged[f]) flagged[f] = count_flag(env, stream, f);
  records_per_frame(env, stream, records);
  foreach (records[f])
    summary = {summary, $sformatf(" %0d:%0d/%0d", f, records[f],
                                  entries_of_frame(env, stream, f))};
  bs_tb_log::info($sformatf("BACKLOG stream %0d records/entries by frame:%s", stream, summary));
  bs_tb_log::info($sformatf(
                  "BACKLOG stream %0d: records of %0d frames held, %0d entries written for %0d records, %0d not stored (model %0d), flags found %0d ratio %0d no-prev %0d prev-cut %0d capped %0d",
                  stream,
                  held,
                  env.match.written[stream].size(),
                  env.match.matching_commits[stream],
                  stats == null ? -1 : int'(stats.match_not_stored),
                  not_stored,
                  flagged[MATCH_FLAG_FOUND],
                  flagged[MATCH_FLAG_RATIO],
                  flagged[MATCH_FLAG_NO_PREV],
                  flagged[MATCH_FLAG_PREV_CUT],
                  flagged[MATCH_FLAG_CAPPED]
                  ));
  bs_tb_log::info($sformatf("BACKLOG stream %0d: %s", stream, tap_watch.sprint(stream)));
  if (tap_watch.longest[stream] < 64'(min_wait))
    bs_tb_log::error($sformatf(
                     "stream %0d: the longest wait for room was %0d cycles, %0d needed",
                     stream,
                     tap_watch.longest[stream],
                     min_wait
                     ));
  if (held < min_held)
    bs_tb_log::error($sformatf("stream %0d: the stall held the records of %0d frames, %0d needed",
                               stream, held, min_held));
  if (stats == null) bs_tb_log::error($sformatf("stream %0d statistics never read", stream));
  else if (int'(stats.match_not_stored) != not_stored)
    bs_tb_log::error($sformatf("stream %0d: %0d committed records not stored, the model %0d",
                               stream, stats.match_not_stored, not_stored));
  if (none_expected && not_stored != 0)
    bs_tb_log::error($sformatf("stream %0d: the model stores all but %0d records of this stimulus",
                               stream, not_stored));
  if (flagged[MATCH_FLAG_PREV_CUT] != 0)
    bs_tb_log::error($sformatf("stream %0d: %0d entries with PREV_CUT", stream,
                               flagged[MATCH_FLAG_PREV_CUT]));
  if (env.match.written[stream].size() + not_stored != env.match.matching_commits[stream])
    bs_tb_log::error($sformatf("stream %0d: %0d entries written for %0d records committed",
                               stream, env.match.written[stream].size(),
                               env.match.matching_commits[stream]));
endfunction

// The report's run: one stream at a line period of 66 cycles, frames 0 to 7 with two points
// and 8 to 13 of a dot texture, AW and W held from the end of frame 0 on, so that the
// record slots fill with the records of six frames. The first three take the stream's
// regions at the release, and the later ones wait for the regions to be cleared one after
// the other. The camera here takes 2,257 cycles a frame, and a stall of 18,200 cycles,
// released early in frame 9, gives the report's pattern: frame 6 loses its points to the
// stall, frame 7 keeps two records, and frame 8 is matched against frame 7. The texture
// gives five to sixteen records a frame after the stall, enough to take the 16 pending
// places while frames 3 to 5 wait, so the writer must hold records for 500 cycles at least
// once.
static task automatic test_match_stall_backlog(bs_tb_env env);
  int stall_cycles = 18_200;
  longint unsigned released;
  bs_tb_match_entry model_entries[$];
  int not_stored;
  void'($value$plusargs("stall_cycles=%d", stall_cycles));
  env.reset_dut();
  env.configure(0, backlog_cfg(env, 0, 66));
  for (int f = 0; f < 8; f++) env.send_frame(0, backlog_frame(env, 2, f, 5102), 132);
  for (int f = 8; f < 14; f++) env.send_frame(0, bs_tb_frame::dot_texture(64, 32), 132);
  backlog_stall(env, 0, 1, 0, stall_cycles, 1'b0, 1'b1, released);
  env.finish_checks();
  check_backlog(env, 0, 4, released, 1'b1, 500);

  // Entries of frame 8, the report's frame, beside the model's
  if (env.match.predict(0, model_entries, not_stored)) begin
    foreach (model_entries[i]) begin
      string seen = "none";
      if (model_entries[i].frame_num() != 8) continue;
      foreach (env.match.written[0][j])
        if (env.match.written[0][j].record_index() == model_entries[i].record_index())
          seen = env.match.written[0][j].sprint();
      bs_tb_log::info({"BACKLOG frame 8 model   ", model_entries[i].sprint()});
      bs_tb_log::info({"BACKLOG frame 8 written ", seen});
    end
  end
  env.end_test();
endtask

// The report's kind of run with random point counts, line period, stall start and length,
// memory timing, and a stall of AW and W, of B alone, or of all three
static task automatic test_match_stall_backlog_random(bs_tb_env env);
  int blobs[$];
  int line_period = $urandom_range(80, 64);
  int frame_cycles = 34 * line_period;
  int light = $urandom_range(9, 6);
  int mode = $urandom_range(2);
  int after = $urandom_range(2, 1);
  int offset = $urandom_range(frame_cycles / 2);
  int stall_cycles = $urandom_range(9 * frame_cycles, 6 * frame_cycles);
  longint unsigned released;
  env.reset_dut();
  env.mem.aw_ready_pct = $urandom_range(100, 60);
  env.mem.w_ready_pct = $urandom_range(100, 60);
  env.mem.b_lat_max = $urandom_range(64, 1);
  env.configure(0, backlog_cfg(env, 0, line_period));
  for (int f = 0; f < light; f++) blobs.push_back($urandom_range(3, 1));
  for (int f = 0; f < 6; f++) blobs.push_back($urandom_range(10, 6));
  bs_tb_log::info($sformatf(
                  "BACKLOG line period %0d, %0d light frames, awready %0d%% wready %0d%% latency 1..%0d, stall mode %0d",
                  line_period,
                  light,
                  env.mem.aw_ready_pct,
                  env.mem.w_ready_pct,
                  env.mem.b_lat_max,
                  mode
                  ));
  send_backlog_frames(env, 0, blobs, 5200 + env.seed);
  backlog_stall(env, 0, after, offset, stall_cycles, mode != 0, mode != 1, released);
  env.finish_checks();
  check_backlog(env, 0, 0, released, 1'b0, 100);
  env.end_test();
endtask

// Returns once a record of stream has waited wait_cycles for a pending place of the
// matcher outside a write stall, or at the timeout with waited clear
static task automatic wait_for_room_wait(bs_tb_env env, int stream, int wait_cycles,
                                         longint unsigned timeout, output bit waited);
  longint unsigned deadline = env.sys.cycle + timeout;
  waited = 1'b0;
  while (env.sys.cycle < deadline) begin
    env.wait_cycles(1);
    if (tap_watch.wait_from[stream] != 0 &&
        env.sys.cycle - tap_watch.wait_from[stream] >= 64'(wait_cycles)) begin
      bs_tb_log::info($sformatf(
                      "BACKLOG stream %0d: %0d records waiting for room since cycle %0d",
                      stream,
                      tap_watch.unissued(stream),
                      tap_watch.wait_from[stream]
                      ));
      waited = 1'b1;
      return;
    end
  end
endtask

// Twelve frames of one point, held by a stall of AW and W from the end of frame 0 to early
// in frame 12, so that the twelve record slots take one record of each. After the release
// frames 0 to 2 take the stream's regions and frames 3 to 11 wait for them one clear at a
// time, while frames 12 on, of a dot texture, bring many points. Their records take the
// remaining pending places and then wait in the writer. A wait of 500 cycles shows a frame
// waiting for its region, because the insert stage takes a record every nine cycles, so
// the 16 places of frames that hold their regions free within 150 cycles. CTRL.HALT is
// then set. The writer must drop every record without room as RING_FULL, and STATUS.IDLE
// must read 1 within 6,000 cycles: the engines finish at most four points each, and the
// writer, the outstanding bursts and the one running query take a few hundred cycles
// more. Nothing starts on AW or W after that. HALT is cleared 2,000 cycles later and the
// later frames are matched as usual.
static task automatic test_match_stall_backlog_halt(bs_tb_env env);
  int bound = 6000;
  int pick_bound = 200;
  int frame_cycles = 34 * 66 + 13;
  longint unsigned released;
  longint unsigned halted;
  longint unsigned idle_cycle = 0;
  int waiting;
  int released_before;
  int written_before;
  int dropped;
  int dropped_total;
  bit waited;
  bit idle;
  env.reset_dut();
  env.mem.aw_ready_pct = 100;
  env.mem.w_ready_pct = 100;
  env.allow_drop[0][DROP_RING_FULL] = 1'b1;
  env.configure(0, backlog_cfg(env, 0, 66));
  for (int f = 0; f < 12; f++) env.send_frame(0, lone_blob_frame(64, 32, f), 132);
  for (int f = 12; f < 20; f++) env.send_frame(0, bs_tb_frame::dot_texture(64, 32), 132);
  fork
    watch_halted_axi(env);
  join_none
  backlog_stall(env, 0, 1, 0, 11 * frame_cycles + 300, 1'b0, 1'b1, released);

  wait_for_room_wait(env, 0, 500, 64'(6 * frame_cycles), waited);
  if (!waited) bs_tb_log::error("no record of stream 0 waited 500 cycles for room after the stall");
  waiting = tap_watch.waiting(0) ? tap_watch.unissued(0) : 0;
  released_before = tap_watch.released[0];
  written_before = tap_watch.written[0];
  env.regs.set_halt(1'b1);
  halted = env.sys.cycle;
  tap_watch.clear_waits();
  do begin
    env.regs.read_idle(idle);
    if (idle) idle_cycle = env.sys.cycle;
    else if (env.sys.cycle > halted + 200_000) bs_tb_log::fatal("IDLE never rose under HALT");
  end while (!idle);
  halted_idle_cycle = idle_cycle;
  halted_idle = 1'b1;
  dropped = (tap_watch.released[0] - released_before) - (tap_watch.written[0] - written_before);
  bs_tb_log::info($sformatf(
                  "BACKLOG HALT at cycle %0d with %0d records waiting for room, IDLE read 1 %0d cycles later, %0d records dropped, %0d bursts outstanding",
                  halted,
                  waiting,
                  idle_cycle - halted,
                  dropped,
                  env.mem.outstanding
                  ));
  if (idle_cycle - halted > bound)
    bs_tb_log::error($sformatf("IDLE read 1 %0d cycles after HALT, bound %0d",
                               idle_cycle - halted, bound));
  if (dropped == 0) bs_tb_log::error("no record of stream 0 was dropped under HALT");

  while (env.sys.cycle < idle_cycle + 2000) begin
    env.regs.read_idle(idle);
    if (!idle) begin
      bs_tb_log::error($sformatf("IDLE read 0 at cycle %0d under HALT, after 1 at cycle %0d",
                                 env.sys.cycle, idle_cycle));
      break;
    end
    env.wait_cycles(100);
  end

  // Under HALT a record without room is picked at its stream's turn and dropped. The stream
  // gets a pick every eight cycles, so the twelve record slots clear in about 100 cycles.
  if (tap_watch.longest[0] > 64'(pick_bound))
    bs_tb_log::error($sformatf(
                     "a record of stream 0 waited %0d cycles for room under HALT from cycle %0d, bound %0d",
                     tap_watch.longest[0],
                     tap_watch.longest_from[0],
                     pick_bound
                     ));
  halted_idle = 1'b0;
  env.regs.set_halt(1'b0);

  // Every complete record given back without its last beat on W was dropped, and with the
  // ring drained and the window around it, RING_FULL is the one reason left
  env.finish_checks();
  check_backlog(env, 0, 4, released, 1'b1, 0);
  dropped_total = tap_watch.released[0] - tap_watch.written[0];
  bs_tb_log::info($sformatf("BACKLOG stream 0: %0d records dropped as RING_FULL, %0d given back unwritten",
                            env.last_stats[0].drop[DROP_RING_FULL], dropped_total));
  if (int'(env.last_stats[0].drop[DROP_RING_FULL]) != dropped_total)
    bs_tb_log::error($sformatf("stream 0: %0d records dropped as RING_FULL, %0d given back unwritten",
                               env.last_stats[0].drop[DROP_RING_FULL], dropped_total));
  env.end_test();
endtask

// Two matching streams of the four-stream build back up at once behind one stall of B.
// The eight outstanding bursts and the twelve record slots then hold the records of about
// ten frames of one point of each stream at the release, and busy frames follow. A stream
// whose records wait for its matcher must not hold back the other for good, which the
// cycle watchdog would show, and neither may lose an entry.
static task automatic test_match_stall_backlog_streams(bs_tb_env env);
  int line_period = smallest_line_period(env, 64, 2) + 2;
  longint unsigned released;
  env.reset_dut();
  for (int k = 0; k < 2; k++) env.configure(k, backlog_cfg(env, k, line_period));
  for (int k = 0; k < 2; k++) begin
    int blobs[$];
    for (int f = 0; f < 18; f++) blobs.push_back(f < 12 ? 1 : 8);
    send_backlog_frames(env, k, blobs, 5400 + k);
  end
  backlog_stall(env, 0, 1, 0, 11 * 34 * line_period, 1'b1, 1'b0, released);
  env.finish_checks();
  for (int k = 0; k < 2; k++) check_backlog(env, k, 4, released, 1'b0, 100);
  env.end_test();
endtask
