// Threshold at a new epoch, cut frames against the Haar row replay, ingress errors on one
// beat, and a write stall across several frames

// Settings of the threshold tests. A frame that starts an epoch is detected at th_init (low)
// and every later frame at th_min = th_max (high), so a later frame detected with the old
// threshold shows as candidates the model does not predict.
static function automatic bs_tb_stream_cfg epoch_threshold_cfg(bs_tb_env env, int width, int height);
  bs_tb_stream_cfg cfg = std_cfg(env, 0, width, height, 1);
  cfg.th_init = 32'h0000_1000;
  cfg.th_min = 32'h0002_0000;
  cfg.th_max = 32'h0002_0000;
  cfg.th_gain = 0;
  cfg.min_pts = 1;
  cfg.max_pts = 60;
  cfg.ring_size = 256;
  cfg.fit_window();
  return cfg;
endfunction

// Each epoch starts with a 32-line frame of the dense tile. Its rows can only be detected
// once the whole frame is in, so its start token, a burst of candidates and its end token
// reach admission close together while the new epoch's grid is derived. A frame of texture
// follows at the smallest legal blanking and must be detected at the threshold that the
// loop set at that end token.
static task automatic test_threshold_epoch(bs_tb_env env);
  int width = env.build.max_width < 320 ? env.build.max_width : 320;
  int epochs = 3;
  bs_tb_stream_cfg cfg;
  void'($value$plusargs("epochs=%d", epochs));
  env.reset_dut();
  env.irq_monitor.check_on_frame_done = 1'b1;
  cfg = epoch_threshold_cfg(env, width, 32);
  for (int e = 0; e < epochs; e++) begin
    bs_tb_frame texture = bs_tb_frame::generate_frame(
        env.build_dir, "texture", width, 32, 6000 + e
    );
    env.configure(0, cfg);
    env.send_frame(0, bs_tb_frame::tiled(width, 32, DENSE_TILE, 8, 8, "dense"),
                   e == 0 ? 200 : frame_gap(cfg));
    env.send_frame(0, texture, blanking_gap(cfg, 1));
  end
  env.finish();
endtask

// A frame that starts an epoch and is cut by an early tuser before its first detector row,
// so that its start and end tokens reach admission back to back. The whole frame that the
// tuser starts continues the epoch and must be detected at the threshold of the loop.
static task automatic test_threshold_cut(bs_tb_env env);
  int width = env.build.max_width < 160 ? env.build.max_width : 160;
  int epochs = 3;
  bs_tb_stream_cfg cfg;
  void'($value$plusargs("epochs=%d", epochs));
  env.reset_dut();
  env.irq_monitor.check_on_frame_done = 1'b1;
  cfg = epoch_threshold_cfg(env, width, 48);
  for (int e = 0; e < epochs; e++) begin
    bs_tb_frame frame = bs_tb_frame::generate_frame(
        env.build_dir, "texture", width, 48, 6100 + e
    );
    env.configure(0, cfg);
    send_cut(env, 0, frame, 12, 1'b1, frame_gap(cfg));
    // The next arm must wait for the whole frame's tuser, which ends the job, or that
    // frame takes it and starts the next epoch itself
    env.cameras[0].wait_idle();
  end
  env.finish_checks();
  if (env.last_stats[0] != null && env.last_stats[0].ingress_err != epochs)
    bs_tb_log::error($sformatf("%0d ingress errors, expected one per cut, %0d",
                               env.last_stats[0].ingress_err, epochs));
  env.end_test();
endtask

// Cut frames against the Haar row replay

// Records of one frame of a stream by position, scale and frame-relative bytes
static function automatic void frame_records(bs_tb_env env, int stream, int frame_num,
                                      ref bit keys[string]);
  keys.delete();
  foreach (env.scoreboard.records[i]) begin
    bs_tb_record record = env.scoreboard.records[i];
    if (record.stream == stream && record.frame_num() == frame_num)
      keys[$sformatf("%0d/%0d/%0d", record.scale(), record.x(), record.y())] = 1'b1;
  end
endfunction

// Cut at line 60 of a wide frame, the tuser of the next job ending it
static task automatic send_cut_by_next(bs_tb_env env, int stream, bs_tb_frame frame, int cut, int gap);
  bs_tb_camera_job job = env.make_job(stream, frame);
  bs_tb_camera_job part = new(frame_top(frame, cut), job.line_period);
  job.gap_before = gap;
  job.last_row = cut - 1;
  env.frames_expected[stream]++;
  env.model.run(stream, part);
  env.cameras[stream].send(job);
endtask

// Frame done of a frame number within a number of cycles, or an error
static task automatic wait_frame_done_by(bs_tb_env env, int stream, int count, longint unsigned cycles,
                                  string what);
  longint unsigned deadline = env.sys.cycle + cycles;
  bs_tb_stats stats;
  forever begin
    env.wait_cycles(200);
    env.regs.bs_stream_stats(stream, stats);
    if (stats.frames >= count) begin
      bs_tb_log::info($sformatf("CUT %s: frame done %0d at cycle %0d", what, count, env.sys.cycle
                      ));
      return;
    end
    if (env.sys.cycle > deadline) begin
      bs_tb_log::error($sformatf(
                       "%s: frame done %0d not reported within %0d cycles, %0d points unresolved: %s",
                       what,
                       count,
                       cycles,
                       stats.in_flight(),
                       stats.sprint()
                       ));
      return;
    end
  end
endtask

// A frame of 640 pixels is cut at line 60, first by a whole frame of its own width (the
// reference), then by a 64-pixel frame at its smallest legal line period that starts during
// the Haar row replay, and then by a 64-pixel frame whose first line is short, so that it
// also ends during the replay. No frame follows the last cut until the cut frame is done.
// The cut frames carry the same lines, so neither may lose more points to ROW_LOST than
// the reference. The narrow frame's short line period shortens the deadlines of the first
// cut frame's points, which may then be dropped as DEADLINE instead, but nothing follows the
// second, so it must have every record of the reference.
static task automatic test_cut_replay(bs_tb_env env);
  int width = env.build.max_width < 640 ? env.build.max_width : 640;
  int height = 96;
  int cut = 60;
  int done = 0;
  bs_tb_stream_cfg wide;
  bs_tb_stream_cfg narrow;
  bs_tb_frame frame;
  bs_tb_stats earlier;
  bs_tb_stats later;
  int frame_nums[3];
  int row_lost[3];
  longint unsigned bound;
  env.reset_dut();
  env.irq_monitor.check_on_frame_done = 1'b1;
  env.allow_drop[0][DROP_ROW_LOST] = 1'b1;
  env.allow_drop[0][DROP_DEADLINE] = 1'b1;
  wide = std_cfg(env, 0, width, height, 1);
  wide.max_pts = 150;
  wide.ring_size = 256;
  wide.fit_window();
  narrow = std_cfg(env, 0, 64, 32, 1);
  narrow.line_period = row_cycles(env, width);
  narrow.max_pts = 400;
  narrow.ring_size = 256;
  narrow.fit_window();
  // A point near the cut waits for the flushed row, then takes an engine for a descriptor
  bound = 64'(60 * wide.line_period);
  frame = cut_frame(width, height, cut);

  // Reference: the whole frame follows the cut
  env.configure(0, wide);
  env.regs.bs_stream_stats(0, earlier);
  frame_nums[0] = env.cameras[0].frames_started + env.cameras[0].pending;
  send_cut(env, 0, frame, cut, 1'b1, 200);
  done += 2;
  wait_frame_done_by(env, 0, done, 700_000, "reference cut");
  env.regs.bs_stream_stats(0, later);
  row_lost[0] = later.drop[DROP_ROW_LOST] - earlier.drop[DROP_ROW_LOST];

  // The narrow frame starts during the replay and runs on. Its first line keeps two of its
  // line periods to the last line of the cut frame.
  env.configure(0, wide);
  env.wait_cycles(2000);
  earlier = later;
  frame_nums[1] = env.cameras[0].frames_started + env.cameras[0].pending;
  send_cut_by_next(env, 0, frame, cut, frame_gap(wide));
  env.configure(0, narrow);
  begin
    bs_tb_camera_job job = env.make_job(
        0, bs_tb_frame::generate_frame(env.build_dir, "blobs", 64, 32, 6200)
    );
    job.gap_before = 2 * narrow.line_period - width;
    env.send(0, job);
  end
  while (env.cameras[0].frames_started < frame_nums[1] + 2) env.wait_cycles(50);
  done++;
  wait_frame_done_by(env, 0, done, bound, "cut frame, next frame starting in the replay");
  env.wait_cameras();
  done++;
  wait_frame_done_by(env, 0, done, 400_000, "narrow frame");
  env.regs.bs_stream_stats(0, later);
  row_lost[1] = later.drop[DROP_ROW_LOST] - earlier.drop[DROP_ROW_LOST];

  // The narrow frame ends during the replay: its first line is short
  env.configure(0, wide);
  earlier = later;
  frame_nums[2] = env.cameras[0].frames_started + env.cameras[0].pending;
  send_cut_by_next(env, 0, frame, cut, frame_gap(narrow));
  env.configure(0, narrow);
  begin
    bs_tb_camera_job job = env.make_job(
        0, bs_tb_frame::generate_frame(env.build_dir, "blobs", 64, 32, 6201)
    );
    job.gap_before = 2 * narrow.line_period - width;
    job.short_line_row = 0;
    job.last_row = 0;
    env.frames_expected[0]++;
    env.model.run_empty(0);
    env.cameras[0].send(job);
  end
  while (env.cameras[0].frames_started < frame_nums[2] + 2) env.wait_cycles(50);
  done += 2;
  wait_frame_done_by(env, 0, done, bound, "cut frame, next frame ending in the replay");
  env.regs.bs_stream_stats(0, later);
  row_lost[2] = later.drop[DROP_ROW_LOST] - earlier.drop[DROP_ROW_LOST];

  // A whole wide frame after the last cut, then the final checks
  env.configure(0, wide);
  send_generated(env, 0, "blobs", 6202);
  env.finish_checks();

  // Every point of the reference cut frame has its record in the other two
  begin
    bit reference[string];
    bit keys[string];
    frame_records(env, 0, frame_nums[0], reference);
    for (int i = 1; i < 3; i++) begin
      int missing = 0;
      frame_records(env, 0, frame_nums[i], keys);
      foreach (reference[key]) if (!keys.exists(key)) missing++;
      bs_tb_log::info($sformatf(
                      "CUT case %0d (frame %0d): %0d records, reference %0d, %0d of the reference missing, ROW_LOST %0d, reference %0d",
                      i,
                      frame_nums[i],
                      keys.size(),
                      reference.size(),
                      missing,
                      row_lost[i],
                      row_lost[0]
                      ));
      if ((i == 2 && missing != 0) || row_lost[i] > row_lost[0])
        bs_tb_log::error($sformatf(
                         "cut frame %0d lost %0d records of the reference cut frame, ROW_LOST %0d against %0d",
                         frame_nums[i],
                         missing,
                         row_lost[i],
                         row_lost[0]
                         ));
    end
    if (reference.size() == 0) bs_tb_log::error("the reference cut frame has no record");
  end
  env.end_test();
endtask

// Ingress errors on one beat

// Sends a frame whose row has no tlast on its last pixel. With stop set, no further row
// follows, and the next job's tuser is the next beat.
static task automatic send_without_tlast(bs_tb_env env, int stream, int row, int extra, bit stop);
  bs_tb_camera_job job = env.make_job(stream, bs_tb_frame::blobs(env.cfg[stream].width,
                                                                  env.cfg[stream].height, 6));
  job.gap_before = frame_gap(env.cfg[stream]);
  job.no_tlast_row = row;
  if (extra > 0) begin
    job.long_line_row = row;
    job.long_line_extra = extra;
  end
  if (stop) job.last_row = row;
  env.send(stream, job);
endtask

static task automatic expect_ingress(bs_tb_env env, int stream, inout bs_tb_stats earlier,
                              input int ingress, input string what);
  bs_tb_stats later;
  env.wait_cameras();
  env.wait_cycles(3000);
  env.regs.bs_stream_stats(stream, later);
  bs_tb_log::info($sformatf("INGRESS %s: %0d ingress and %0d timing errors", what,
                            later.ingress_err - earlier.ingress_err,
                            later.timing_err - earlier.timing_err));
  if (later.ingress_err - earlier.ingress_err != ingress)
    bs_tb_log::error($sformatf("%s: %0d ingress errors counted, expected %0d", what,
                               later.ingress_err - earlier.ingress_err, ingress));
  if (later.timing_err != earlier.timing_err)
    bs_tb_log::error($sformatf("%s: %0d timing errors counted, expected none", what,
                               later.timing_err - earlier.timing_err));
  earlier = later;
endtask

// A row that completes without tlast is a long line, and a tuser before the last row is an
// early start of frame. When the tuser is the beat that follows the long line, both errors
// are counted, as they are when the two come apart.
static task automatic test_ingress_joined(bs_tb_env env);
  bs_tb_stats stats;
  bs_tb_stream_cfg cfg;
  env.reset_dut();
  env.irq_monitor.check_on_frame_done = 1'b1;
  // Points below a cut lose their rows
  env.allow_drop[0][DROP_ROW_LOST] = 1'b1;
  cfg = std_cfg(env, 0, 96, 48, 1);
  env.configure(0, cfg);
  env.regs.bs_stream_stats(0, stats);

  // Apart: a long line, then an early tuser five rows later
  begin
    bs_tb_camera_job job = env.make_job(0, bs_tb_frame::blobs(96, 48, 6));
    job.gap_before = frame_gap(cfg);
    job.long_line_row = 20;
    job.early_tuser_row = 25;
    env.send(0, job);
  end
  expect_ingress(env, 0, stats, 2, "long line and early tuser apart");

  // The row of 96 pixels without tlast, and the next beat is the next frame's tuser
  send_without_tlast(env, 0, 40, 0, 1'b1);
  send_generated(env, 0, "blobs", 6300);
  expect_ingress(env, 0, stats, 2, "row without tlast, then tuser");

  // Three more pixels without tlast, then the tuser
  send_without_tlast(env, 0, 40, 3, 1'b1);
  send_generated(env, 0, "blobs", 6301);
  expect_ingress(env, 0, stats, 2, "long line without tlast, then tuser");

  // The last row without tlast: the frame is complete, so the tuser is no error
  send_without_tlast(env, 0, 47, 0, 1'b0);
  send_generated(env, 0, "blobs", 6302);
  expect_ingress(env, 0, stats, 1, "last row without tlast, then tuser");
  env.finish();
endtask

// Write stall across several frames

// Short frames of texture while wready stays low for six frame times, so that records wait
// in bs_wr across more frames than the frame tag tells apart. The ledger of the testbench
// counts by frame number and checks every frame-done count against the frames whose points
// have all been resolved.
static task automatic test_ledger_stall(bs_tb_env env);
  int frames = 9;
  bs_tb_stream_cfg cfg;
  longint unsigned frame_cycles;
  env.reset_dut();
  env.irq_monitor.check_on_frame_done = 1'b1;
  env.allow_drop[0][DROP_DEADLINE] = 1'b1;
  env.allow_drop[0][DROP_STALE] = 1'b1;
  cfg = std_cfg(env, 0, 64, 32, 1);
  cfg.max_pts = 40;
  cfg.ring_size = 256;
  cfg.fit_window();
  env.configure(0, cfg);
  frame_cycles = 64'(32 * cfg.line_period + frame_gap(cfg));
  for (int f = 0; f < frames; f++) env.send_frame(0, bs_tb_frame::texture(64, 32), frame_gap(cfg));
  while (env.cameras[0].frames_started < 2) env.wait_cycles(100);
  env.wait_cycles(16 * cfg.line_period);
  bs_tb_log::info($sformatf("LEDGER wready held low for %0d cycles from cycle %0d",
                            6 * frame_cycles, env.sys.cycle));
  env.mem.w_ready_pct = 0;
  env.wait_cycles(int'(6 * frame_cycles));
  env.mem.w_ready_pct = 80;
  env.finish_checks();
  if (env.irq_monitor.frame_done_irqs[0] == 0) bs_tb_log::error("no frame-done interrupt");
  env.end_test();
endtask
