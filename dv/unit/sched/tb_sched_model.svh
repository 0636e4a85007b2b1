// Scenario settings, front-end and store model, abstract engines and writer stub.

  // Scenario settings
  int width, height, line_period, blank_lines, cand_permille, scale_mask, a_scale_only;
  int ori_min, ori_max, desc_min, desc_max, wr_interval, cons_interval;
  int ring_records, halt_until, epoch_switch_frame, reset_at;
  int grid_x, grid_y, max_pts, min_pts, th_gain;
  int unsigned th_init, th_min, th_max;
  bit always_ready;

  // Flood scenario: weights, the flooded stream, per-stream candidate settings
  int stream_weight[NUM_STREAMS];
  int flood_stream;
  int stream_cands[NUM_STREAMS];
  int stream_grid[NUM_STREAMS];
  int stream_max_pts[NUM_STREAMS];
  int cand_lines;

  // Frame geometry of each configuration bank, and of the frame each stream is sending
  int bank_height[NUM_STREAMS][2];
  int bank_period[NUM_STREAMS][2];
  int frame_height[NUM_STREAMS];
  int frame_period[NUM_STREAMS];

  function automatic void choose_scenario();
    string name;
    int roll_cands;
    if (!$value$plusargs("scenario=%s", name)) name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 150000;
    width = 96;
    height = 64;
    line_period = 300;
    blank_lines = 4;
    cand_permille = 350;
    scale_mask = 4'hf;
    a_scale_only = -1;
    ori_min = 150;
    ori_max = ENG_ORI_CYCLES_MAX;
    desc_min = 400;
    desc_max = ENG_DESC_CYCLES_MAX;
    wr_interval = 20;
    cons_interval = 40;
    ring_records = 64;
    halt_until = 0;
    epoch_switch_frame = -1;
    reset_at = -1;
    grid_x = 4;
    grid_y = 2;
    max_pts = 400;
    min_pts = 20;
    th_gain = 2;
    th_init = 32'd5000;
    th_min = 32'd100;
    th_max = 32'd100000;
    always_ready = 1'b0;
    flood_stream = -1;
    cand_lines = -1;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      stream_weight[k] = 1;
      stream_cands[k] = -1;
      stream_grid[k] = -1;
      stream_max_pts[k] = -1;
    end
    case (name)
      "basic": scenario = SC_BASIC;
      "deadline": begin
        scenario = SC_DEADLINE;
        width = 64;
        line_period = 70;
        cand_permille = 500;
        ori_min = ENG_ORI_CYCLES_MAX;
        desc_min = ENG_DESC_CYCLES_MAX;
      end
      "ringfull": begin
        scenario = SC_RINGFULL;
        ring_records = 3;
        cons_interval = 4000;
      end
      "share": begin
        scenario = SC_SHARE;
        width = 320;
        height = 800;
        line_period = 60000;
        always_ready = 1'b1;
        ori_min = 200;
        ori_max = 200;
        desc_min = 600;
        desc_max = 600;
        wr_interval = 1;
        cons_interval = 1;
        ring_records = 1000;
        max_pts = 65535;
        grid_x = 1;
        grid_y = 1;
        a_scale_only = 2;
        cand_permille = 1000;
      end
      "flood": begin
        // Weights 3, 1, 2, 2. One stream is offered five times its share, the others 90%
        // of theirs, admitted through a 4x4 grid cap so that each band of rows starts
        // with a burst. The pool serves about 3 * 126720 / 620 = 613 points per frame.
        int pool_points;
        scenario = SC_FLOOD;
        if (!$value$plusargs("flood=%d", flood_stream)) flood_stream = 0;
        width = 320;
        height = 128;
        line_period = 960;
        blank_lines = 4;
        ori_min = 200;
        ori_max = ENG_ORI_CYCLES_MAX;
        desc_min = 560;
        desc_max = ENG_DESC_CYCLES_MAX;
        wr_interval = 1;
        cons_interval = 1;
        ring_records = 1000;
        th_gain = 0;
        th_min = th_init;
        th_max = th_init;
        pool_points = (height + blank_lines) * line_period * NUM_ENGINES / desc_max;
        stream_weight[0] = 3;
        stream_weight[1] = 1;
        stream_weight[2] = 2;
        stream_weight[3] = 2;
        for (int k = 0; k < NUM_STREAMS; k++) begin
          int share;
          share = pool_points * stream_weight[k] / 8;
          if (k == flood_stream) begin
            stream_cands[k] = (5 * share + height - 1) / height;
            stream_grid[k] = 1;
            stream_max_pts[k] = 65535;
          end else begin
            stream_cands[k] = 8;
            stream_grid[k] = 4;
            stream_max_pts[k] = share * 9 / 10;
          end
        end
      end
      "frametop": begin
        // Candidates only in the first 40 lines of each frame, where the orientation
        // window is clamped to row 0 and the descriptor window to row -1, with the
        // engines at their bounds so that points wait until close to their deadline
        scenario = SC_FRAMETOP;
        width = 64;
        height = 96;
        line_period = 70;
        cand_permille = 1000;
        cand_lines = 40;
        ori_min = ENG_ORI_CYCLES_MAX;
        desc_min = ENG_DESC_CYCLES_MAX;
      end
      "stale": begin
        scenario = SC_STALE;
        height = 32;
        blank_lines = 0;
        line_period = 200;
        halt_until = 30000;
        cand_permille = 700;
      end
      "epoch": begin
        scenario = SC_EPOCH;
        epoch_switch_frame = 3;
        cand_permille = 500;
      end
      "caps": begin
        scenario = SC_CAPS;
        cand_permille = 1000;
        grid_x = 4;
        grid_y = 3;
        max_pts = 20;
        min_pts = 12;
        th_gain = 0;
        th_init = 32'd1000;
        th_min = 32'd995;
        th_max = 32'd1010;
      end
      "reset": begin
        scenario = SC_RESET;
        reset_at = 40000;
      end
      default: begin
        $display("TEST FAILED unknown scenario %s", name);
        $fatal(1);
      end
    endcase
    // Frame geometry at the ingress contract's limits
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("line_period=%d", line_period));
    void'($value$plusargs("blank=%d", blank_lines));
    if ($value$plusargs("cands=%d", roll_cands)) begin
      for (int k = 0; k < NUM_STREAMS; k++) stream_cands[k] = roll_cands;
    end
    void'($urandom(seed));
    choose_banks();
  endfunction

  // Every bank gets its own height and line period, each a legal setting for the stream,
  // so that the deadline check sees banks that differ both ways. The flood and share
  // scenarios keep one geometry, because their offered load is worked out from it.
  function automatic void choose_banks();
    bit vary;
    vary = scenario != SC_FLOOD && scenario != SC_SHARE;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int bank = 0; bank < 2; bank++) begin
        bank_height[k][bank] = height;
        bank_period[k][bank] = line_period;
        if (vary) begin
          bank_height[k][bank] = $urandom_range(height + height / 4,
                                                (height * 3 / 4 < 32) ? 32 : height * 3 / 4);
          bank_period[k][bank] = $urandom_range(line_period + line_period / 2, line_period);
        end
      end
      $display("stream %0d: bank 0 height %0d line period %0d, bank 1 height %0d line period %0d",
               k, bank_height[k][0], bank_period[k][0], bank_height[k][1], bank_period[k][1]);
    end
  endfunction

  function automatic bs_cfg_t make_cfg(int k, int bank);
    bs_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.upright = (scenario == SC_EPOCH) ? 1'(bank) : 1'b0;
    c.width = POS_W'(width);
    c.height = POS_W'(bank_height[k][bank]);
    c.line_period = LINE_PERIOD_W'(bank_period[k][bank]);
    c.weight = (scenario == SC_EPOCH && bank == 1) ? WEIGHT_W'(k + 1) : WEIGHT_W'(stream_weight[k]);
    c.min_pts = PTS_W'(min_pts);
    c.max_pts = PTS_W'((stream_max_pts[k] >= 0) ? stream_max_pts[k] : max_pts);
    c.grid_x = GRID_W'((stream_grid[k] >= 0) ? stream_grid[k] : grid_x);
    c.grid_y = GRID_W'((stream_grid[k] >= 0) ? stream_grid[k] : grid_y);
    c.th_init = th_init + 32'(bank);
    c.th_min = th_min;
    c.th_max = th_max;
    c.th_gain = GAIN_W'(th_gain);
    c.ring_records = RING_IDX_W'(ring_records);
    return c;
  endfunction

  // Front end and store model state
  item_t items[NUM_STREAMS][$];
  int frame_no[NUM_STREAMS];
  int frame_epoch[NUM_STREAMS];
  bit in_frame[NUM_STREAMS];
  int line[NUM_STREAMS];
  int line_timer[NUM_STREAMS];
  int blank_left[NUM_STREAMS];
  logic [ROWSEQ_W-1:0] next_base[NUM_STREAMS][NUM_SCALES];
  int unsigned next_id[NUM_STREAMS];

  function automatic int scaled_rows(int h, int s);
    return (h + s + 1) / (s + 2);
  endfunction

  function automatic void new_candidates(int k, int row);
    int count;
    int roll;
    if (cand_lines >= 0 && row >= cand_lines) return;
    roll = $urandom_range(999);
    count = (roll < cand_permille) ? 1 : 0;
    if (cand_permille >= 1000) count = 2 + $urandom_range(1);
    if (stream_cands[k] >= 0) count = stream_cands[k];
    for (int i = 0; i < count; i++) begin
      item_t it;
      int s;
      it.is_tok = 1'b0;
      it.tok = '0;
      it.cand = '0;
      do s = $urandom_range(NUM_SCALES - 1); while (!scale_mask[s]);
      if (a_scale_only >= 0 && k == 0) s = a_scale_only;
      it.cand.scale = SCALE_W'(s);
      it.cand.frame = FTAG_W'(frame_no[k]);
      it.cand.x = COORD_W'($urandom_range(width * 16 - 1));
      it.cand.y = COORD_W'(row * 16 + $urandom_range(15));
      it.cand.sigma = SIGMA_W'($urandom);
      it.cand.response = {8'(k), 24'(next_id[k])};
      it.cand.lap_sign = 1'($urandom);
      next_id[k]++;
      items[k].push_back(it);
    end
  endfunction

  function automatic void start_frame(int k);
    item_t it;
    int tag;
    tag = frame_no[k] % NUM_TAGS;
    if (epoch_switch_frame >= 0 && frame_no[k] == epoch_switch_frame) begin
      frame_epoch[k] = 1;
    end
    frame_height[k] = bank_height[k][frame_epoch[k] % 2];
    frame_period[k] = bank_period[k][frame_epoch[k] % 2];
    for (int s = 0; s < NUM_SCALES; s++) begin
      wm_fbase_valid[k][s][tag] <= 1'b1;
      wm_fbase[k][s][tag] <= next_base[k][s];
      wm_closed[k][s][tag] <= always_ready;
      wm_last[k][s][tag] <= next_base[k][s] + ROWSEQ_W'(scaled_rows(frame_height[k], s));
      if (always_ready) begin
        wm_sii_any[k][s] <= 1'b1;
        wm_haar_any[k][s] <= 1'b1;
        wm_sii_newest[k][s] <= next_base[k][s] + ROWSEQ_W'(scaled_rows(frame_height[k], s));
        wm_haar_newest[k][s] <= next_base[k][s] + ROWSEQ_W'(scaled_rows(frame_height[k], s));
      end
    end
    it.is_tok = 1'b1;
    it.cand = '0;
    it.tok = '0;
    it.tok.epoch = EPOCH_W'(frame_epoch[k]);
    it.tok.frame = FTAG_W'(tag);
    it.tok.frame_num = FRAME_NUM_W'(frame_no[k]);
    items[k].push_back(it);
    in_frame[k] = 1'b1;
    line[k] = 0;
    line_timer[k] = 0;
  endfunction

  function automatic void end_frame(int k);
    item_t it;
    int tag;
    tag = frame_no[k] % NUM_TAGS;
    for (int row = frame_height[k] - LAG_LINES; row < frame_height[k]; row++) begin
      if (row >= 0) new_candidates(k, row);
    end
    for (int s = 0; s < NUM_SCALES; s++) begin
      logic [ROWSEQ_W-1:0] last;
      last = next_base[k][s] + ROWSEQ_W'(scaled_rows(frame_height[k], s));
      if (!always_ready) begin
        wm_sii_newest[k][s] <= last;
        wm_haar_newest[k][s] <= last;
        wm_haar_age[k][s] <= '0;
        wm_closed[k][s][tag] <= 1'b1;
      end
      next_base[k][s] = last + ROWSEQ_W'(2);
    end
    it.is_tok = 1'b1;
    it.cand = '0;
    it.tok = '0;
    it.tok.eof = 1'b1;
    it.tok.epoch = EPOCH_W'(frame_epoch[k]);
    it.tok.frame = FTAG_W'(tag);
    it.tok.rows = POS_W'(frame_height[k]);
    items[k].push_back(it);
    in_frame[k] = 1'b0;
    // Blank for the longer period of the two banks, whichever carries the next frame
    blank_left[k] = blank_lines * ((bank_period[k][0] > bank_period[k][1]) ?
                                   bank_period[k][0] : bank_period[k][1]);
    frame_no[k]++;
  endfunction

  function automatic void reset_model();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      items[k].delete();
      frame_no[k] = 0;
      frame_epoch[k] = 0;
      in_frame[k] = 1'b0;
      blank_left[k] = 50 + 37 * k;
      for (int s = 0; s < NUM_SCALES; s++) next_base[k][s] = ROWSEQ_W'(16'hfff0 + 5 * k);
    end
    cand_valid <= '0;
    tok_valid <= '0;
    cand_data <= '0;
    tok_data <= '0;
    wm_sii_any <= '0;
    wm_haar_any <= '0;
    wm_sii_newest <= '0;
    wm_haar_newest <= '0;
    wm_haar_age <= '0;
    wm_fbase_valid <= '0;
    wm_fbase <= '0;
    wm_closed <= '0;
    wm_last <= '0;
  endfunction

  // Front end and store, one line at a time
  always @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (wm_haar_age[k][s] != '1) wm_haar_age[k][s] <= wm_haar_age[k][s] + 1'b1;
        end
        if (!in_frame[k]) begin
          if (blank_left[k] > 0) begin
            blank_left[k]--;
          end else if (items[k].size() < 8 && !stop_stimulus) begin
            start_frame(k);
          end
        end else begin
          line_timer[k]++;
          if (line_timer[k] == frame_period[k]) begin
            line_timer[k] = 0;
            line[k]++;
            for (int s = 0; s < NUM_SCALES; s++) begin
              if (!always_ready && (line[k] % (s + 2) == 0)) begin
                int v;
                v = line[k] / (s + 2) - 1;
                wm_sii_any[k][s] <= 1'b1;
                wm_haar_any[k][s] <= 1'b1;
                wm_sii_newest[k][s] <= next_base[k][s] + ROWSEQ_W'(v);
                wm_haar_newest[k][s] <= next_base[k][s] + ROWSEQ_W'(v - 1);
                wm_haar_age[k][s] <= '0;
              end
            end
            if (line[k] >= LAG_LINES && line[k] < frame_height[k]) begin
              new_candidates(k, line[k] - LAG_LINES);
            end
            if (line[k] == frame_height[k]) end_frame(k);
          end
          if (always_ready && !stop_stimulus && line_timer[k] > 100 && items[k].size() < 4) begin
            new_candidates(k, frame_height[k] - 20);
          end
        end
        // One item per cycle on the port
        cand_valid[k] <= 1'b0;
        tok_valid[k] <= 1'b0;
        if (items[k].size() > 0) begin
          item_t it;
          it = items[k].pop_front();
          if (it.is_tok) begin
            tok_valid[k] <= 1'b1;
            tok_data[k] <= it.tok;
          end else begin
            cand_valid[k] <= 1'b1;
            cand_data[k] <= it.cand;
          end
          sent_now[k] <= 1'b1;
          sent_item[k] <= it;
        end else begin
          sent_now[k] <= 1'b0;
        end
      end
    end
  end

  // Abstract engines: an orientation stage and a descriptor stage each
  bit ori_occ[NUM_ENGINES], ori_finished[NUM_ENGINES], desc_occ[NUM_ENGINES];
  int ori_timer[NUM_ENGINES], desc_timer[NUM_ENGINES];
  bs_point_t ori_pt[NUM_ENGINES], desc_pt[NUM_ENGINES];
  int ori_slot[NUM_ENGINES], desc_slot[NUM_ENGINES];
  record_t wq[$];

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) eng_ready[e] = rst_n && !ori_occ[e];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        ori_occ[e] = 1'b0;
        desc_occ[e] = 1'b0;
        ori_finished[e] = 1'b0;
      end
      haar_done <= '0;
      sii_done <= '0;
      abort_valid <= '0;
      abort_slot <= '0;
      haar_stream <= '0;
      haar_scale <= '0;
      eng_resolve <= '0;
    end else begin
      haar_done <= '0;
      sii_done <= '0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (desc_occ[e]) begin
          desc_timer[e]--;
          if (desc_timer[e] == 0) begin
            record_t r;
            desc_occ[e] = 1'b0;
            haar_done[e] <= 1'b1;
            haar_stream[e] <= desc_pt[e].stream;
            haar_scale[e] <= desc_pt[e].scale;
            check_last_read(desc_pt[e]);
            r.e = e;
            r.slot = desc_slot[e];
            r.stream = desc_pt[e].stream;
            r.frame = desc_pt[e].frame;
            r.epoch = desc_pt[e].epoch;
            r.ready_at = cycle + NORM_CYCLES;
            wq.push_back(r);
          end
        end
        if (ori_occ[e] && !ori_finished[e]) begin
          if (ori_timer[e] <= 1) begin
            ori_finished[e] = 1'b1;
            check_ori_done(ori_pt[e]);
          end else begin
            ori_timer[e]--;
          end
        end
        if (ori_occ[e] && ori_finished[e] && !desc_occ[e]) begin
          desc_occ[e] = 1'b1;
          desc_pt[e] = ori_pt[e];
          desc_slot[e] = ori_slot[e];
          desc_timer[e] = $urandom_range(desc_max, desc_min);
          ori_occ[e] = 1'b0;
          ori_finished[e] = 1'b0;
        end
        if (disp_valid[e]) begin
          if (ori_occ[e]) begin
            $display("TEST FAILED dispatch to engine %0d while not ready", e);
            errors++;
          end
          ori_occ[e] = 1'b1;
          ori_finished[e] = disp_upright[e];
          ori_pt[e] = disp_point[e];
          ori_slot[e] = disp_slot[e];
          ori_timer[e] = $urandom_range(ori_max, ori_min);
        end
      end
    end
  end

  // Writer stub and ring consumer
  always @(posedge clk) begin
    if (!rst_n) begin
      wq.delete();
      wr_resolve <= '0;
      release_valid <= '0;
      release_slot <= '0;
      ring_fill <= '0;
    end else begin
      wr_resolve <= '0;
      release_valid <= '0;
      begin
        int emit_stream;
        emit_stream = -1;
        if ((cycle % wr_interval == 0) && wq.size() > 0 && wq[0].ready_at <= cycle) begin
          record_t r;
          r = wq.pop_front();
          wr_resolve.valid <= 1'b1;
          wr_resolve.stream <= STREAM_W'(r.stream);
          wr_resolve.frame <= FTAG_W'(r.frame);
          wr_resolve.epoch <= EPOCH_W'(r.epoch);
          wr_resolve.reason <= RSN_EMITTED;
          release_valid[r.e] <= 1'b1;
          release_slot[r.e] <= SLOT_W'(r.slot);
          emit_stream = r.stream;
          writer_done(r);
        end
        for (int k = 0; k < NUM_STREAMS; k++) begin
          ring_fill[k] <= ring_fill[k] + (RING_IDX_W + 1)'(emit_stream == k) -
              (RING_IDX_W + 1)'((cycle % cons_interval == 0) && (ring_fill[k] != '0));
        end
      end
    end
  end
