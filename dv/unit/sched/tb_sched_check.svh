// Reference checks: admission, rows, threshold, pops and their outcomes, claims, deadlines,
// ring space, ledger, and the run itself.

  bit stop_stimulus = 1'b0;
  bit sent_now[NUM_STREAMS];
  item_t sent_item[NUM_STREAMS];

  // Admission reference
  bit hist_valid[NUM_STREAMS][6];
  item_t hist[NUM_STREAMS][6];
  bit ctx_open[NUM_STREAMS], ctx_any[NUM_STREAMS];
  int ctx_epoch[NUM_STREAMS];
  bs_cfg_t ctx_cfg[NUM_STREAMS];
  int cell_cnt[NUM_STREAMS][256];
  int frame_cnt[NUM_STREAMS];
  int col_bound[NUM_STREAMS][16], row_bound[NUM_STREAMS][16];
  int cell_cap[NUM_STREAMS];
  int ref_occ[NUM_STREAMS][NUM_SCALES];
  bit exp_evt_valid[NUM_STREAMS];
  bs_adm_evt_t exp_evt[NUM_STREAMS];
  longint th_check_at[NUM_STREAMS];
  logic [RESP_W-1:0] th_ref[NUM_STREAMS];
  logic [FTAG_W-1:0] th_frame_ref[NUM_STREAMS];
  expect_t expq[NUM_STREAMS][NUM_SCALES][$];

  // Outcomes
  expect_t pend_pop[NUM_STREAMS][$];

  int admitted[NUM_STREAMS], dispatched[NUM_STREAMS], emitted[NUM_STREAMS];
  int dropped[NUM_STREAMS][16];
  int inflight[NUM_STREAMS];
  int led_frame[NUM_STREAMS][NUM_TAGS], led_epoch[NUM_STREAMS][4];
  bit eof_pending[NUM_STREAMS][NUM_TAGS];
  int eofs[NUM_STREAMS], dones[NUM_STREAMS];
  int newest_sof[NUM_STREAMS];
  int holders[NUM_STREAMS][NUM_SCALES][NUM_ENGINES];
  int dead_wait[NUM_STREAMS][NUM_SCALES];
  longint tl_hist[NUM_STREAMS][NUM_SCALES][14];
  int tl_count[NUM_STREAMS][NUM_SCALES];
  int share_count[NUM_STREAMS];
  int share_total;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch_q;

  // Work conservation and utilization
  bit [CREDITS_PER_ENGINE-1:0] ref_slot_busy[NUM_ENGINES];
  int idle_with_work[NUM_ENGINES];
  longint busy_cycles[NUM_ENGINES];
  longint measured_cycles;
  longint warm_cycles;

  function automatic void fail(string msg);
    $display("TEST FAILED at cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic int clamp_int(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  // Reference rows of a point, as sequence numbers
  function automatic void ref_rows(int k, bs_cand_t c, output logic [ROWSEQ_W-1:0] rows[4]);
    logic signed [SCOORD_W-1:0] v;
    int fv, nrows, s, tag;
    logic [ROWSEQ_W-1:0] base;
    s = c.scale;
    tag = c.frame;
    v = bs_to_scaled(c.y, c.scale);
    fv = int'(v) >>> 8;
    nrows = scaled_rows(int'(ctx_cfg[k].height), s);
    base = wm_fbase[k][s][tag];
    rows[0] = base + ROWSEQ_W'(clamp_int(fv - 7, 0, nrows));
    rows[1] = base + ROWSEQ_W'(clamp_int(fv + 8, 0, nrows));
    rows[2] = base + ROWSEQ_W'(clamp_int((int'(v) - DESC_RADIUS_Q) >>> 8, -1, nrows));
    rows[3] = base + ROWSEQ_W'(clamp_int(((int'(v) + DESC_RADIUS_Q) >>> 8) + 1, -1, nrows));
  endfunction

  function automatic void ref_sof(int k, bs_tok_t t);
    bs_cfg_t c;
    int gx, gy, cells;
    c = cfg[k][t.epoch[0]];
    if (!ctx_any[k] || int'(t.epoch) != ctx_epoch[k]) begin
      th_ref[k] = c.th_init;
      th_frame_ref[k] = t.frame;
      th_check_at[k] = cycle + 1;
    end
    ctx_open[k] = 1'b1;
    ctx_any[k] = 1'b1;
    ctx_epoch[k] = t.epoch;
    ctx_cfg[k] = c;
    frame_cnt[k] = 0;
    for (int i = 0; i < 256; i++) cell_cnt[k][i] = 0;
    gx = (c.grid_x == 0) ? 1 : (c.grid_x > 16) ? 16 : int'(c.grid_x);
    gy = (c.grid_y == 0) ? 1 : (c.grid_y > 16) ? 16 : int'(c.grid_y);
    cells = gx * gy;
    for (int i = 1; i < 16; i++) begin
      col_bound[k][i] = (i < gx) ? (i * int'(c.width)) / gx : 1 << 20;
      row_bound[k][i] = (i < gy) ? (i * int'(c.height)) / gy : 1 << 20;
    end
    cell_cap[k] = (int'(c.max_pts) + cells - 1) / cells;
  endfunction

  function automatic void ref_eof(int k, bs_tok_t t);
    longint d, u;
    bs_cfg_t c;
    c = ctx_cfg[k];
    d = longint'(frame_cnt[k]) - longint'(c.min_pts);
    d = d >>> c.th_gain;
    u = longint'(th_ref[k]) + d;
    if (u < longint'(c.th_min)) u = longint'(c.th_min);
    if (u > longint'(c.th_max)) u = longint'(c.th_max);
    th_ref[k] = RESP_W'(u);
    th_frame_ref[k] = t.frame + 1'b1;
    th_check_at[k] = cycle + 2;
  endfunction

  function automatic void ref_cand(int k, bs_cand_t c);
    int xi, yi, cx, cy, cell_idx, s;
    bs_adm_evt_t ev;
    ev = '0;
    if (!ctx_open[k]) return;
    s = c.scale;
    xi = c.x >> 4;
    yi = c.y >> 4;
    cx = 0;
    cy = 0;
    for (int i = 1; i < 16; i++) begin
      if (col_bound[k][i] <= xi) cx++;
      if (row_bound[k][i] <= yi) cy++;
    end
    cell_idx = cy * 16 + cx;
    ev.candidate = 1'b1;
    if (cell_cnt[k][cell_idx] >= cell_cap[k]) ev.rej_cell = 1'b1;
    else if (frame_cnt[k] >= int'(ctx_cfg[k].max_pts)) ev.rej_frame = 1'b1;
    else if (ref_occ[k][s] >= QUEUE_DEPTH) ev.rej_queue = 1'b1;
    else begin
      expect_t x;
      ev.admitted = 1'b1;
      cell_cnt[k][cell_idx]++;
      frame_cnt[k]++;
      ref_occ[k][s]++;
      x.id = c.response;
      x.stream = k;
      x.scale = s;
      x.frame = c.frame;
      x.epoch = ctx_epoch[k];
      ref_rows(k, c, x.rows);
      expq[k][s].push_back(x);
      admitted[k]++;
      led_frame[k][x.frame]++;
      led_epoch[k][x.epoch]++;
    end
    exp_evt[k] = ev;
    exp_evt_valid[k] = 1'b1;
  endfunction

  // Deadline reference: time left before the top Haar row can retire
  function automatic longint time_left(int k, bs_point_t p);
    int s, s0, rows, fast, ahead, reached, nrows, frame_len, reach, gap;
    longint period, age;
    logic [ROWSEQ_W-1:0] retire, end_seq;
    bs_cfg_t c;
    s = p.scale;
    s0 = s + 2;
    c = cfg[k][p.epoch[0]];
    if (!wm_haar_any[k][s]) return 64'h7fff_ffff;
    retire = p.desc_top + ROWSEQ_W'(HAAR_ROWS - 1);
    // An SII slot is retired with the Haar slot HAAR_ROWS - SII_ROWS + 1 rows above it
    if (ORIENT_EN && !c.upright) begin
      logic [ROWSEQ_W-1:0] sii_retire;
      sii_retire = p.ori_top + ROWSEQ_W'(SII_ROWS - 2);
      if (int'($signed(sii_retire - retire)) < 0) retire = sii_retire;
    end
    nrows = scaled_rows(int'(c.height), s);
    frame_len = scaled_rows(int'(cfg[k][0].height), s);
    if (scaled_rows(int'(cfg[k][1].height), s) < frame_len) begin
      frame_len = scaled_rows(int'(cfg[k][1].height), s);
    end
    frame_len += 2;
    // Last row of the point's frame, and its three fast rows end_seq - 1 to end_seq + 1
    end_seq = wm_closed[k][s][p.frame] ? wm_last[k][s][p.frame] :
        wm_fbase[k][s][p.frame] + ROWSEQ_W'(nrows - 1);
    reach = int'($signed(retire - end_seq)) + FAST_ROWS - 1;
    ahead = clamp_int(int'($signed(end_seq + 1'b1 - wm_haar_newest[k][s])), 0, FAST_ROWS);
    reached = clamp_int(reach + 1, 0, FAST_ROWS);
    fast = (ahead + reached > FAST_ROWS) ? ahead + reached - FAST_ROWS : 0;
    if (reach >= 0) begin
      for (int m = 1; m <= LATER_ENDS; m++) if (reach >= m * frame_len) fast += FAST_ROWS;
    end
    rows = int'($signed(retire - wm_haar_newest[k][s]));
    rows = clamp_int(rows - fast, 0, 255);
    period = s0 * ((cfg[k][0].line_period < cfg[k][1].line_period) ?
                   cfg[k][0].line_period : cfg[k][1].line_period);
    age = (wm_haar_age[k][s] < period) ? wm_haar_age[k][s] : period;
    // Full periods run only from the next row if it is one of the own fast rows counted
    gap = int'($signed(end_seq + 1'b1 - wm_haar_newest[k][s]));
    if (gap >= 1 && gap <= FAST_ROWS && ahead + reached > FAST_ROWS) age = 0;
    return rows * period - age;
  endfunction

  // Window ready in the rings the point reads
  function automatic bit ref_ready(int k, bs_point_t p);
    int s;
    bit haar_ok, sii_ok;
    s = p.scale;
    haar_ok = (wm_haar_any[k][s] && int'($signed(wm_haar_newest[k][s] - p.desc_bot)) >= 0) ||
        (wm_closed[k][s][p.frame] &&
         int'($signed(wm_haar_newest[k][s] - wm_last[k][s][p.frame])) >= 0);
    sii_ok = (wm_sii_any[k][s] && int'($signed(wm_sii_newest[k][s] - p.ori_bot)) >= 0) ||
        (wm_closed[k][s][p.frame] &&
         int'($signed(wm_sii_newest[k][s] - wm_last[k][s][p.frame])) >= 0);
    return haar_ok && (sii_ok || !ORIENT_EN || cfg[k][p.epoch[0]].upright);
  endfunction

  function automatic longint time_need(int k, bs_point_t p);
    return (!ORIENT_EN || cfg[k][p.epoch[0]].upright) ? T_UPRIGHT : T_ORI;
  endfunction

  // Engine and writer hooks
  function automatic void check_last_read(bs_point_t p);
    int gap;
    gap = int'($signed(wm_haar_newest[p.stream][p.scale] - p.desc_top));
    if (gap > HAAR_ROWS - 2) begin
      fail($sformatf("last read of point %0h after its top row %0h retired, newest %0h",
                     p.response, p.desc_top, wm_haar_newest[p.stream][p.scale]));
    end
  endfunction

  function automatic void check_ori_done(bs_point_t p);
    int gap;
    gap = int'($signed(wm_sii_newest[p.stream][p.scale] - p.ori_top));
    if (gap > SII_ROWS - 2) begin
      fail($sformatf("orientation of point %0h ended after its top SII row %0h retired, newest %0h",
                     p.response, p.ori_top, wm_sii_newest[p.stream][p.scale]));
    end
  endfunction

  function automatic void writer_done(record_t r);
    emitted[r.stream]++;
    inflight[r.stream]--;
    led_frame[r.stream][r.frame]--;
    led_epoch[r.stream][r.epoch]--;
  endfunction

  function automatic void reset_reference();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int i = 0; i < 6; i++) hist_valid[k][i] = 1'b0;
      ctx_open[k] = 1'b0;
      ctx_any[k] = 1'b0;
      exp_evt_valid[k] = 1'b0;
      th_ref[k] = '0;
      th_frame_ref[k] = '0;
      th_check_at[k] = -1;
      pend_pop[k].delete();
      inflight[k] = 0;
      newest_sof[k] = -1;
      for (int s = 0; s < NUM_SCALES; s++) begin
        ref_occ[k][s] = 0;
        expq[k][s].delete();
        dead_wait[k][s] = 0;
        for (int e = 0; e < NUM_ENGINES; e++) holders[k][s][e] = 0;
      end
      for (int t = 0; t < NUM_TAGS; t++) begin
        led_frame[k][t] = 0;
        eof_pending[k][t] = 1'b0;
      end
      for (int p = 0; p < 4; p++) led_epoch[k][p] = 0;
    end
  endfunction

  // Monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      if (|disp_valid || |pop || |adm_evt) fail("activity during reset");
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        // Events of the previous decision
        if (exp_evt_valid[k]) begin
          if (adm_evt[k] != exp_evt[k]) begin
            fail($sformatf("stream %0d admission events %b, expected %b", k, adm_evt[k],
                           exp_evt[k]));
          end
          exp_evt_valid[k] = 1'b0;
        end else if (adm_evt[k] != '0) begin
          fail($sformatf("stream %0d unexpected admission event", k));
        end
        if (th_check_at[k] == cycle) begin
          if (th_value[k] != th_ref[k] || th_if[0].frame === 'x) begin
            fail($sformatf("stream %0d threshold %0d, expected %0d", k, th_value[k], th_ref[k]));
          end
        end

        // Decision stage: the item sent five cycles ago
        for (int i = 5; i > 0; i--) begin
          hist_valid[k][i] = hist_valid[k][i-1];
          hist[k][i] = hist[k][i-1];
        end
        hist_valid[k][0] = sent_now[k];
        hist[k][0] = sent_item[k];
        if (hist_valid[k][5]) begin
          if (hist[k][5].is_tok && !hist[k][5].tok.eof) ref_sof(k, hist[k][5].tok);
          else if (!hist[k][5].is_tok) ref_cand(k, hist[k][5].cand);
          else ref_eof(k, hist[k][5].tok);
        end

        // Ledger events
        if (q_sof[k]) newest_sof[k] = q_sof_frame[k];
        if (q_eof[k]) begin
          eof_pending[k][q_eof_frame[k]] = 1'b1;
          eofs[k]++;
        end
        if (frame_done[k]) begin
          bit found;
          found = 1'b0;
          for (int t = 0; t < NUM_TAGS; t++) begin
            if (!found && eof_pending[k][t] && led_frame[k][t] == 0) begin
              found = 1'b1;
              eof_pending[k][t] = 1'b0;
            end
          end
          if (!found) fail($sformatf("stream %0d frame done with points outstanding", k));
          dones[k]++;
        end
        if (out_epoch[k] != out_epoch_q[k]) begin
          for (int p = 0; p < 4; p++) begin
            if (p != out_epoch[k] && led_epoch[k][p] != 0) begin
              fail($sformatf("stream %0d output epoch moved with %0d points of epoch %0d",
                             k, led_epoch[k][p], p));
            end
          end
        end

        // Heads against the expected queues, and pops
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (head_valid[k][s]) begin
            if (expq[k][s].size() == 0) begin
              fail($sformatf("stream %0d scale %0d head with no admitted point", k, s));
            end else begin
              expect_t x;
              x = expq[k][s][0];
              if (head[k][s].response != x.id || head[k][s].ori_top != x.rows[0] ||
                  head[k][s].ori_bot != x.rows[1] || head[k][s].desc_top != x.rows[2] ||
                  head[k][s].desc_bot != x.rows[3] || head[k][s].stream != STREAM_W'(k) ||
                  head[k][s].epoch != EPOCH_W'(x.epoch)) begin
                fail($sformatf("stream %0d scale %0d head %0h rows %0h %0h %0h %0h, expected %0h rows %0h %0h %0h %0h",
                               k, s, head[k][s].response, head[k][s].ori_top, head[k][s].ori_bot,
                               head[k][s].desc_top, head[k][s].desc_bot, x.id, x.rows[0],
                               x.rows[1], x.rows[2], x.rows[3]));
              end
            end
            // Time left over the cycles the scheduler may have looked at
            for (int i = 13; i > 0; i--) tl_hist[k][s][i] = tl_hist[k][s][i-1];
            tl_hist[k][s][0] = time_left(k, head[k][s]);
            tl_count[k][s]++;
            // A clearly dead head must leave promptly
            if (time_left(k, head[k][s]) + 64 < time_need(k, head[k][s]) ||
                ((newest_sof[k] >= 0) && (((newest_sof[k] - head[k][s].frame) & 3) >= 2))) begin
              dead_wait[k][s]++;
              if (dead_wait[k][s] > SCHED_EVAL_LAT + 12) begin
                fail($sformatf("stream %0d scale %0d dead head blocks its queue", k, s));
              end
            end else begin
              dead_wait[k][s] = 0;
            end
          end else begin
            dead_wait[k][s] = 0;
            tl_count[k][s] = 0;
          end
          if (pop[k][s] && head_valid[k][s]) begin
            longint best, worst;
            best = -1;
            worst = 64'h7fff_ffff_ffff;
            for (int i = 0; i < 14 && i < tl_count[k][s]; i++) begin
              if (tl_hist[k][s][i] > best) best = tl_hist[k][s][i];
              if (tl_hist[k][s][i] < worst) worst = tl_hist[k][s][i];
            end
            tl_count[k][s] = 0;
            if (expq[k][s].size() > 0) begin
              expq[k][s][0].tl_best = best;
              expq[k][s][0].tl_worst = worst;
              expq[k][s][0].tl_need = time_need(k, head[k][s]);
            end
          end
          if (pop[k][s]) begin
            if (!head_valid[k][s] || expq[k][s].size() == 0) begin
              fail("pop without a head");
            end else begin
              pend_pop[k].push_back(expq[k][s].pop_front());
              ref_occ[k][s]--;
            end
          end
        end

        // Outcomes of this cycle's pops, which leave the scheduler from flops
        foreach (pend_pop[k][i]) begin
          bit matched;
          matched = 1'b0;
          for (int e = 0; e < NUM_ENGINES; e++) begin
            if (disp_valid[e] && disp_point[e].response == pend_pop[k][i].id) matched = 1'b1;
          end
          if (matched) begin
            if (pend_pop[k][i].tl_best < pend_pop[k][i].tl_need) begin
              fail($sformatf("stream %0d point %0h dispatched with at most %0d cycles left",
                             k, pend_pop[k][i].id, pend_pop[k][i].tl_best));
            end
            dispatched[k]++;
            inflight[k]++;
            if (cycle > 20000 && !stop_stimulus) begin
              share_count[k]++;
              share_total++;
            end
          end else if (resolve[k].valid && resolve[k].frame == FTAG_W'(pend_pop[k][i].frame) &&
                       resolve[k].epoch == EPOCH_W'(pend_pop[k][i].epoch)) begin
            dropped[k][resolve[k].reason]++;
            led_frame[k][pend_pop[k][i].frame]--;
            led_epoch[k][pend_pop[k][i].epoch]--;
            if (resolve[k].reason != RSN_STALE &&
                pend_pop[k][i].tl_worst >= pend_pop[k][i].tl_need) begin
              fail($sformatf("stream %0d point %0h dropped with %0d cycles left", k,
                             pend_pop[k][i].id, pend_pop[k][i].tl_worst));
            end
            if (resolve[k].reason == RSN_STALE) begin
              if (((newest_sof[k] - pend_pop[k][i].frame) & 3) < 2) fail("stale drop of a live frame");
            end else if (resolve[k].reason != RSN_DEADLINE && resolve[k].reason != RSN_RING_FULL) begin
              fail("drop with a reason that is not the scheduler's");
            end
          end else begin
            fail($sformatf("stream %0d pop of point %0h neither dispatched nor dropped", k,
                           pend_pop[k][i].id));
          end
        end
        pend_pop[k].delete();

        // Ring space, in-flight points included
        if (ring_fill[k] + inflight[k] > int'(cfg[k][out_epoch[k][0]].ring_records)) begin
          fail($sformatf("stream %0d ring overcommitted", k));
        end
      end

      // Dispatches: claim exclusivity, epoch and deadline at dispatch
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (disp_valid[e]) begin
          bs_point_t p;
          p = disp_point[e];
          if (halt) fail("dispatch while halted");
          for (int o = 0; o < NUM_ENGINES; o++) begin
            if (o != e && holders[p.stream][p.scale][o] != 0) begin
              fail($sformatf("stream %0d scale %0d dispatched to engine %0d while engine %0d holds it",
                             p.stream, p.scale, e, o));
            end
          end
          holders[p.stream][p.scale][e]++;
          if (p.epoch != out_epoch[p.stream]) fail("dispatch of a point outside the output epoch");
          if (disp_upright[e] != ((!ORIENT_EN) || cfg[p.stream][p.epoch[0]].upright)) begin
            fail("upright flag");
          end
        end
        if (haar_done[e]) holders[haar_stream[e]][haar_scale[e]][e]--;
        if (claim_if.valid[0] === 1'bx) fail("claim table unknown");
      end
      // An open engine must not stay idle while a head is plainly eligible for it
      if (scenario == SC_FLOOD || scenario == SC_SHARE) begin
        for (int e = 0; e < NUM_ENGINES; e++) begin
          int points;
          bit open, work;
          points = 0;
          for (int k = 0; k < NUM_STREAMS; k++) begin
            for (int s = 0; s < NUM_SCALES; s++) points += holders[k][s][e];
          end
          open = eng_ready[e] && points < 2 && !(&ref_slot_busy[e]) && !halt;
          work = 1'b0;
          for (int k = 0; k < NUM_STREAMS; k++) begin
            bit space;
            space = ring_fill[k] + inflight[k] < int'(cfg[k][out_epoch[k][0]].ring_records);
            for (int s = 0; s < NUM_SCALES; s++) begin
              bit claim_free;
              claim_free = 1'b1;
              for (int o = 0; o < NUM_ENGINES; o++) begin
                if (o != e && holders[k][s][o] != 0) claim_free = 1'b0;
              end
              if (head_valid[k][s] && !pop[k][s] && tl_count[k][s] > SCHED_EVAL_LAT + 4 &&
                  space && claim_free && head[k][s].epoch == out_epoch[k] &&
                  ref_ready(k, head[k][s]) &&
                  time_left(k, head[k][s]) >= time_need(k, head[k][s]) + 64 &&
                  !((newest_sof[k] >= 0) && (((newest_sof[k] - head[k][s].frame) & 3) >= 2))) begin
                work = 1'b1;
              end
            end
          end
          if (open && work && !(|disp_valid)) begin
            idle_with_work[e]++;
            if (idle_with_work[e] > 12) begin
              fail($sformatf("engine %0d idle for %0d cycles with an eligible head", e,
                             idle_with_work[e]));
            end
          end else begin
            idle_with_work[e] = 0;
          end
        end
      end

      // Record slots, and busy engines for utilization
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (release_valid[e]) ref_slot_busy[e][release_slot[e]] = 1'b0;
        if (abort_valid[e]) ref_slot_busy[e][abort_slot[e]] = 1'b0;
        if (disp_valid[e]) ref_slot_busy[e][disp_slot[e]] = 1'b1;
        if (cycle >= warm_cycles && !stop_stimulus) begin
          if (ori_occ[e] || desc_occ[e]) busy_cycles[e]++;
        end
      end
      if (cycle >= warm_cycles && !stop_stimulus) measured_cycles++;
      out_epoch_q <= out_epoch;
    end
  end

  // Run
  initial begin
    choose_scenario();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      cfg[k][0] = make_cfg(k, 0);
      cfg[k][1] = make_cfg(k, 1);
      next_id[k] = 0;
      admitted[k] = 0;
      dispatched[k] = 0;
      emitted[k] = 0;
      eofs[k] = 0;
      dones[k] = 0;
      share_count[k] = 0;
      for (int r = 0; r < 16; r++) dropped[k][r] = 0;
    end
    share_total = 0;
    out_epoch_q = '0;
    measured_cycles = 0;
    warm_cycles = 2 * (height + blank_lines) * line_period;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      ref_slot_busy[e] = '0;
      idle_with_work[e] = 0;
      busy_cycles[e] = 0;
    end
    halt = 1'b0;
    reset_reference();
    reset_model();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    halt <= (halt_until > 0);
    while (cycle < run_cycles) begin
      @(posedge clk);
      if (halt_until > 0 && cycle == halt_until) halt <= 1'b0;
      if (reset_at > 0 && cycle == reset_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        reset_reference();
        reset_model();
        for (int k = 0; k < NUM_STREAMS; k++) begin
          admitted[k] = 0;
          dispatched[k] = 0;
          emitted[k] = 0;
          eofs[k] = 0;
          dones[k] = 0;
          for (int r = 0; r < 16; r++) dropped[k][r] = 0;
        end
        blank_left[0] = 0;
        rst_n <= 1'b1;
      end
    end
    stop_stimulus = 1'b1;
    begin
      int wait_cycles;
      bit busy;
      wait_cycles = 0;
      do begin
        @(posedge clk);
        wait_cycles++;
        busy = !idle || wq.size() > 0;
        for (int k = 0; k < NUM_STREAMS; k++) begin
          busy |= items[k].size() > 0 || in_frame[k] && scenario != SC_SHARE;
          for (int s = 0; s < NUM_SCALES; s++) busy |= expq[k][s].size() > 0;
        end
      end while (busy && wait_cycles < 400000);
      if (busy) fail("did not drain: watchdog");
      repeat (50) @(posedge clk);
    end

    // Accounting: every admitted point dispatched once or dropped with a reason
    for (int k = 0; k < NUM_STREAMS; k++) begin
      int drops;
      drops = 0;
      for (int r = 0; r < 16; r++) drops += dropped[k][r];
      $display("stream %0d: admitted %0d dispatched %0d emitted %0d dropped %0d (deadline %0d ring %0d stale %0d) frames %0d done %0d",
               k, admitted[k], dispatched[k], emitted[k], drops, dropped[k][RSN_DEADLINE],
               dropped[k][RSN_RING_FULL], dropped[k][RSN_STALE], eofs[k], dones[k]);
      if (admitted[k] != dispatched[k] + drops) fail($sformatf("stream %0d accounting", k));
      if (emitted[k] != dispatched[k]) fail($sformatf("stream %0d emitted", k));
      if (scenario != SC_SHARE && dones[k] != eofs[k]) fail($sformatf("stream %0d frames done", k));
      if (admitted[k] == 0) fail($sformatf("stream %0d admitted nothing", k));
      if (scenario != SC_SHARE && out_epoch[k] != EPOCH_W'(frame_epoch[k])) begin
        fail($sformatf("stream %0d output epoch %0d, expected %0d", k, out_epoch[k],
                       frame_epoch[k]));
      end
    end
    case (scenario)
      SC_DEADLINE, SC_FRAMETOP: begin
        int total;
        total = 0;
        for (int k = 0; k < NUM_STREAMS; k++) total += dropped[k][RSN_DEADLINE];
        if (total == 0) fail("deadline scenario dropped nothing");
      end
      SC_RINGFULL: begin
        int total;
        total = 0;
        for (int k = 0; k < NUM_STREAMS; k++) total += dropped[k][RSN_RING_FULL];
        if (total == 0) fail("ring scenario dropped nothing for a full ring");
      end
      SC_STALE: begin
        int total;
        total = 0;
        for (int k = 0; k < NUM_STREAMS; k++) total += dropped[k][RSN_STALE];
        if (total == 0) fail("stale scenario dropped nothing as stale");
      end
      SC_SHARE: begin
        real frac;
        frac = real'(share_count[0]) / real'(share_total);
        $display("stream A share %0d of %0d dispatches = %f", share_count[0], share_total, frac);
        if (frac < 0.24) fail("stream A got less than its share");
      end
      SC_FLOOD: begin
        real utilization;
        utilization = 0.0;
        for (int e = 0; e < NUM_ENGINES; e++) begin
          utilization += real'(busy_cycles[e]) / real'(measured_cycles);
        end
        utilization /= real'(NUM_ENGINES);
        $display("flood of stream %0d (weight %0d): pool utilization %f over %0d cycles",
                 flood_stream, stream_weight[flood_stream], utilization, measured_cycles);
        if (utilization < 0.90) fail("pool utilization below 0.90");
        for (int k = 0; k < NUM_STREAMS; k++) begin
          if (k != flood_stream && (dropped[k][RSN_DEADLINE] != 0 || dropped[k][RSN_RING_FULL] != 0)) begin
            fail($sformatf("stream %0d within its share dropped points", k));
          end
        end
      end
      default: ;
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(64'd2 * 64'd3000000);
    $display("TEST FAILED watchdog");
    $fatal(1);
  end
