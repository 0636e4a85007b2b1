// Traffic at the limits of the ingress contract

// Detector cycles per row of a frame of the given width
static function automatic int row_cycles(bs_tb_env env, int width);
  int lanes = env.build.det_lanes;
  return (width + lanes - 1) / lanes + 26 / lanes + 3;
endfunction

// Idle cycles before a frame so that its first line starts lines + 1 line periods after the
// last line of the previous frame started, that is with lines empty line periods between
static function automatic int blanking_gap(bs_tb_stream_cfg cfg, int lines);
  return (lines + 1) * cfg.line_period - cfg.width - 2;
endfunction

// Every stream takes an equal part of the detector, so that the streams together load it to
// its capacity, with the smallest vertical blanking. +widths=N selects a set of widths.
static task automatic test_limits(bs_tb_env env);
  int width_sets[3][4] = '{'{320, 320, 320, 320}, '{320, 64, 192, 128}, '{1280, 1280, 1280, 1280}};
  string kinds[4] = '{"texture", "mixed", "blobs", "grating"};
  int set = 0;
  int frames = 3;
  int height = 64;
  int blank_lines = 3;
  int widest = 0;
  real load = 0.0;
  void'($value$plusargs("widths=%d", set));
  void'($value$plusargs("frames=%d", frames));
  void'($value$plusargs("blank=%d", blank_lines));
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    int width = width_sets[set][k];
    if (width > env.build.max_width) width = env.build.max_width;
    if (row_cycles(env, width) > widest) widest = row_cycles(env, width);
  end
  for (int k = 0; k < env.build.num_streams; k++) begin
    int width = width_sets[set][k];
    int period;
    bs_tb_stream_cfg cfg;
    if (width > env.build.max_width) width = env.build.max_width;
    period = env.build.num_streams * row_cycles(env, width);

    // The line period also keeps the width and the lag rows of the front end
    if (period < width) period = width;
    if (6 * period < width + widest + row_cycles(env, width) + 24)
      period = (width + widest + row_cycles(env, width) + 24 + 5) / 6;
    load += real'(row_cycles(env, width)) / real'(period);
    cfg = std_cfg(env, k, width, height, env.build.num_streams);
    cfg.line_period = period;
    cfg.max_pts = max_pts_for(env, cfg, env.build.num_streams);
    cfg.ring_size = 128;
    cfg.fit_window();
    env.configure(k, cfg);
    bs_tb_log::info($sformatf(
                    "LIMITS stream %0d: %0d pixels, line period %0d, detector share %0.3f, up to %0d points per frame",
                    k,
                    width,
                    period,
                    real'(row_cycles(env, width)) / real'(period),
                    cfg.max_pts
                    ));
  end
  bs_tb_log::info($sformatf(
                  "LIMITS detector load %0.3f, %0d empty line periods between frames",
                  load,
                  blank_lines
                  ));
  for (int f = 0; f < frames; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      bs_tb_frame frame = bs_tb_frame::generate_frame(
          env.build_dir, kinds[(k+f)%4], env.cfg[k].width, height, 4000 + 10 * f + k
      );
      env.send_frame(k, frame, f == 0 ? 200 : blanking_gap(env.cfg[k], blank_lines));
    end
  end
  env.finish_checks();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stats stats = env.last_stats[k];
    if (stats == null) continue;
    if (stats.ingress_err != 0 || stats.timing_err != 0 || stats.overrun_err != 0)
      bs_tb_log::error($sformatf(
                       "stream %0d inside the contract counted ingress %0d, timing %0d, overrun %0d errors",
                       k,
                       stats.ingress_err,
                       stats.timing_err,
                       stats.overrun_err
                       ));
  end
  env.end_test();
endtask
