// Dense maxima: the suppression hold, and admission with full queues and caps together

// An 8 x 8 tile whose maxima alternate between scales 0 and 1 at every even column of some
// rows, with octave 2 maxima on top, so that such a row brings more queue entries than it
// has beats. It was found by a search over tile values for the most maxima in one detector
// row.
localparam int DENSE_TILE[8][8] = '{
    '{161, 88, 189, 87, 119, 65, 255, 37},
    '{89, 113, 173, 192, 225, 164, 188, 226},
    '{175, 92, 0, 120, 190, 141, 81, 61},
    '{176, 0, 137, 0, 169, 49, 197, 113},
    '{93, 180, 14, 166, 244, 129, 182, 147},
    '{233, 134, 201, 221, 110, 43, 255, 255},
    '{96, 58, 173, 65, 22, 86, 233, 109},
    '{85, 91, 153, 7, 225, 24, 51, 91}
};

// One stream's dense row adds too few entries to the suppression queue to raise the hold.
// Every stream sends the tile at the widest frame on the same line timing, so that the
// detector runs their dense rows back to back. A frame of generated texture follows on
// every stream.
static task automatic test_nms_hold(bs_tb_env env);
  int width = env.build.max_width < 1280 ? env.build.max_width : 1280;
  int height = 64;
  int period = env.build.num_streams * row_cycles(env, width) + 256;
  int unsigned raised = nms_hold_raised;
  longint unsigned held = nms_hold_cycles;
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, width, height, env.build.num_streams);
    cfg.line_period = period;
    cfg.th_init = 32'h1000;
    cfg.th_min = cfg.th_init;
    cfg.th_max = cfg.th_init;
    cfg.max_pts = 16;
    cfg.ring_size = 64;
    cfg.fit_window();
    env.configure(k, cfg);
  end
  bs_tb_log::info($sformatf("HOLD %0d streams of %0d x %0d, line period %0d", env.build.num_streams,
                            width, height, period));

  for (int k = 0; k < env.build.num_streams; k++)
    env.send_frame(k, bs_tb_frame::tiled(width, height, DENSE_TILE, 8, 8, "dense"), 200);
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_frame frame = bs_tb_frame::generate_frame(
        env.build_dir, "texture", width, height, 5000 + k
    );
    env.send_frame(k, frame, frame_gap(env.cfg[k]));
  end
  env.finish_checks();

  raised = nms_hold_raised - raised;
  held = nms_hold_cycles - held;
  bs_tb_log::info($sformatf("HOLD raised %0d times, high for %0d cycles", raised, held));
  if (raised == 0) bs_tb_log::error("the suppression hold was never raised");
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stats stats = env.last_stats[k];
    if (stats == null) continue;
    if (stats.ingress_err != 0 || stats.timing_err != 0 || stats.overrun_err != 0)
      bs_tb_log::error($sformatf(
                       "stream %0d counted ingress %0d, timing %0d, overrun %0d errors",
                       k,
                       stats.ingress_err,
                       stats.timing_err,
                       stats.overrun_err
                       ));
  end
  env.end_test();
endtask

// One stream of dots three pixels apart, so that about 99 candidates of scale 0 arrive with
// every third detector row. The first of them fill the scale's queue before any is ready
// for dispatch, three cells reach their cap and the fourth keeps being rejected by the
// full queue until the engine takes points. Its later admissions then reach the frame cap.
static task automatic test_caps_queue(bs_tb_env env);
  int frames = 2;
  longint unsigned first_line[int];
  bs_tb_stats stats;
  bs_tb_stream_cfg cfg;
  env.reset_dut();
  cfg = std_cfg(env, 0, 320, 64, 1);
  cfg.line_period = 2600;
  cfg.grid_x = 4;
  cfg.grid_y = 1;
  cfg.max_pts = 78;
  cfg.th_init = 32'h1000;
  cfg.th_min = cfg.th_init;
  cfg.th_max = cfg.th_init;
  cfg.ring_size = 128;
  cfg.fit_window();
  env.configure(0, cfg);
  for (int f = 0; f < frames; f++)
    env.send_frame(0, bs_tb_frame::dots(cfg.width, cfg.height, 3), frame_gap(cfg));
  env.finish_checks();

  stats = env.last_stats[0];
  if (stats == null) begin
    bs_tb_log::error("no statistics of stream 0");
  end else begin
    if (stats.rej_cell == 0 || stats.rej_frame == 0 || stats.rej_queue == 0)
      bs_tb_log::error($sformatf("not every rejection reason was reached: %s", stats.sprint()));
    foreach (env.cameras[0].history[f]) first_line[f] = env.cameras[0].history[f].first_line_cycle;
    env.scoreboard.replay_admission(0, stats, env.build.queue_depth, first_line, cfg.line_period,
                                    cfg.height);
  end
  env.end_test();
endtask
