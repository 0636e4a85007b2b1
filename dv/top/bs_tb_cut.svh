// Frames cut short while points near their bottom are queued

// Blobs over the frame and two rows of blobs just above the cut. The cuts are at multiples
// of 60, so every cell size samples the last line received, and the store's flushed Haar
// row of the cut frame is the model's last Haar row of a whole frame of the same lines.
// The five lines before the cut are black, so the bottom rows hold no features.
static function automatic bs_tb_frame cut_frame(int width, int height, int cut);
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
static function automatic bs_tb_frame frame_top(bs_tb_frame frame, int lines);
  bs_tb_frame part = new(frame.width, lines, {frame.name, "_top"});
  for (int i = 0; i < frame.width * lines; i++) part.pix[i] = frame.pix[i];
  return part;
endfunction

// Sends a frame cut at line cut by a short line or an early tuser, and runs the model on
// the lines received and, after an early tuser, on the whole frame that follows
static task automatic send_cut(bs_tb_env env, int stream, bs_tb_frame frame, int cut, bit early_tuser,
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
static function automatic int records_above(bs_tb_env env, int stream, int frame_num, int line,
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
static task automatic test_cut_frames(bs_tb_env env);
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

// A frame of a few beats: one line that ends short, with its line starts as close as the
// camera allows
static function automatic bs_tb_camera_job short_job(bs_tb_env env, int width, int lines, int gap);
  bs_tb_camera_job job = env.make_job(0, bs_tb_frame::flat(width, lines + 1), 2);
  job.gap_before = gap;
  job.short_line_row = lines;
  job.last_row = lines;
  if (lines > 0) job.line_period = width;
  return job;
endfunction

`ifdef BS_TB_TLM
// The frame table of stream 0's stores against the model of the Haar side's end places.
// Frame 0 is the wide cut frame, and every later frame has the narrow settings.
static function automatic void check_store_ends(bs_tb_env env, bs_tlm_pkg::bs_tlm_store_ends ends,
                                                int narrow_height = 32);
  bs_tb_store_token_t tokens[$] = bs_tb_store_log::tokens[0];
  bs_tb_table_change_t bases[$] = bs_tb_store_log::bases[0];
  bs_tb_table_change_t closures[$] = bs_tb_store_log::closures[0];
  bit explained[int];
  int scales = env.build.octave2_en ? 4 : 2;
  foreach (tokens[i]) begin
    bs_pkg::bs_tok_t tok = tokens[i].tok;
    if (!tok.eof) begin
      int width = 64;
      int height = narrow_height;
      if (tok.frame_num == 0) begin
        width = env.build.max_width < 1280 ? env.build.max_width : 1280;
        height = 64;
      end
      ends.start(int'(tok.frame_num), int'(tok.frame), width, height, longint'(tokens[i].cycle));
    end else begin
      ends.finish(int'(tok.rows), longint'(tokens[i].cycle));
    end
  end
  ends.run();
  bs_tb_log::info($sformatf("ENDS %0d tokens, %0d frame bases and %0d closures seen at the store",
                            tokens.size(), bases.size(), closures.size()));

  foreach (ends.frames[i]) begin
    bs_tlm_pkg::bs_tlm_store_frame frame = ends.frames[i];
    for (int sc = 0; sc < scales; sc++) begin
      bit based = 1'b0;
      int closed = -1;
      bs_tb_log::info($sformatf(
                      "ENDS frame %0d scale %0d tag %0d: fbase %0d, Rf %0d, %s, last_seq %0d, closed from %0d..%0d%s",
                      frame.frame_num,
                      sc,
                      frame.tag,
                      frame.fbase[sc],
                      frame.rf[sc],
                      frame.kind_name(sc),
                      frame.last_seq[sc],
                      frame.close_first[sc],
                      frame.close_last[sc],
                      frame.visible[sc] ? "" : ", not visible"
                      ));

      // The frame base shows two cycles after the start token
      foreach (bases[j]) begin
        bs_tb_table_change_t change = bases[j];
        if (change.scale == sc && change.tag == frame.tag && change.value == frame.fbase[sc] &&
            change.cycle >= frame.sof_cycle && change.cycle <= frame.sof_cycle + 4)
          based = 1'b1;
      end
      if (!based)
        bs_tb_log::error($sformatf("stream 0 frame %0d scale %0d: fbase %0d not published after its start token in cycle %0d",
                                   frame.frame_num, sc, frame.fbase[sc], frame.sof_cycle));
      if (!frame.ended || !frame.visible_certain[sc]) continue;

      // A visible closure, or none where the tag names a later frame by then
      foreach (closures[j]) begin
        bs_tb_table_change_t change = closures[j];
        if (change.scale != sc || change.tag != frame.tag) continue;
        if (change.cycle + 1 < frame.close_first[sc] || change.cycle > frame.close_last[sc] + 1)
          continue;
        if (change.value != (frame.last_seq[sc] & 16'hffff)) continue;
        closed = int'(change.cycle);
        explained[j] = 1'b1;
      end
      if (frame.visible[sc] && closed < 0)
        bs_tb_log::error($sformatf(
                         "stream 0 frame %0d scale %0d (%s): no closure with last_seq %0d in cycles %0d to %0d",
                         frame.frame_num,
                         sc,
                         frame.kind_name(sc),
                         frame.last_seq[sc],
                         frame.close_first[sc],
                         frame.close_last[sc]
                         ));
      if (!frame.visible[sc] && closed >= 0)
        bs_tb_log::error($sformatf(
                         "stream 0 frame %0d scale %0d: closed in cycle %0d although tag %0d names a later frame",
                         frame.frame_num,
                         sc,
                         closed,
                         frame.tag
                         ));
    end
  end

  // Every closure seen belongs to a frame of the model
  foreach (closures[j]) begin
    bs_tb_table_change_t change = closures[j];
    bit uncertain = 1'b0;
    if (explained.exists(j) || change.scale >= scales) continue;
    foreach (ends.frames[i])
      if (ends.frames[i].tag == change.tag && !ends.frames[i].visible_certain[change.scale])
        uncertain = 1'b1;
    if (!uncertain)
      bs_tb_log::error($sformatf(
                       "stream 0 scale %0d: closure of tag %0d with last_seq %0d in cycle %0d that no frame explains",
                       change.scale,
                       change.tag,
                       change.value,
                       change.cycle
                       ));
  end
endfunction
`endif

`ifdef BS_TB_TLM
// Needed rows past the last live row of the frame's store at the point's scale
static function automatic bit reads_lost(bs_tlm_pkg::bs_tlm_store_frame frame,
                                  bs_tlm_pkg::bs_tlm_point point);
  return point.haar_row_max > frame.last_haar_row(point.scale) ||
      point.sii_row_max > frame.rf[point.scale] - 1;
endfunction

// Records and ROW_LOST aborts of the cut frame against the rows each point reads. Once a
// later frame with the same tag has started at the store, the tag names that frame, so an
// abort after it proves nothing and is only counted.
static function automatic void check_cut_points(bs_tb_env env, bs_tlm_pkg::bs_tlm_store_ends ends,
                                         bs_tlm_pkg::bs_tlm_point points[$]);
  bs_tlm_pkg::bs_tlm_store_frame cut = null;
  bs_tlm_pkg::bs_tlm_point by_key[string];
  bs_tb_abort_t aborts[$] = bs_tb_store_log::aborts;
  longint unsigned reuse = '1;
  int emitted = 0;
  int aborted = 0;
  int aborted_early = 0;
  int aborted_live = 0;
  int predicted_lost = 0;
  foreach (ends.frames[i]) begin
    if (ends.frames[i].frame_num == 0) cut = ends.frames[i];
    else if (ends.frames[i].tag == 0 && reuse == '1)
      reuse = longint'(ends.frames[i].sof_cycle) + 2;
  end
  if (cut == null) begin
    bs_tb_log::error("stream 0: no start token of the cut frame at the store");
    return;
  end
  foreach (points[i]) begin
    by_key[$sformatf("%0d/%0d/%0d", points[i].scale, points[i].x, points[i].y)] = points[i];
    if (!points[i].capped && reads_lost(cut, points[i])) predicted_lost++;
  end

  foreach (env.scoreboard.records[i]) begin
    bs_tb_record record = env.scoreboard.records[i];
    string key = $sformatf("%0d/%0d/%0d", record.scale(), record.x(), record.y());
    if (record.stream != 0 || record.frame_num() != 0) continue;
    emitted++;
    if (by_key.exists(key) && reads_lost(cut, by_key[key]))
      bs_tb_log::error($sformatf(
                       "record of a point that reads Haar row %0d and SII row %0d, past the live rows of the cut frame: %s",
                       by_key[key].haar_row_max,
                       by_key[key].sii_row_max,
                       record.sprint()
                       ));
  end

  foreach (aborts[i]) begin
    bs_tb_abort_t item = aborts[i];
    string key = $sformatf("%0d/%0d/%0d", item.point.scale, item.point.x, item.point.y);
    string where = $sformatf("stream %0d frame %0d scale %0d x %0.4f y %0.4f, dispatched in cycle %0d and aborted in cycle %0d",
                             item.point.stream, item.point.frame_num, item.point.scale,
                             real'(item.point.x) / 16.0, real'(item.point.y) / 16.0,
                             item.dispatch_cycle, item.abort_cycle);
    if (item.point.stream != 0 || item.point.frame_num != 0) begin
      bs_tb_log::error({"ROW_LOST outside the cut frame: ", where});
      continue;
    end
    aborted++;
    if (!by_key.exists(key)) begin
      bs_tb_log::error({"ROW_LOST of a point the model does not know: ", where});
      continue;
    end
    if (item.abort_cycle >= reuse) begin
      if (!reads_lost(cut, by_key[key])) aborted_live++;
      continue;
    end
    aborted_early++;
    if (!reads_lost(cut, by_key[key]))
      bs_tb_log::error($sformatf("ROW_LOST although every row it reads is live (Haar row %0d, SII row %0d): %s",
                                 by_key[key].haar_row_max, by_key[key].sii_row_max, where));
  end
  bs_tb_log::info($sformatf(
                  "CUT cut frame: %0d candidates, %0d admitted by the model read a lost row, %0d records, %0d ROW_LOST (%0d before its tag named a later frame in cycle %0d, %0d after it with every row live)",
                  points.size(),
                  predicted_lost,
                  emitted,
                  aborted,
                  aborted_early,
                  reuse,
                  aborted_live
                  ));
endfunction
`endif

// Stream 0 cuts a wide frame at line 60 with a short line, and then, while the detector
// still finishes that frame's last rows, starts five frames of a few beats (the fourth a
// 64-pixel frame with two complete lines). The first one fills the detector's token queue
// to three, so the ingress refuses the other four, each with one ingress error. Nothing
// follows on stream 0 for several frame times, and the other three streams run whole
// frames throughout.
static task automatic test_cut_displaced(bs_tb_env env);
  int width = env.build.max_width < 1280 ? env.build.max_width : 1280;
  int height = 64;
  int cut = 60;
  int quiet_frames = 3;
  int short_frames = 5;
  int accepted = 0;
  int line_starts = 0;
  int tail_rows = 15;
  bs_tb_camera_job cut_job;
  bs_tb_camera_job last_job;
  bs_tb_run_flag others = new();
  bs_tb_stream_cfg wide;
  bs_tb_stream_cfg narrow;
  bs_tb_stats stats;
  longint unsigned burst_end;
  longint unsigned bound;
  longint unsigned quiet_end;
`ifdef BS_TB_TLM
  bs_tlm_pkg::bs_tlm_point cut_points[$];
  bs_tlm_pkg::bs_tlm_store_ends ends = new(0);
`endif
  void'($value$plusargs("quiet_frames=%d", quiet_frames));
  env.reset_dut();
  bs_tb_store_log::clear();
  env.irq_monitor.check_on_frame_done = 1'b1;
  env.allow_drop[0][DROP_DEADLINE] = 1'b1;
  env.allow_drop[0][DROP_ROW_LOST] = 1'b1;
  env.allow_drop[0][DROP_STALE] = 1'b1;
  if (!env.model.enabled) bs_tb_log::fatal("top_cut_displaced needs +tlm");
  if (!bs_tb_store_log::has("int_if", 0) || !bs_tb_store_log::has("wm_if", 0))
    bs_tb_log::fatal("no probe on int_if[0] or wm_if[0] of bs_top");
  for (int e = 0; e < env.build.num_engines; e++)
    if (!bs_tb_store_log::has("disp_if", e))
      bs_tb_log::fatal($sformatf("no probe on disp_if[%0d] of bs_top", e));

  // Both settings of stream 0 share the ring and the line period, so that the narrow bank
  // leaves the deadlines of the cut frame's points as they are
  wide = std_cfg(env, 0, width, height, 4);
  wide.max_pts = 150;
  wide.ring_size = 256;
  wide.fit_window();
  narrow = std_cfg(env, 0, 64, 32, 4);
  narrow.line_period = wide.line_period;
  narrow.max_pts = 150;
  narrow.ring_size = 256;
  narrow.fit_window();
  bound = 64'(30 * wide.line_period);

  // The other streams at twice their usual line period, whole frames back to back
  for (int k = 1; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, stream_width(env, k), 96, 4);
    cfg.line_period = 2 * cfg.line_period;
    cfg.max_pts = max_pts_for(env, cfg, 4);
    env.configure(k, cfg);
  end
  env.configure(0, wide);
  for (int k = 1; k < env.build.num_streams; k++) begin
    fork
      automatic int stream = k;
      automatic bs_tb_run_flag flag = others;
      begin
        while (flag.running) begin
          int w = env.cfg[stream].width;
          env.send_frame(stream, bs_tb_frame::blobs(w, 96, w * 96 / 200),
                         frame_gap(env.cfg[stream]));
          env.cameras[stream].wait_idle();
        end
        flag.stopped++;
      end
    join_none
  end

  // The cut frame, then the narrow settings for the frames that follow it
  begin
    bs_tb_frame frame = cut_frame(width, height, cut);
    bs_tb_camera_job job = env.make_job(0, frame);
    bs_tb_camera_job part = new(frame_top(frame, cut), job.line_period);
    job.gap_before = 4000;
    job.short_line_row = cut;
    job.last_row = cut;
    env.frames_expected[0]++;
    env.model.run(0, part);
`ifdef BS_TB_TLM
    cut_points = env.model.models[0].last_points;
`endif
    env.cameras[0].send(job);
    cut_job = job;
  end
  env.configure(0, narrow);
  env.model.hold_end(0);

  // Four frames that end in their first line and one 64-pixel frame with two complete lines
  for (int i = 1; i <= short_frames; i++) begin
    bs_tb_camera_job job = (i == 4) ? short_job(env, 64, 2, 0) : short_job(env, 4, 0, i == 1 ? 8 : 0);
    if (env.model.start_frame(0)) begin
      env.frames_expected[0]++;
      env.model.run_empty(0);
      accepted++;
      line_starts += (i == 4) ? 3 : 1;
    end
    env.cameras[0].send(job);
    last_job = job;
  end
  env.cameras[0].wait_idle();
  burst_end = env.sys.cycle;
  bs_tb_log::info($sformatf("CUT five short frames ended by cycle %0d, %0d accepted by the model",
                            burst_end, accepted));

  // The model's refusals need the last short frame to start while the detector still has
  // rows of the cut frame left. After the short line it has the last 15 rows to do, at
  // least width / lanes cycles each.
  if (last_job.first_line_cycle >= cut_job.eof_cycle +
      64'(tail_rows * width / env.build.det_lanes))
    bs_tb_log::error($sformatf(
                     "stimulus: the last short frame started in cycle %0d, %0d cycles after the cut, when the detector may have finished the cut frame",
                     last_job.first_line_cycle,
                     last_job.first_line_cycle - cut_job.eof_cycle
                     ));

  // Every frame of stream 0 done and every point resolved within the bound, then quiet
  forever begin
    env.wait_cycles(500);
    env.regs.bs_stream_stats(0, stats);
    if (stats.frames >= 1 + accepted && stats.in_flight() == 0) begin
      bs_tb_log::info($sformatf("CUT stream 0 settled %0d cycles after the burst: %s",
                                env.sys.cycle - burst_end, stats.sprint()));
      break;
    end
    if (env.sys.cycle > burst_end + bound) begin
      bs_tb_log::error($sformatf(
                       "stream 0 not settled %0d cycles (30 line periods) after the burst: %s",
                       bound,
                       stats.sprint()
                       ));
      break;
    end
  end
  env.model.drained(0);
  quiet_end = burst_end + 64'(quiet_frames) * 64'(narrow.height * narrow.line_period +
                                                   frame_gap(narrow));
  while (env.sys.cycle < quiet_end) env.wait_cycles(1000);
  env.regs.bs_stream_stats(0, stats);
  if (stats.frames != 1 + accepted)
    bs_tb_log::error($sformatf("stream 0 reports %0d frames done after the quiet time, expected %0d",
                               stats.frames, 1 + accepted));

  // A whole narrow frame, then the other streams stop
  env.send_frame(0, bs_tb_frame::blobs(64, 32, 12), frame_gap(narrow));
  env.cameras[0].wait_idle();
  others.running = 1'b0;
  while (others.stopped < env.build.num_streams - 1) env.wait_cycles(1000);
  env.finish_checks();

  // Statistics of the cuts: one ingress error for the cut and one for every short frame,
  // taken or refused, and a line period violation for every line of a short frame taken
  stats = env.last_stats[0];
  if (stats != null) begin
    if (stats.ingress_err != 1 + short_frames)
      bs_tb_log::error($sformatf("stream 0 counted %0d ingress errors, expected %0d",
                                 stats.ingress_err, 1 + short_frames));
    if (stats.timing_err != line_starts)
      bs_tb_log::error($sformatf("stream 0 counted %0d line period violations, expected %0d",
                                 stats.timing_err, line_starts));
  end
  for (int k = 1; k < env.build.num_streams; k++) begin
    if (env.last_stats[k] != null && (env.last_stats[k].rej_queue != 0 ||
                                      env.last_stats[k].dropped() != 0))
      bs_tb_log::error($sformatf("stream %0d lost points: %s", k, env.last_stats[k].sprint()));
  end

`ifdef BS_TB_TLM
  check_store_ends(env, ends);
  check_cut_points(env, ends, cut_points);
`endif
  env.end_test();
endtask

// A frame of one line of a few beats, some line periods of its settings from the line
// before it. With open set its line has no tlast, so the next frame's tuser ends it.
static task automatic send_few_beats(bs_tb_env env, bs_tb_stream_cfg setting, int periods,
                                     bit open, int gap, ref bs_tb_camera_job jobs[$]);
  bs_tb_camera_job job = env.make_job(0, bs_tb_frame::flat(4, 1),
                                      periods * setting.line_period);
  job.gap_before = gap;
  job.last_row = 0;
  if (open) job.no_tlast_row = 0;
  else job.short_line_row = 0;
  env.frames_expected[0]++;
  env.model.run_empty(0);
  env.cameras[0].send(job);
  jobs.push_back(job);
endtask

// Stream 0 cuts a 1,280-pixel frame after 20 lines with the tuser of a frame of two beats.
// The cut comes before the frame's first detector row, so its end token leaves the
// detector at once and no later frame is refused. Four more short frames follow, each two
// line periods after the one before, and all five end during the replay of the cut frame's
// last Haar row at s0 = 2. The fourth one's line has no tlast, so its end comes with the
// fifth one's tuser as the fourth waiting end, and the fifth one's short line two beats
// later displaces it. The first short frame runs at the cut frame's detector row time and
// the others at 64 cycles, so that no line start breaks the line period, the blanking of
// two line periods or the period rule at a width change. A whole 64-pixel frame follows.
// +periods=1 puts the short frames one line period apart, against the blanking rule.
// The store probes on bs_int_if[0] and bs_wm_if[0] (tok, closed, last_seq) show the
// displaced frame's closure.
static task automatic test_cut_displace_store(bs_tb_env env);
  int width = 1280;
  int cut = 20;
  int short_frames = 5;
  int displaced_num = 4;
  int periods = 2;
  bs_tb_stream_cfg wide;
  bs_tb_stream_cfg slow;
  bs_tb_stream_cfg fast;
  bs_tb_stream_cfg relaxed;
  bs_tb_camera_job cut_job;
  bs_tb_camera_job jobs[$];
  bs_tb_stats stats;
  logic [31:0] epoch;
  longint unsigned poll_end;
`ifdef BS_TB_TLM
  bs_tlm_pkg::bs_tlm_point cut_points[$];
  bs_tlm_pkg::bs_tlm_store_ends ends = new(0);
`endif
  void'($value$plusargs("periods=%d", periods));
  env.reset_dut();
  bs_tb_store_log::clear();
  env.irq_monitor.check_on_frame_done = 1'b1;
  if (!env.model.enabled) bs_tb_log::fatal("top_cut_displace_store needs +tlm");
  if (env.build.max_width < width)
    bs_tb_log::fatal($sformatf("top_cut_displace_store needs MAX_WIDTH %0d, the build has %0d",
                               width, env.build.max_width));
  if (!bs_tb_store_log::has("int_if", 0) || !bs_tb_store_log::has("wm_if", 0))
    bs_tb_log::fatal("no probe on int_if[0] or wm_if[0] of bs_top");
  for (int e = 0; e < env.build.num_engines; e++)
    if (!bs_tb_store_log::has("disp_if", e))
      bs_tb_log::fatal($sformatf("no probe on disp_if[%0d] of bs_top", e));

  // Four settings on one ring
  wide = std_cfg(env, 0, width, 64, 1);
  wide.line_period = width;
  wide.ring_size = 256;
  wide.fit_window();
  slow = std_cfg(env, 0, 64, 64, 1);
  slow.line_period = row_cycles(env, width);
  slow.ring_size = 256;
  slow.fit_window();
  fast = slow.copy();
  fast.line_period = 64;
  relaxed = slow.copy();
  relaxed.line_period = line_period_for(env, 64, 1);
  relaxed.max_pts = max_pts_for(env, relaxed, 1);

  // The cut frame, ended by the next job's tuser
  env.configure(0, wide);
  begin
    bs_tb_frame frame = bs_tb_frame::blobs(width, wide.height, width * wide.height / 200);
    bs_tb_camera_job part;
    cut_job = env.make_job(0, frame);
    part = new(frame_top(frame, cut), cut_job.line_period);
    cut_job.gap_before = 200;
    cut_job.last_row = cut - 1;
    env.frames_expected[0]++;
    env.model.run(0, part);
`ifdef BS_TB_TLM
    cut_points = env.model.models[0].last_points;
`endif
    env.cameras[0].send(cut_job);
  end

  // The first short frame takes the slow settings. Its gap keeps two of its line periods
  // after the cut frame's last line, which ends the job.
  env.configure(0, slow);
  send_few_beats(env, slow, periods, 1'b0, 2 * slow.line_period, jobs);

  // The fast settings are taken only once the slow ones have reached the output, so the
  // next frame waits for EPOCH to show both epochs equal
  env.configure(0, fast);
  poll_end = env.sys.cycle + 2000;
  forever begin
    env.regs.sread(0, SREG_EPOCH, epoch);
    if (epoch[1:0] == epoch[9:8]) break;
    if (env.sys.cycle > poll_end) begin
      bs_tb_log::error($sformatf("stream 0: output epoch %0d still behind ingest epoch %0d",
                                 epoch[9:8], epoch[1:0]));
      break;
    end
  end
  for (int i = 1; i < short_frames; i++)
    send_few_beats(env, fast, periods, i == short_frames - 2, 0, jobs);
  env.cameras[0].wait_idle();

  // A whole frame after the displacement, with points whose records show that the store's
  // rows are still in step
  env.configure(0, relaxed);
  env.send_frame(0, bs_tb_frame::blobs(64, relaxed.height, 40), frame_gap(relaxed));
  env.finish_checks();
  if (env.scoreboard.expected_total[0] == 0)
    bs_tb_log::error("stimulus: the model finds no candidate in the whole frame");

  // Stimulus: the line starts of the short frames and the replay window
  if (jobs[0].first_line_cycle < cut_job.eof_cycle + 64'(2 * slow.line_period))
    bs_tb_log::error($sformatf("stimulus: first short frame %0d cycles after the cut frame's job",
                               jobs[0].first_line_cycle - cut_job.eof_cycle));
  for (int i = 1; i < jobs.size(); i++) begin
    longint unsigned spacing = jobs[i].first_line_cycle - jobs[i-1].first_line_cycle;
    if (spacing < 64'(periods * fast.line_period))
      bs_tb_log::error($sformatf("stimulus: short frame %0d starts %0d cycles after the one before",
                                 i, spacing));
  end
  bs_tb_log::info($sformatf(
                  "CUT short frames start %0d, %0d, %0d and %0d cycles after the first, which cut the frame in cycle %0d",
                  jobs[1].first_line_cycle - jobs[0].first_line_cycle,
                  jobs[2].first_line_cycle - jobs[0].first_line_cycle,
                  jobs[3].first_line_cycle - jobs[0].first_line_cycle,
                  jobs[4].first_line_cycle - jobs[0].first_line_cycle,
                  jobs[0].first_line_cycle
                  ));

  // One ingress error for the cut and for each short frame
  stats = env.last_stats[0];
  if (stats != null) begin
    if (stats.ingress_err != 1 + short_frames)
      bs_tb_log::error($sformatf("stream 0 counted %0d ingress errors, expected %0d",
                                 stats.ingress_err, 1 + short_frames));
    if (stats.timing_err != 0)
      bs_tb_log::error($sformatf("stream 0 counted %0d line period violations, expected none",
                                 stats.timing_err));
  end

`ifdef BS_TB_TLM
  check_store_ends(env, ends, relaxed.height);
  check_cut_points(env, ends, cut_points);
  begin
    bs_tlm_pkg::bs_tlm_store_frame displaced = null;
    bs_tlm_pkg::bs_tlm_store_frame displacing = null;
    bs_tb_store_token_t tokens[$] = bs_tb_store_log::tokens[0];
    bs_tb_table_change_t closures[$] = bs_tb_store_log::closures[0];
    int starts = 0;
    int seen = -1;
    foreach (tokens[i]) if (!tokens[i].tok.eof) starts++;
    if (starts != 2 + short_frames)
      bs_tb_log::error($sformatf("stream 0: %0d start tokens at the store, expected %0d",
                                 starts, 2 + short_frames));
    foreach (ends.frames[i]) begin
      string kinds = "";
      for (int sc = 0; sc < 4; sc++)
        if (ends.frames[i].kind[sc] == bs_tlm_pkg::CLOSE_DISPLACED)
          kinds = {kinds, $sformatf(" %0d", sc)};
      if (kinds != "")
        bs_tb_log::info($sformatf("ENDS frame %0d displaced at scales%s", ends.frames[i].frame_num,
                                  kinds));
      if (ends.frames[i].frame_num == displaced_num) displaced = ends.frames[i];
      if (ends.frames[i].frame_num == displaced_num + 1) displacing = ends.frames[i];
    end

    // Closure of the displaced frame at s0 = 2, from +4 of the displacing token
    if (displaced == null || displacing == null || !displacing.ended) begin
      bs_tb_log::error($sformatf("stream 0: no end token of frame %0d or %0d at the store",
                                 displaced_num, displaced_num + 1));
    end else if (displaced.kind[0] != bs_tlm_pkg::CLOSE_DISPLACED || !displaced.kind_certain[0]) begin
      bs_tb_log::error($sformatf("stimulus: the model closes frame %0d at s0 = 2 as %s, not displaced",
                                 displaced.frame_num, displaced.kind_name(0)));
    end else begin
      foreach (closures[j]) begin
        bs_tb_table_change_t change = closures[j];
        if (change.scale == 0 && change.tag == displaced.tag &&
            change.value == (displaced.last_seq[0] & 16'hffff) &&
            change.cycle >= displacing.eof_cycle + 3 && change.cycle <= displacing.eof_cycle + 5)
          seen = int'(change.cycle - displacing.eof_cycle);
      end
      if (seen < 0)
        bs_tb_log::error($sformatf(
                         "stream 0 frame %0d: no closure with last_seq %0d at s0 = 2 within cycles +3 to +5 of the displacing end token in cycle %0d",
                         displaced.frame_num,
                         displaced.last_seq[0],
                         displacing.eof_cycle
                         ));
      else
        bs_tb_log::info($sformatf(
                        "CUT frame %0d displaced at s0 = 2: closed with last_seq %0d at +%0d of the end token of frame %0d",
                        displaced.frame_num,
                        displaced.last_seq[0],
                        seen,
                        displacing.frame_num
                        ));
    end
  end
`endif
  env.end_test();
endtask

// Expected points of a stream's frame at one scale that admission keeps
static function automatic int admitted_points(bs_tb_env env, int stream, int frame_num, int scale);
  int count = 0;
  foreach (env.scoreboard.expected[key]) begin
    bs_tb_expect point = env.scoreboard.expected[key];
    if (point.stream == stream && point.frame_num == frame_num && point.scale == scale &&
        !point.capped)
      count++;
  end
  return count;
endfunction

// Stream 0 cuts a 1,280-pixel frame after 20 lines with the tuser of a 64-pixel frame of
// six lines, whose three sampled lines at s0 = 2 queue about 100 Haar events behind the
// replay. Three frames of a few beats follow one line period apart, the last one without
// tlast, so its end comes with the tuser of a fifth frame that has two complete lines and
// a short third. That start finds four ends waiting at s0 = 2, and the scale refuses the
// fifth frame there. Every line start keeps the line period, and only the blanking and the
// frame height rules are broken. The other streams run whole frames throughout, and two
// whole frames of stream 0 follow once its queue has drained.
static task automatic test_cut_displace_events(bs_tb_env env);
  int width = 1280;
  int cut = 20;
  int first_lines = 6;
  int refused_num = 5;
  int whole_frames = 2;
  bs_tb_stream_cfg wide;
  bs_tb_stream_cfg narrow;
  bs_tb_stream_cfg relaxed;
  bs_tb_camera_job cut_job;
  bs_tb_camera_job jobs[$];
  bs_tb_run_flag others = new();
  bs_tb_stats stats;
  int whole_first;
`ifdef BS_TB_TLM
  bs_tlm_pkg::bs_tlm_point cut_points[$];
  bs_tlm_pkg::bs_tlm_store_ends ends = new(0);
`endif
  env.reset_dut();
  bs_tb_store_log::clear();
  env.irq_monitor.check_on_frame_done = 1'b1;
  env.allow_drop[0][DROP_ROW_LOST] = 1'b1;
  if (!env.model.enabled) bs_tb_log::fatal("top_cut_displace_events needs +tlm");
  if (env.build.max_width < width)
    bs_tb_log::fatal($sformatf("top_cut_displace_events needs MAX_WIDTH %0d, the build has %0d",
                               width, env.build.max_width));
  if (!bs_tb_store_log::has("int_if", 0) || !bs_tb_store_log::has("wm_if", 0))
    bs_tb_log::fatal("no probe on int_if[0] or wm_if[0] of bs_top");
  for (int e = 0; e < env.build.num_engines; e++)
    if (!bs_tb_store_log::has("disp_if", e))
      bs_tb_log::fatal($sformatf("no probe on disp_if[%0d] of bs_top", e));

  // Settings of stream 0 on one ring
  wide = std_cfg(env, 0, width, 64, 1);
  wide.line_period = width;
  wide.ring_size = 256;
  wide.fit_window();
  narrow = std_cfg(env, 0, 64, 64, 1);
  narrow.line_period = 64;
  narrow.ring_size = 256;
  narrow.fit_window();
  relaxed = narrow.copy();
  relaxed.line_period = line_period_for(env, 64, env.build.num_streams);
  relaxed.max_pts = max_pts_for(env, relaxed, env.build.num_streams);

  // The other streams at 64 pixels, so that a token of stream 0 waits at most one short
  // detector row, and at twice their usual line period
  for (int k = 1; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 64, 96, 4);
    cfg.line_period = 2 * cfg.line_period;
    cfg.max_pts = max_pts_for(env, cfg, 4);
    env.configure(k, cfg);
  end
  env.configure(0, wide);
  for (int k = 1; k < env.build.num_streams; k++) begin
    fork
      automatic int stream = k;
      automatic bs_tb_run_flag flag = others;
      begin
        while (flag.running) begin
          int w = env.cfg[stream].width;
          env.send_frame(stream, bs_tb_frame::blobs(w, 96, w * 96 / 200),
                         frame_gap(env.cfg[stream]));
          env.cameras[stream].wait_idle();
        end
        flag.stopped++;
      end
    join_none
  end

  // The cut frame, ended by the next frame's tuser
  begin
    bs_tb_frame frame = bs_tb_frame::blobs(width, wide.height, width * wide.height / 200);
    bs_tb_camera_job part;
    cut_job = env.make_job(0, frame);
    part = new(frame_top(frame, cut), cut_job.line_period);
    cut_job.gap_before = 4000;
    cut_job.last_row = cut - 1;
    env.frames_expected[0]++;
    env.model.run(0, part);
`ifdef BS_TB_TLM
    cut_points = env.model.models[0].last_points;
`endif
    env.cameras[0].send(cut_job);
  end
  env.configure(0, narrow);

  // The first frame after the cut: six complete lines, ended by the next tuser
  begin
    bs_tb_camera_job job = env.make_job(0, bs_tb_frame::blobs(64, narrow.height, 12),
                                        narrow.line_period);
    job.gap_before = 8;
    job.last_row = first_lines - 1;
    env.frames_expected[0]++;
    env.model.run_empty(0);
    env.cameras[0].send(job);
    jobs.push_back(job);
  end

  // Three frames of a few beats, the last one open, then the frame that is refused
  send_few_beats(env, narrow, 1, 1'b0, 0, jobs);
  send_few_beats(env, narrow, 1, 1'b0, 0, jobs);
  send_few_beats(env, narrow, 1, 1'b1, 0, jobs);
  begin
    bs_tb_camera_job job = env.make_job(0, bs_tb_frame::flat(64, 3), narrow.line_period);
    job.gap_before = 0;
    job.short_line_row = 2;
    job.last_row = 2;
    env.frames_expected[0]++;
    env.model.run_empty(0);
    env.cameras[0].send(job);
    jobs.push_back(job);
  end
  env.cameras[0].wait_idle();

  // Whole frames once the queue has drained
  env.configure(0, relaxed);
  whole_first = 2 + jobs.size() - 1;
  for (int i = 0; i < whole_frames; i++)
    env.send_frame(0, bs_tb_frame::blobs(64, relaxed.height, 40), frame_gap(relaxed));
  env.cameras[0].wait_idle();
  others.running = 1'b0;
  while (others.stopped < env.build.num_streams - 1) env.wait_cycles(1000);
  env.finish_checks();

  // Stimulus: line starts at least one line period apart, and the schedule relative to the cut
  for (int i = 1; i < jobs.size(); i++) begin
    longint unsigned spacing = jobs[i].first_line_cycle - jobs[i-1].first_line_cycle;
    if (i > 1 && spacing < 64'(narrow.line_period))
      bs_tb_log::error($sformatf("stimulus: frame %0d starts %0d cycles after the one before",
                                 i + 1, spacing));
  end
  bs_tb_log::info($sformatf(
                  "CUT frames 2 to 5 start %0d, %0d, %0d and %0d cycles after the first, which cut the frame in cycle %0d",
                  jobs[1].first_line_cycle - jobs[0].first_line_cycle,
                  jobs[2].first_line_cycle - jobs[0].first_line_cycle,
                  jobs[3].first_line_cycle - jobs[0].first_line_cycle,
                  jobs[4].first_line_cycle - jobs[0].first_line_cycle,
                  jobs[0].first_line_cycle
                  ));

  // Ingress counts: one error for the cut and one for each frame after it, no refusal by
  // the detector's token places and no early line
  stats = env.last_stats[0];
  if (stats != null) begin
    if (stats.ingress_err != 1 + jobs.size())
      bs_tb_log::error($sformatf("stream 0 counted %0d ingress errors, expected %0d",
                                 stats.ingress_err, 1 + jobs.size()));
    if (stats.timing_err != 0)
      bs_tb_log::error($sformatf("stream 0 counted %0d line period violations, expected none",
                                 stats.timing_err));
    if (stats.overrun_err != 0)
      bs_tb_log::error($sformatf("stream 0 counted %0d detector overruns, expected none",
                                 stats.overrun_err));
  end
  for (int k = 1; k < env.build.num_streams; k++) begin
    if (env.last_stats[k] != null && (env.last_stats[k].rej_queue != 0 ||
                                      env.last_stats[k].dropped() != 0))
      bs_tb_log::error($sformatf("stream %0d lost points: %s", k, env.last_stats[k].sprint()));
  end

  // The first whole frame after the burst has every record the model admits
  begin
    int expected = 0;
    int seen = 0;
    int scales = env.build.octave2_en ? 4 : 2;
    for (int sc = 0; sc < scales; sc++) expected += admitted_points(env, 0, whole_first, sc);
    foreach (env.scoreboard.records[i])
      if (env.scoreboard.records[i].stream == 0 &&
          env.scoreboard.records[i].frame_num() == whole_first)
        seen++;
    bs_tb_log::info($sformatf("CUT stream 0 frame %0d, the first whole frame: %0d records, model %0d",
                              whole_first, seen, expected));
    if (expected == 0)
      bs_tb_log::error("stimulus: the model admits no point in the first whole frame");
    else if (seen != expected)
      bs_tb_log::error($sformatf("stream 0 frame %0d: %0d records, the model admits %0d",
                                 whole_first, seen, expected));
  end

`ifdef BS_TB_TLM
  check_store_ends(env, ends, relaxed.height);
  check_cut_points(env, ends, cut_points);
  begin
    bs_tb_store_token_t tokens[$] = bs_tb_store_log::tokens[0];
    int starts = 0;
    int row_lost = 0;
    int scales = env.build.octave2_en ? 4 : 2;
    foreach (tokens[i]) if (!tokens[i].tok.eof) starts++;
    if (starts != 2 + jobs.size() - 1 + whole_frames)
      bs_tb_log::error($sformatf("stream 0: %0d start tokens at the store, expected %0d",
                                 starts, 2 + jobs.size() - 1 + whole_frames));

    // Refusals of the model: the fifth frame at s0 = 2 and nothing else
    foreach (ends.frames[i]) begin
      bs_tlm_pkg::bs_tlm_store_frame frame = ends.frames[i];
      for (int sc = 0; sc < scales; sc++) begin
        bit wanted = frame.frame_num == refused_num && sc == 0;
        if (!frame.refused_certain[sc])
          bs_tb_log::error($sformatf("stimulus: the model cannot tell whether frame %0d is refused at scale %0d",
                                     frame.frame_num, sc));
        else if (frame.refused[sc] != wanted)
          bs_tb_log::error($sformatf("stimulus: the model %s frame %0d at scale %0d",
                                     frame.refused[sc] ? "refuses" : "stores", frame.frame_num, sc));
        if (frame.refused[sc]) begin
          row_lost += admitted_points(env, 0, frame.frame_num, sc);
          bs_tb_log::info($sformatf("ENDS frame %0d refused at scale %0d: fbase %0d, last_seq %0d",
                                    frame.frame_num, sc, frame.fbase[sc], frame.last_seq[sc]));
        end
      end
    end

    // Drops per reason against the model: the refused points as ROW_LOST, nothing else
    if (stats != null) begin
      bs_tb_log::info($sformatf("CUT stream 0 drops: ROW_LOST %0d, model %0d; %s",
                                stats.drop[DROP_ROW_LOST], row_lost, stats.sprint()));
      if (stats.drop[DROP_ROW_LOST] != row_lost)
        bs_tb_log::error($sformatf("stream 0 dropped %0d points as ROW_LOST, the model %0d",
                                   stats.drop[DROP_ROW_LOST], row_lost));
    end
  end
`endif
  env.end_test();
endtask
