// Test plan cover points in one run checked against the model

// Blobs from the smallest to the largest detection scale, with random contrast so that the
// angles fall in every octant
static function automatic bs_tb_frame cover_frame(int width, int height);
  bs_tb_frame frame = new(width, height, "cover");
  frame.fill(90.0);
  frame.add_random_blobs(width * height / 160, 1.2, 3.0);
  frame.add_random_blobs(width * height / 900, 4.0, 7.0);
  frame.add_noise(3.0);
  frame.finish();
  return frame;
endfunction

// Every drop reason but ROW_LOST at once, and eight bursts outstanding. Stream 0 stops
// reading a small ring over three short frames (RING_FULL, and STALE for points still
// waiting for ring space two frames later), stream 1 has a window of six records (WINDOW)
// and stream 2 gets an error response (BUS_ERROR). The memory then holds wready low for
// +wstall cycles while stream 3 sends dense texture: the engines keep their record slots,
// points wait past their deadline (DEADLINE), and the records held back leave in a burst
// of writes. +blank sets the empty line periods between the frames of stream 0 and
// +b_latency the write response latency.
static task automatic test_cover(bs_tb_env env);
  int widths[4] = '{320, 128, 128, 320};
  int heights[4] = '{64, 64, 64, 96};
  int frames[4] = '{4, 3, 3, 3};
  int latency = 300;
  int blank_lines = 16;
  int stall = 40000;
  void'($value$plusargs("b_latency=%d", latency));
  void'($value$plusargs("blank=%d", blank_lines));
  void'($value$plusargs("wstall=%d", stall));
  env.reset_dut();
  env.mem.b_lat_min = latency;
  env.mem.b_lat_max = latency;
  env.mem.aw_ready_pct = 100;
  env.mem.w_ready_pct = 100;
  env.allow_drop[0][DROP_RING_FULL] = 1'b1;
  env.allow_drop[0][DROP_STALE] = 1'b1;
  env.allow_drop[1][DROP_WINDOW] = 1'b1;
  env.allow_drop[2][DROP_BUS_ERROR] = 1'b1;
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_DEADLINE] = 1'b1;
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, widths[k], heights[k], env.build.num_streams);
    cfg.max_pts = (k == 3) ? 2000 : 300;
    cfg.ring_size = (k == 0) ? 4 : 256;
    cfg.fit_window();
    if (k == 1) cfg.win_limit = cfg.ring_base + 40'(6 * REC_BYTES);
    env.configure(k, cfg);
  end
  env.mem.inject_errors(2, 4, 1);
  env.ring_monitor.drain[0] = 1'b0;

  for (int f = 0; f < 4; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      int gap = (k == 0) ? blanking_gap(env.cfg[k], blank_lines) : frame_gap(env.cfg[k]);
      if (f >= frames[k]) continue;
      if (k == 3) env.send_frame(k, bs_tb_frame::texture(widths[k], heights[k]), gap);
      else env.send_frame(k, cover_frame(widths[k], heights[k]), gap);
    end
  end

  // Write data held back in the middle of the second frame of stream 3
  if (stall > 0) begin
    while (env.cameras[3].frames_started < 2) env.wait_cycles(100);
    env.wait_cycles(heights[3] / 2 * env.cfg[3].line_period);
    bs_tb_log::info($sformatf("wready held low for %0d cycles", stall));
    env.mem.w_ready_pct = 0;
    env.wait_cycles(stall);
    env.mem.w_ready_pct = 100;
  end
  while (env.cameras[0].history.size() < 3) env.wait_cycles(500);
  env.wait_cycles(20000);
  env.ring_monitor.drain[0] = 1'b1;
  env.irq_monitor.set_enable(0, 3'b111);
  env.finish_checks();

  // Each provoked reason, every scale and octant, and eight bursts outstanding
  begin
    string names[NUM_DROPS] = '{"DEADLINE", "RING_FULL", "ROW_LOST", "STALE", "WINDOW", "BUS_ERROR"};
    bit wanted[4][NUM_DROPS];
    wanted[0][DROP_RING_FULL] = 1'b1;
    wanted[0][DROP_STALE] = 1'b1;
    wanted[1][DROP_WINDOW] = 1'b1;
    wanted[2][DROP_BUS_ERROR] = 1'b1;
    wanted[3][DROP_DEADLINE] = stall > 0;
    for (int k = 0; k < env.build.num_streams; k++) begin
      if (env.last_stats[k] == null) continue;
      for (int r = 0; r < NUM_DROPS; r++) begin
        if (wanted[k][r] && env.last_stats[k].drop[r] == 0)
          bs_tb_log::error($sformatf("stream %0d dropped nothing as %s", k, names[r]));
      end
    end
  end
  foreach (env.scoreboard.scale_histogram[s]) begin
    if (env.scoreboard.scale_histogram[s] == 0 && (s < 2 || env.build.octave2_en))
      bs_tb_log::error($sformatf("no record of scale index %0d", s));
  end
  foreach (env.scoreboard.angle_histogram[o]) begin
    if (env.scoreboard.angle_histogram[o] == 0 && env.build.orient_en)
      bs_tb_log::error($sformatf("no record in angle octant %0d", o));
  end
  if (env.mem.max_seen_outstanding < 8)
    bs_tb_log::error($sformatf("at most %0d bursts outstanding, 8 wanted",
                               env.mem.max_seen_outstanding));
  env.end_test();
endtask
