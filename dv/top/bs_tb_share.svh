// Fair share under overload

// Grid of the share runs: candidates of every stream spread over 8 row bands
localparam int SHARE_GRID_X = 4;
localparam int SHARE_GRID_Y = 8;

// Cycles per descriptor of one engine that the shares are computed from
localparam int SHARE_ENGINE_CYCLES = 640;

// Offered shares of every stream, no loss within the shares and a backlogged overloaded stream
static function automatic void check_share_streams(bs_tb_env env, int overload, int weights[4],
                                                   real share[4], int frames_of[4]);
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stats stats = env.last_stats[k];
    real offered;
    if (stats == null) continue;
    offered = real'(stats.admitted + stats.rej_queue) / real'(frames_of[k]);
    bs_tb_log::info($sformatf(
                    "SHARE stream %0d weight %0d%s: share %0.1f, offered %0.1f (%0.2f shares), emitted %0.1f per frame, dropped %0d, queue-full rejections %0d",
                    k,
                    weights[k],
                    (k == overload) ? " overloaded" : "",
                    share[k],
                    offered,
                    offered / share[k],
                    real'(stats.emitted) / real'(frames_of[k]),
                    stats.dropped(),
                    stats.rej_queue
                    ));
    if (k != overload && (stats.dropped() != 0 || stats.rej_queue != 0))
      bs_tb_log::error($sformatf(
                       "stream %0d within its share lost %0d points (dropped %0d, queue full %0d)",
                       k,
                       stats.dropped() + stats.rej_queue,
                       stats.dropped(),
                       stats.rej_queue
                       ));
    if (k == overload && stats.dropped() + stats.rej_queue == 0)
      bs_tb_log::error($sformatf(
                       "overloaded stream %0d lost no point, so it was never backlogged", k));
    if (k == overload && offered < 5.0 * share[k])
      bs_tb_log::info($sformatf(
                      "note: the frames gave stream %0d %0.2f shares, fewer than the five it may take",
                      k,
                      offered / share[k]
                      ));
  end
endfunction

// One stream is offered five times its weighted share and the others up to their own shares.
// +overload names the overloaded stream. Its camera runs on the shortest line period that
// keeps the detector within 95% of its capacity, because the texture yields about one
// candidate per 150 pixels and a slower stream could not offer that many points.
static task automatic test_share(bs_tb_env env);
  int weights[4] = '{3, 1, 2, 2};
  int width = env.build.max_width < 320 ? env.build.max_width : 320;
  int height = 128;
  int gap_lines = 16;
  int frames = 5;
  int overload = 0;
  int total_weight = 0;
  int reference;
  int period[4];
  int frames_of[4];
  real share[4];
  real others_load = 0.0;
  longint cycles0;
  longint cycles1;
  longint busy0[4];
  longint busy1[4];
  real utilization = 0.0;
  void'($value$plusargs("overload=%d", overload));
  void'($value$plusargs("frames=%d", frames));
  if (overload >= env.build.num_streams) bs_tb_log::fatal("+overload names no stream");
  reference = (overload == 0) ? 1 : 0;
  env.reset_dut();
  env.mem.b_lat_min = 300;
  env.mem.b_lat_max = 300;
  env.allow_drop[overload][DROP_DEADLINE] = 1'b1;
  env.allow_drop[overload][DROP_STALE] = 1'b1;

  // Line periods: the usual one, and the shortest the detector allows for the overloaded stream
  for (int k = 0; k < env.build.num_streams; k++) begin
    if (k == overload) continue;
    period[k] = line_period_for(env, width, env.build.num_streams);
    others_load += real'(row_cycles(env, width)) / real'(period[k]);
  end
  period[overload] = int'($ceil(real'(row_cycles(env, width)) / (0.95 - others_load)));
  if (period[overload] < width) period[overload] = width;

  // A share is the stream's part of the pool by weight, in points per frame of its own
  for (int k = 0; k < env.build.num_streams; k++) total_weight += weights[k];
  for (int k = 0; k < env.build.num_streams; k++) begin
    real frame_cycles = real'((height + gap_lines) * period[k]);
    share[k] = frame_cycles * env.build.num_engines / SHARE_ENGINE_CYCLES * weights[k] /
        total_weight;
    frames_of[k] = frames;
  end
  frames_of[overload] = (frames * period[reference] + period[overload] - 1) / period[overload];

  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, width, height, env.build.num_streams);
    cfg.line_period = period[k];
    cfg.weight = weights[k];
    cfg.max_pts = (k == overload) ? int'($ceil(5.0 * share[k])) : int'(share[k]);
    cfg.grid_x = SHARE_GRID_X;
    cfg.grid_y = SHARE_GRID_Y;
    cfg.ring_size = 1024;
    cfg.fit_window();
    // No grid on the overloaded stream, so that sparse cells and the border bands do not cap
    // its offer
    if (k == overload) begin
      cfg.grid_x  = 1;
      cfg.grid_y  = 1;
      cfg.th_init = 32'h1_0000;
      cfg.th_min  = cfg.th_init;
      cfg.th_max  = cfg.th_init;
    end
    env.configure(k, cfg);
    bs_tb_log::info($sformatf(
                    "SHARE stream %0d weight %0d: line period %0d, share %0.1f points per frame, MAX_PTS %0d, %0d frames",
                    k,
                    weights[k],
                    period[k],
                    share[k],
                    cfg.max_pts,
                    frames_of[k]
                    ));
  end

  // Frames of every stream start together, so that the pool sees all four at once
  for (int f = 0; f < frames_of[overload]; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      if (f >= frames_of[k]) continue;
      env.send_frame(k, bs_tb_frame::texture(width, height), gap_lines * period[k]);
    end
  end

  // Steady state: from the second frame of the streams within their shares to their last line
  while (env.cameras[reference].frames_started < 2) env.wait_cycles(100);
  read_busy(env, cycles0, busy0);
  while (env.cameras[reference].history.size() < frames) env.wait_cycles(100);
  read_busy(env, cycles1, busy1);
  for (int e = 0; e < env.build.num_engines; e++) begin
    real engine = real'(busy1[e] - busy0[e]) / real'(cycles1 - cycles0);
    bs_tb_log::info($sformatf("SHARE engine %0d utilization %0.3f", e, engine));
    utilization += engine;
  end
  utilization /= real'(env.build.num_engines);
  env.finish_checks();

  check_share_streams(env, overload, weights, share, frames_of);
  bs_tb_log::info($sformatf(
                  "PERF share: pool utilization %0.3f over %0d cycles of steady state (target 0.90), stream %0d overloaded at weight %0d",
                  utilization,
                  cycles1 - cycles0,
                  overload,
                  weights[overload]
                  ));
  if (utilization < 0.90)
    bs_tb_log::error($sformatf("pool utilization %0.3f below 0.90", utilization));
  env.end_test();
endtask

// The same target on small frames. The overloaded stream sends 128 x 64 frames whose points
// lie at cell sizes 2 and 3, so that its claims allow it at most two engines, and the other
// streams send 64 x 64 frames of the same kind, capped at 60% of their shares. Every stream
// has the line period 248, at which the four load the detector to 0.9, and four frames. The
// overloaded stream gets four bands of cells so that its points spread over the frame.
// Utilization is taken over two frame times from 1.5 frame times after the first frames start.
static task automatic test_share_small(bs_tb_env env);
  int weights[4] = '{3, 1, 2, 2};
  int overload_width = 128;
  int width = 64;
  int height = 64;
  int gap_lines = 16;
  int period = 248;
  int frames = 4;
  int overload = 0;
  int total_weight = 0;
  int frames_of[4];
  int widths[4];
  int scales[4] = '{0, 0, 0, 0};
  real share[4];
  longint frame_cycles = longint'((height + gap_lines) * period);
  longint unsigned start;
  longint cycles0;
  longint cycles1;
  longint busy0[4];
  longint busy1[4];
  real utilization = 0.0;
  void'($value$plusargs("overload=%d", overload));
  if (overload >= env.build.num_streams) bs_tb_log::fatal("+overload names no stream");
  env.reset_dut();
  env.mem.b_lat_min = 300;
  env.mem.b_lat_max = 300;
  env.allow_drop[overload][DROP_DEADLINE] = 1'b1;
  env.allow_drop[overload][DROP_STALE] = 1'b1;

  // Shares and settings
  for (int k = 0; k < env.build.num_streams; k++) total_weight += weights[k];
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg;
    share[k] = real'(frame_cycles) * env.build.num_engines / SHARE_ENGINE_CYCLES * weights[k] /
        total_weight;
    frames_of[k] = frames;
    widths[k] = (k == overload) ? overload_width : width;
    cfg = std_cfg(env, k, widths[k], height, env.build.num_streams);
    cfg.line_period = period;
    cfg.weight = weights[k];
    cfg.th_init = 32'h1_0000;
    cfg.th_min = cfg.th_init;
    cfg.th_max = cfg.th_init;
    cfg.ring_size = 1024;
    cfg.fit_window();
    if (k == overload) begin
      cfg.max_pts = int'($ceil(5.0 * share[k]));
      cfg.grid_x  = 1;
      cfg.grid_y  = 4;
    end else begin
      cfg.max_pts = int'(0.6 * share[k]);
      cfg.grid_x  = 2;
      cfg.grid_y  = 2;
    end
    env.configure(k, cfg);
    bs_tb_log::info($sformatf(
                    "SHARE stream %0d weight %0d: %0d x %0d, line period %0d, share %0.1f points per frame, MAX_PTS %0d, %0d frames",
                    k,
                    weights[k],
                    cfg.width,
                    height,
                    period,
                    share[k],
                    cfg.max_pts,
                    frames
                    ));
  end

  // Frames of every stream start together
  for (int f = 0; f < frames; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      env.send_frame(k, bs_tb_frame::dot_texture(widths[k], height), gap_lines * period);
    end
  end

  // Two frame times from 1.5 frame times after the first frames start
  for (int k = 0; k < env.build.num_streams; k++)
    while (env.cameras[k].frames_started < 1) env.wait_cycles(1);
  start = env.sys.cycle;
  env.wait_cycles(int'(frame_cycles * 3 / 2));
  read_busy(env, cycles0, busy0);
  while (env.sys.cycle < start + 64'(frame_cycles * 7 / 2)) env.wait_cycles(1);
  read_busy(env, cycles1, busy1);
  for (int e = 0; e < env.build.num_engines; e++) begin
    real engine = real'(busy1[e] - busy0[e]) / real'(cycles1 - cycles0);
    bs_tb_log::info($sformatf("SHARE engine %0d utilization %0.3f", e, engine));
    utilization += engine;
  end
  utilization /= real'(env.build.num_engines);
  env.finish_checks();

  check_share_streams(env, overload, weights, share, frames_of);
  foreach (env.scoreboard.records[i])
    if (env.scoreboard.records[i].stream == overload) scales[env.scoreboard.records[i].scale()]++;
  bs_tb_log::info($sformatf(
                  "SHARE stream %0d records per scale: %0d, %0d, %0d, %0d",
                  overload,
                  scales[0],
                  scales[1],
                  scales[2],
                  scales[3]
                  ));
  bs_tb_log::info($sformatf(
                  "PERF share small: pool utilization %0.3f over %0d cycles (target 0.90), stream %0d overloaded at weight %0d",
                  utilization,
                  cycles1 - cycles0,
                  overload,
                  weights[overload]
                  ));
  if (utilization < 0.90)
    bs_tb_log::error($sformatf("pool utilization %0.3f below 0.90", utilization));
  env.end_test();
endtask
