// Frames cut short while points near their bottom are queued

// Blobs over the frame and two rows of blobs just above the cut. The cuts are at multiples
// of 60, so every cell size samples the last line received, and the store's flushed Haar
// row of the cut frame is the model's last Haar row of a whole frame of the same lines.
// The five lines before the cut are black, so the bottom rows hold no features.
function automatic bs_tb_frame cut_frame(int width, int height, int cut);
  bs_tb_frame frame = new(width, height, "cut");
  frame.fill(90.0);
  frame.add_random_blobs(width * height / 150, 1.5, 5.0);
  for (real x = 12.0; x < real'(width) - 12.0; x += 9.0) begin
    frame.add_blob(x, real'(cut) - 16.0, 1.6, 90.0);
    frame.add_blob(x + 4.5, real'(cut) - 22.5, 2.2, -70.0);
  end
  for (int y = cut - 5; y < cut; y++) begin
    for (int x = 0; x < width; x++) frame.level[y*width+x] = 0.0;
  end
  frame.finish();
  return frame;
endfunction

// The first lines of a frame, as the block processes a frame that ended early
function automatic bs_tb_frame frame_top(bs_tb_frame frame, int lines);
  bs_tb_frame part = new(frame.width, lines, {frame.name, "_top"});
  for (int i = 0; i < frame.width * lines; i++) part.pix[i] = frame.pix[i];
  return part;
endfunction

// Sends a frame cut at line cut by a short line or an early tuser, and runs the model on
// the lines received and, after an early tuser, on the whole frame that follows
task automatic send_cut(bs_tb_env env, int stream, bs_tb_frame frame, int cut, bit early_tuser,
                        int gap);
  bs_tb_camera_job job = env.make_job(stream, frame);
  bs_tb_camera_job part = new(frame_top(frame, cut), job.line_period);
  job.gap_before = gap;
  if (early_tuser) job.early_tuser_row = cut;
  else job.short_line_row = cut;
  env.frames_expected[stream] += early_tuser ? 2 : 1;
  env.model.run(stream, part);
  if (early_tuser) begin
    bs_tb_camera_job whole = new(frame, job.line_period);
    env.model.run(stream, whole);
  end
  env.cameras[stream].send(job);
endtask

// Records of a stream and frame within some lines above a line
function automatic int records_above(bs_tb_env env, int stream, int frame_num, int line,
                                     int lines);
  int count = 0;
  foreach (env.scoreboard.records[i]) begin
    bs_tb_record record = env.scoreboard.records[i];
    if (record.stream != stream || record.frame_num() != frame_num) continue;
    if (record.y() < line * 16 && record.y() >= (line - lines) * 16) count++;
  end
  return count;
endfunction

// Stream 0 is cut by an early tuser and then by a short line, stream 1 by an early tuser
// at a different width; the next frame follows at once, so that its rows are written while
// the cut frame's last points are still queued
task automatic test_cut_frames(bs_tb_env env);
  int widths[2] = '{128, 192};
  int heights[2] = '{160, 96};
  int cuts[2] = '{120, 60};
  int frame_num[2] = '{0, 0};
  int cut_frames[2][$];
  env.reset_dut();
  env.irq_monitor.check_on_frame_done = 1'b1;
  for (int k = 0; k < 2; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, widths[k], heights[k], 2);
    cfg.max_pts = 400;
    cfg.ring_size = 256;
    cfg.fit_window();
    env.configure(k, cfg);
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_ROW_LOST] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
  end

  for (int k = 0; k < 2; k++) begin
    bs_tb_frame frame = cut_frame(widths[k], heights[k], cuts[k]);
    send_cut(env, k, frame, cuts[k], 1'b1, frame_gap(env.cfg[k]));
    cut_frames[k].push_back(frame_num[k]);
    frame_num[k] += 2;
  end
  begin
    bs_tb_frame frame = cut_frame(widths[0], heights[0], cuts[0]);
    send_cut(env, 0, frame, cuts[0], 1'b0, 3 * env.cfg[0].line_period);
    cut_frames[0].push_back(frame_num[0]);
    frame_num[0]++;
  end
  for (int k = 0; k < 2; k++) begin
    env.send_frame(k, cut_frame(widths[k], heights[k], heights[k] - 8),
                   3 * env.cfg[k].line_period);
  end
  env.finish_checks();

  // The bottom points of every cut frame reached the output, and none of them is lost
  // without a reason
  for (int k = 0; k < 2; k++) begin
    bs_tb_stats stats = env.last_stats[k];
    foreach (cut_frames[k][i]) begin
      int count = records_above(env, k, cut_frames[k][i], cuts[k], 40);
      bs_tb_log::info($sformatf(
                      "CUT stream %0d frame %0d cut at line %0d: %0d records within 40 lines of the cut",
                      k,
                      cut_frames[k][i],
                      cuts[k],
                      count
                      ));
      if (count == 0)
        bs_tb_log::error($sformatf(
                         "stream %0d frame %0d: no record from the lines above the cut",
                         k,
                         cut_frames[k][i]
                         ));
    end
    if (stats != null)
      bs_tb_log::info($sformatf(
                      "CUT stream %0d: %0d emitted, dropped %0d (DEADLINE %0d, ROW_LOST %0d, STALE %0d), ingress errors %0d",
                      k,
                      stats.emitted,
                      stats.dropped(),
                      stats.drop[DROP_DEADLINE],
                      stats.drop[DROP_ROW_LOST],
                      stats.drop[DROP_STALE],
                      stats.ingress_err
                      ));
    if (stats != null && stats.ingress_err != cut_frames[k].size())
      bs_tb_log::error($sformatf(
                       "stream %0d counted %0d ingress errors for %0d cut frames",
                       k,
                       stats.ingress_err,
                       cut_frames[k].size()
                       ));
  end
  env.end_test();
endtask
