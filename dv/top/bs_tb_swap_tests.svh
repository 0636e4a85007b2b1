// Matching streams whose frames commit out of frame order

// Frames n of a stream whose first record committed after a record of frame n + 1 of the
// same settings
static function automatic int commit_swaps(bs_tb_env env, int stream);
  int first_at[int];
  int swaps = 0;
  foreach (env.match.committed[stream][i]) begin
    bs_tb_match_record item = env.match.committed[stream][i];
    int number = item.record.frame_num();
    if (item.cfg.match_en && !first_at.exists(number)) first_at[number] = i;
  end
  foreach (first_at[n]) begin
    int next = (n + 1) % 65536;
    bs_tb_match_record first;
    bs_tb_match_record later;
    if (!first_at.exists(next) || first_at[next] > first_at[n]) continue;
    first = env.match.committed[stream][first_at[n]];
    later = env.match.committed[stream][first_at[next]];
    if (first.generation != later.generation) continue;
    swaps++;
    bs_tb_log::info($sformatf(
                    "SWAP stream %0d: first record of frame %0d (ring %0d, scale %0d) committed at cycle %0d, after record %0d of frame %0d (scale %0d) at cycle %0d",
                    stream,
                    n,
                    first.ring_index,
                    first.record.scale(),
                    first.cycle,
                    later.ring_index,
                    next,
                    later.record.scale(),
                    later.cycle
                    ));
  end
  return swaps;
endfunction

// Idle cycles after a frame's last line so that the next first line starts lines_between
// line periods after it
static function automatic int swap_gap(bs_tb_stream_cfg cfg, int lines_between);
  return lines_between * int'(cfg.line_period) - int'(cfg.width) - 2;
endfunction

// An upright matching stream with R 32, buckets of 32 pixels, VISIT_MAX 32, and record and
// match rings of 512
static function automatic bs_tb_stream_cfg swap_cfg(bs_tb_env env, int stream, int width,
                                                    int height, int line_period);
  bs_tb_stream_cfg cfg = match_cfg(env, stream, width, height, 1);
  cfg.upright = 1'b1;
  cfg.line_period = line_period;
  cfg.max_pts = 64;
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

static function automatic bs_tb_frame lone_spot(real x, real y, real sigma);
  bs_tb_frame frame = bs_tb_frame::flat(64, 64, 90);
  frame.add_blob(x, y, sigma, 100.0);
  frame.finish();
  return frame;
endfunction

// AW and W are held from before frame 0, whose 17 points at four scales fill the record
// slots. Frame 1 has one point at scale code 2 on row 28 and frame 2 one at scale code 0 on
// row 14. Both wait for dispatch when AW and W are released 54 lines into frame 2, and the
// fine point of frame 2 goes first because its time left is the smaller. Its record takes
// the lower ring index, and the record of frame 1 must still be stored and be the one
// match of frame 2's record. Released before line 50, frame 1 goes first. The layout
// build needs a line period of 93 for its one detector lane.
static task automatic test_match_swap(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  int line_period = smallest_line_period(env, 64, 1);
  int release_line = 54;
  int count[int];
  bs_tb_match_record first_of[int];
  bs_tb_match_entry entry_of[int];
  bs_tb_camera_job job;
  longint unsigned released;
  if (line_period < 80) line_period = 80;
  env.reset_dut();
  env.mem.aw_ready_pct = 100;
  env.mem.w_ready_pct = 100;
  cfg = swap_cfg(env, 0, 64, 64, line_period);
  env.configure(0, cfg);
  env.mem.stall(64'd100_000_000, 1'b1, 1'b1, 1'b0);
  env.send_frame(0, bs_tb_frame::generate_frame(env.build_dir, "mixed", 64, 64, 3600, 0.0, 0.8),
                 swap_gap(cfg, 2));
  env.send_frame(0, lone_spot(32.0, 28.0, 4.8), swap_gap(cfg, 2));
  env.send_frame(0, lone_spot(32.0, 14.0, 2.2), swap_gap(cfg, 2));
  env.send_frame(0, lone_spot(33.0, 14.0, 2.2), swap_gap(cfg, 40));

  while (env.cameras[0].history.size() < 2 || !env.cameras[0].busy || !env.cameras[0].sof_sent)
    env.wait_cycles(1);
  job = env.cameras[0].current;
  while (env.sys.cycle < job.first_line_cycle + 64'(release_line * line_period + 64 + 1))
    env.wait_cycles(1);
  env.mem.stall(64'd0, 1'b0, 1'b0, 1'b0);
  released = env.sys.cycle;
  bs_tb_log::info($sformatf("SWAP awready and wready high from cycle %0d, frame 1 ended at %0d",
                            released, env.cameras[0].history[1].eof_cycle));
  env.finish_checks();

  // The case is reached when the record of frame 2 precedes the first record of frame 1
  records_per_frame(env, 0, count);
  foreach (env.match.committed[0][i]) begin
    bs_tb_match_record item = env.match.committed[0][i];
    if (!first_of.exists(item.record.frame_num())) first_of[item.record.frame_num()] = item;
    bs_tb_log::info($sformatf(
                    "SWAP record %0d of frame %0d, scale %0d, y %0d, committed at cycle %0d",
                    item.ring_index,
                    item.record.frame_num(),
                    item.record.scale(),
                    item.record.y() / 16,
                    item.cycle
                    ));
  end
  foreach (env.match.written[0][i]) begin
    bs_tb_match_entry entry = env.match.written[0][i];
    if (entry.frame_num() <= 2) entry_of[entry.record_index()] = entry;
    bs_tb_log::info({"SWAP entry ", entry.sprint()});
  end
  if (!count.exists(1) || !count.exists(2) || count[1] != 1 || count[2] != 1) begin
    bs_tb_log::error($sformatf(
                     "SWAP case not reached: frames 1 and 2 must have one record each, they have %0d and %0d",
                     count.exists(1) ? count[1] : 0,
                     count.exists(2) ? count[2] : 0
                     ));
  end else if (first_of[2].ring_index > first_of[1].ring_index) begin
    bs_tb_log::error($sformatf(
                     "SWAP case not reached: the record of frame 2 has ring index %0d, after %0d of frame 1",
                     first_of[2].ring_index,
                     first_of[1].ring_index
                     ));
  end else begin
    int ring1 = first_of[1].ring_index;
    int ring2 = first_of[2].ring_index;
    if (!entry_of.exists(ring1))
      bs_tb_log::error($sformatf("record %0d of frame 1 has no entry", ring1));
    if (!entry_of.exists(ring2)) begin
      bs_tb_log::error($sformatf("record %0d of frame 2 has no entry", ring2));
    end else begin
      bs_tb_match_entry entry = entry_of[ring2];
      if (!entry.flag(MATCH_FLAG_FOUND) || !entry.flag(MATCH_FLAG_RATIO) ||
          entry.flag(MATCH_FLAG_NO_PREV) || entry.best_index() != ring1 || entry.candidates() != 1)
        bs_tb_log::error($sformatf(
                         "entry of record %0d of frame 2, FOUND and RATIO with best %0d and one candidate expected: %s",
                         ring2,
                         ring1,
                         entry.sprint()
                         ));
    end
  end
  if (env.last_stats[0] != null && env.last_stats[0].match_not_stored != 0)
    bs_tb_log::error($sformatf("STAT_MATCH_NOT_STORED %0d, every record is within MATCH_PTS",
                               env.last_stats[0].match_not_stored));
  env.end_test();
endtask

// Fine blobs give points at scale code 0 and coarse ones at scale code 2. A blob centred
// between two samples of its scale gives two equal responses and no maximum, so fine blobs
// sit on whole pixels and coarse ones on even pixels, where the second octave samples.
static function automatic void add_spot(bs_tb_frame frame, int x, int y, bit coarse, bit dark);
  frame.add_blob(real'(x), real'(y), coarse ? 4.8 : 2.2, dark ? -90.0 : 100.0);
endfunction

// Frames of 64 x 80 pixels. A coarse point needs the middle columns, and one on row 48 is
// ready for dispatch only at the end of its frame. A fine point on row 14 is ready about 50
// lines into the next frame and still has the smaller time left, so while the next frame
// but one has not started, the fine point goes first when both wait.
static function automatic bs_tb_frame halt_frame(int frame, bit coarse);
  bs_tb_frame result = bs_tb_frame::flat(64, 80, 90);
  int shift = frame % 3;
  if (coarse) begin
    add_spot(result, 30 + 2 * shift, 48, 1'b1, frame % 4 == 2);
  end else begin
    for (int i = 0; i < 8; i++)
      add_spot(result, 10 + 14 * (i % 4) + shift, 14 + 12 * (i / 4), 1'b0, i % 2);
  end
  result.finish();
  return result;
endfunction

// Three matching streams whose frames have a coarse point and eight fine ones in turn, a
// third of a frame apart. CTRL.HALT is set every 300 to 3,000 cycles while the cameras go
// on, held until STATUS.IDLE reads 1 and then for 0.6 to 1 frame time, and cleared. A halt
// from before a coarse point is ready until the fine points of the next frame are leaves
// both waiting, and the fine points then go first.
static task automatic test_match_swap_halt(bs_tb_env env);
  int streams = 3;
  int frames = 12;
  int height = 80;
  int line_period = smallest_line_period(env, 64, streams);
  int frame_cycles = (height + 2) * line_period;
  int halts = 0;
  int swaps = 0;
  env.reset_dut();
  for (int k = 0; k < streams; k++) begin
    bs_tb_stream_cfg cfg = swap_cfg(env, k, 64, height, line_period);
    cfg.max_pts = 16;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.configure(k, cfg);
  end
  for (int f = 0; f < frames; f++)
    for (int k = 0; k < streams; k++)
      env.send_frame(k, halt_frame(f, (f + k) % 2 == 0),
                     swap_gap(env.cfg[k], 2) + ((f == 0) ? k * frame_cycles / 3 : 0));
  fork
    watch_halted_axi(env);
  join_none

  while (env.cameras[0].frames_started == 0) env.wait_cycles(10);
  while (env.cameras[0].pending + env.cameras[1].pending + env.cameras[2].pending > 0) begin
    bit idle = 1'b0;
    longint unsigned halted;
    env.wait_cycles($urandom_range(3000, 300));
    env.regs.set_halt(1'b1);
    halted = env.sys.cycle;
    while (!idle) begin
      env.regs.read_idle(idle);
      if (env.sys.cycle > halted + 20_000) bs_tb_log::fatal("IDLE never rose under HALT");
    end
    halted_idle_cycle = env.sys.cycle;
    halted_idle = 1'b1;
    env.wait_cycles($urandom_range(frame_cycles, 3 * frame_cycles / 5));
    halted_idle = 1'b0;
    env.regs.set_halt(1'b0);
    halts++;
  end
  env.finish_checks();
  for (int k = 0; k < streams; k++) swaps += commit_swaps(env, k);
  bs_tb_log::info($sformatf(
                  "SWAP %0d halts, %0d frames committed after a record of the next frame",
                  halts,
                  swaps
                  ));
  if (swaps == 0)
    bs_tb_log::error("no first record of a frame committed after a record of the next frame");
  env.end_test();
endtask

// Random stalls of AW and W, now and then with B, over one to three streams. Three frames in
// four are coarse and fine in turn, with one coarse blob or five to nine fine ones at
// random places, and the others have a coarse blob and up to three fine ones near the
// bottom.
static task automatic test_match_swap_random(bs_tb_env env);
  int streams = $urandom_range(3, 1);
  int frames = $urandom_range(12, 8);
  int height = 80;
  int line_period = smallest_line_period(env, 64, streams) + $urandom_range(24, 0);
  int frame_cycles;
  int stalls = 0;
  int swaps = 0;
  int kinds[4][$];
  if (line_period < 80) line_period = 80;
  frame_cycles = (height + 2) * line_period;
  env.reset_dut();
  for (int k = 0; k < streams; k++) env.configure(k, swap_cfg(env, k, 64, height, line_period));
  bs_tb_log::info($sformatf("SWAP %0d streams, %0d frames, line period %0d", streams, frames,
                            line_period));
  for (int f = 0; f < frames; f++) begin
    for (int k = 0; k < streams; k++) begin
      bs_tb_frame frame = bs_tb_frame::flat(64, height, 90);
      int kind = ($urandom_range(3) != 0) ? 2 * ((f + k) % 2) + $urandom_range(1) : 4;
      int fine = (kind <= 1) ? $urandom_range(9, 5) : ((kind == 4) ? $urandom_range(3, 1) : 0);
      int spots_x[$];
      int spots_y[$];
      kinds[k].push_back(kind);
      if (kind >= 2)
        add_spot(frame, 2 * $urandom_range(18, 14), 2 * $urandom_range(26, 22), 1'b1,
                 $urandom_range(1));

      // Fine blobs at least 9 pixels apart, so that no two merge into a larger one
      for (int b = 0; b < 4 * fine && spots_x.size() < fine; b++) begin
        int x = $urandom_range(52, 10);
        int y = (kind == 4) ? $urandom_range(68, 62) : $urandom_range(40, 12);
        bit apart = 1'b1;
        foreach (spots_x[i])
          if ((spots_x[i] - x) * (spots_x[i] - x) + (spots_y[i] - y) * (spots_y[i] - y) < 81)
            apart = 1'b0;
        if (!apart) continue;
        spots_x.push_back(x);
        spots_y.push_back(y);
        add_spot(frame, x, y, 1'b0, $urandom_range(1));
      end
      frame.finish();
      env.send_frame(k, frame, swap_gap(env.cfg[k], 2) + ((f == 0) ? k * frame_cycles / 3 : 0));
    end
  end

  // Each stall holds AW and W, and one time in four B as well, from a random line of frame
  // n - 1 of one stream to a random line of its frame n + 1, where frame n has a coarse point
  // only and frame n + 1 fine ones. The record slots fill before the coarse point is ready,
  // so that it waits with the fine points of the next frame.
  while (env.cameras[0].frames_started == 0) env.wait_cycles(10);
  forever begin
    int k = $urandom_range(streams - 1);
    int n = -1;
    int from_line = $urandom_range(36, 8);
    int to_line = $urandom_range(78, 50);
    bit hold_b = $urandom_range(3) == 0;
    longint unsigned from_cycle;
    for (int tries = 0; tries < streams && n < 0; tries++) begin
      k = (k + 1) % streams;
      for (int f = env.cameras[k].frames_started + 1; f + 1 < frames && n < 0; f++)
        if (kinds[k][f] inside {2, 3} && kinds[k][f+1] inside {0, 1}) n = f;
    end
    if (n < 0) break;
    while (env.cameras[k].frames_started < n) env.wait_cycles(1);
    while (env.sys.cycle < env.cameras[k].current.first_line_cycle + 64'(from_line * line_period))
      env.wait_cycles(1);
    from_cycle = env.sys.cycle;
    env.mem.stall(64'd100_000_000, 1'b1, 1'b1, hold_b);
    while (env.cameras[k].frames_started < n + 2) env.wait_cycles(1);
    while (env.sys.cycle < env.cameras[k].current.first_line_cycle + 64'(to_line * line_period))
      env.wait_cycles(1);
    env.mem.stall(64'd0, 1'b0, 1'b0, 1'b0);
    bs_tb_log::info($sformatf(
                    "SWAP stall of awready, wready%s from cycle %0d to %0d, stream %0d frames %0d to %0d",
                    hold_b ? " and bvalid" : "",
                    from_cycle,
                    env.sys.cycle,
                    k,
                    n - 1,
                    n + 1
                    ));
    stalls++;
    env.wait_cycles($urandom_range(frame_cycles / 2, 200));
  end
  env.finish_checks();
  for (int k = 0; k < streams; k++) swaps += commit_swaps(env, k);
  bs_tb_log::info($sformatf(
                  "SWAP %0d stalls, %0d frames committed after a record of the next frame",
                  stalls,
                  swaps
                  ));
  if (swaps == 0)
    bs_tb_log::error("no first record of a frame committed after a record of the next frame");
  env.end_test();
endtask
