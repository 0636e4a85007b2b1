// Expected records from the transaction-level model, one model per stream

class bs_tb_model;
  bs_tb_build_t build;
  bs_tb_scoreboard scoreboard;
  bit enabled;
  bit tracking[4];
  // Frame tokens of each stream that the detector still holds, as the ingress counts them,
  // and the frames refused for want of places
  int det_tokens[4];
  int refused[4];
`ifdef BS_TB_TLM
  bs_tlm_pkg::bs_tlm models[4];
`endif

  function new(bs_tb_build_t build, bs_tb_scoreboard scoreboard, bit enabled);
    this.build = build;
    this.scoreboard = scoreboard;
    this.enabled = enabled;
`ifndef BS_TB_TLM
    if (enabled) bs_tb_log::fatal("+tlm given, but the model is not in this build");
`endif
    reset();
  endfunction

  // Frame numbers and thresholds restart with the block
  function void reset();
    foreach (tracking[k]) tracking[k] = enabled;
    foreach (det_tokens[k]) begin
      det_tokens[k] = 0;
      refused[k] = 0;
    end
`ifdef BS_TB_TLM
    foreach (models[k]) begin
      models[k] = new(k);
      models[k].det_lanes = build.det_lanes;
      models[k].orient_en = build.orient_en;
      models[k].octave2_en = build.octave2_en;
    end
`endif
  endfunction

  function void set_cfg(int stream, bs_tb_stream_cfg cfg);
`ifdef BS_TB_TLM
    bs_tlm_pkg::bs_tlm_cfg setting = new();
    setting.width   = cfg.width;
    setting.height  = cfg.height;
    setting.upright = cfg.upright;
    setting.min_pts = cfg.min_pts;
    setting.max_pts = cfg.max_pts;
    setting.grid_x  = cfg.grid_x;
    setting.grid_y  = cfg.grid_y;
    setting.th_gain = cfg.th_gain;
    setting.th_init = longint'(cfg.th_init);
    setting.th_min  = longint'(cfg.th_min);
    setting.th_max  = longint'(cfg.th_max);
    if (enabled) models[stream].set_cfg(setting);
`endif
  endfunction

  // A frame that must reach the block whole; a faulty one ends the tracking of its stream
  function void run(int stream, bs_tb_camera_job job);
`ifdef BS_TB_TLM
    bs_tlm_pkg::bs_tlm_point points[$];
    int grid_x;
    int grid_y;
    if (!enabled || !tracking[stream]) return;
    if (job.short_line_row >= 0 || job.long_line_row >= 0 || job.early_tuser_row >= 0 ||
        job.early_line_row >= 0 || job.last_row >= 0 || job.no_tlast_row >= 0) begin
      tracking[stream] = 1'b0;
      return;
    end
    models[stream].run_frame(job.frame.pix, job.frame.width, job.frame.height, points);
    grid_x = models[stream].active.grid_x;
    grid_y = models[stream].active.grid_y;
    grid_x = (grid_x == 0) ? 1 : (grid_x > 16 ? 16 : grid_x);
    grid_y = (grid_y == 0) ? 1 : (grid_y > 16 ? 16 : grid_y);
    foreach (points[i]) begin
      bs_tb_expect point = new();
      point.stream = stream;
      point.frame_num = points[i].frame_num;
      point.scale = points[i].scale;
      point.x = points[i].x;
      point.y = points[i].y;
      point.capped = points[i].capped;
      point.grid_cell = points[i].grid_cell;
      point.response = points[i].response;
      point.max_pts = models[stream].active.max_pts;
      point.cell_cap = (point.max_pts + grid_x * grid_y - 1) / (grid_x * grid_y);
      foreach (point.rec[b]) point.rec[b] = points[i].rec[b];
      scoreboard.add_expected(point);
    end
    bs_tb_log::info($sformatf(
                    "model: stream %0d frame %0d gives %0d candidates at threshold %0d, threshold next %0d",
                    stream,
                    models[stream].frame_count - 1,
                    points.size(),
                    models[stream].frame_th[models[stream].frame_count-1],
                    models[stream].threshold()
                    ));
`endif
  endfunction

  // A frame that the block ends before its first complete row
  function void run_empty(int stream);
`ifdef BS_TB_TLM
    if (!enabled || !tracking[stream]) return;
    models[stream].run_empty_frame();
    bs_tb_log::info($sformatf("model: stream %0d frame %0d has no complete row, threshold next %0d",
                              stream, models[stream].frame_count - 1, models[stream].threshold()));
`endif
  endfunction

  // The detector's token queue of a stream has four places. A frame that starts while its
  // start and end tokens would not fit is refused by the ingress with one ingress error and
  // gets no frame number. The model does not time the detector, so a test outside the
  // ingress contract says which frame keeps its end token queued while the detector
  // finishes its rows (hold_end) and when the detector has popped everything (drained).
  // Frames inside the contract never reach three tokens.
  function void hold_end(int stream);
    det_tokens[stream] = 1;
  endfunction

  function bit start_frame(int stream);
    if (det_tokens[stream] > 2) begin
      refused[stream]++;
      bs_tb_log::info($sformatf("model: stream %0d refuses a frame with %0d tokens held",
                                stream, det_tokens[stream]));
      return 1'b0;
    end
    det_tokens[stream] += 2;
    return 1'b1;
  endfunction

  function void drained(int stream);
    det_tokens[stream] = 0;
  endfunction

  // Threshold the model detected a frame with, -1 for a frame it does not know
  function longint frame_threshold(int stream, int frame_num);
`ifdef BS_TB_TLM
    if (enabled && models[stream].frame_th.exists(frame_num))
      return models[stream].frame_th[frame_num];
`endif
    return -1;
  endfunction
endclass
