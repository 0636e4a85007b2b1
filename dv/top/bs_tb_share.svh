// Fair share under overload

// Grid of the share runs: candidates of every stream spread over 8 row bands
localparam int SHARE_GRID_X = 4;
localparam int SHARE_GRID_Y = 8;

// Cycles per descriptor of one engine that the shares are computed from
localparam int SHARE_ENGINE_CYCLES = 640;

// One stream is offered five times its weighted share and the others up to their own shares,
// with the overloaded stream at the weight given by +overload (a stream index).
task automatic test_share(bs_tb_env env);
  int weights[4] = '{3, 1, 2, 2};
  int width = env.build.max_width < 320 ? env.build.max_width : 320;
  int height = 128;
  int frames = 5;
  int overload = 0;
  int total_weight = 0;
  int cells = SHARE_GRID_X * SHARE_GRID_Y;
  int share[4];
  int offered[4];
  int line_period;
  int pool_points;
  longint cycles0;
  longint cycles1;
  longint busy0[4];
  longint busy1[4];
  real utilization = 0.0;
  void'($value$plusargs("overload=%d", overload));
  void'($value$plusargs("frames=%d", frames));
  if (overload >= env.build.num_streams) bs_tb_log::fatal("+overload names no stream");
  env.reset_dut();
  env.mem.b_lat_min = 300;
  env.mem.b_lat_max = 300;
  env.allow_drop[overload][DROP_DEADLINE] = 1'b1;
  env.allow_drop[overload][DROP_STALE] = 1'b1;

  // Shares of the pool over one frame period, rounded to whole points per cell
  line_period = line_period_for(env, width, env.build.num_streams);
  pool_points = (height + 16) * line_period * env.build.num_engines / SHARE_ENGINE_CYCLES;
  for (int k = 0; k < env.build.num_streams; k++) total_weight += weights[k];
  for (int k = 0; k < env.build.num_streams; k++) begin
    share[k] = pool_points * weights[k] / total_weight;
    if (k == overload) offered[k] = (5 * share[k] + cells - 1) / cells * cells;
    else offered[k] = share[k] / cells * cells;
  end

  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, width, height, env.build.num_streams);
    cfg.line_period = line_period;
    cfg.weight = weights[k];
    cfg.max_pts = offered[k];
    cfg.min_pts = offered[k];
    cfg.grid_x = SHARE_GRID_X;
    cfg.grid_y = SHARE_GRID_Y;
    cfg.ring_size = 1024;
    cfg.fit_window();
    if (k == overload) begin
      cfg.th_init = 32'h1_0000;
      cfg.th_min  = cfg.th_init;
      cfg.th_max  = cfg.th_init;
    end
    env.configure(k, cfg);
    bs_tb_log::info($sformatf(
                    "SHARE stream %0d weight %0d: share %0d points per frame of %0d, offered up to %0d",
                    k,
                    weights[k],
                    share[k],
                    pool_points,
                    offered[k]
                    ));
  end

  // Frames of every stream start together, so that the pool sees all four at once
  for (int f = 0; f < frames; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      bs_tb_frame frame = bs_tb_frame::texture(width, height);
      env.send_frame(k, frame, frame_gap(env.cfg[k]));
    end
  end

  // Steady state: from the start of the second frame to the last line of the last one
  while (env.cameras[overload].frames_started < 2) env.wait_cycles(100);
  read_busy(env, cycles0, busy0);
  while (env.cameras[overload].history.size() < frames) env.wait_cycles(100);
  read_busy(env, cycles1, busy1);
  for (int e = 0; e < env.build.num_engines; e++) begin
    real engine = real'(busy1[e] - busy0[e]) / real'(cycles1 - cycles0);
    bs_tb_log::info($sformatf("SHARE engine %0d utilization %0.3f", e, engine));
    utilization += engine;
  end
  utilization /= real'(env.build.num_engines);
  env.finish_checks();

  // Figures per stream
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stats stats = env.last_stats[k];
    if (stats == null) continue;
    bs_tb_log::info($sformatf(
                    "SHARE stream %0d weight %0d%s: share %0d, admitted %0.1f, emitted %0.1f per frame, dropped %0d, queue-full rejections %0d",
                    k,
                    weights[k],
                    (k == overload) ? " overloaded" : "",
                    share[k],
                    real'(stats.admitted) / real'(frames),
                    real'(stats.emitted) / real'(frames),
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
    if (k == overload && stats.admitted + stats.rej_queue < 5 * frames * share[k])
      bs_tb_log::error($sformatf(
                       "overloaded stream %0d offered %0d points past the caps, five shares of %0d frames are %0d",
                       k,
                       stats.admitted + stats.rej_queue,
                       frames,
                       5 * frames * share[k]
                       ));
  end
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
