// Unit testbench of bs_msr: drives generated frames as an integral stream, reads both
// rings of every scale and compares with the reference model.
module tb_msr #(
    parameter int MAX_W = 320
);
  import bs_pkg::*;
  import msr_model_pkg::*;

  localparam int NUM_PORTS = 2 * NUM_SCALES;
  localparam int GUARD = 24;
  localparam int T_ORI = ENG_ORI_CYCLES_MAX + 2 * ENG_DESC_CYCLES_MAX + 16;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  bs_int_if int_if ();
  bs_wm_if wm ();
  bs_srd_if #(.DATA_W(SII_W)) sii_rd[NUM_SCALES] ();
  bs_srd_if #(.DATA_W(2 * HAAR_W)) haar_rd[NUM_SCALES] ();
  bs_cfg_t [1:0] cfg;

  bs_msr #(
      .MAX_WIDTH (MAX_W),
      .MAX_HEIGHT(800),
      .OCTAVE2_EN(1'b1)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .int_i  (int_if),
      .wm     (wm),
      .sii_rd (sii_rd),
      .haar_rd(haar_rd)
  );

  // Read ports as flat arrays: port p is ring p / NUM_SCALES of scale p % NUM_SCALES
  logic                                                 req_valid[NUM_PORTS];
  logic        [         FTAG_W-1:0]                    req_frame[NUM_PORTS];
  logic signed [SCOORD_W-FRAC_W-1:0]                    req_row  [NUM_PORTS];
  logic signed [SCOORD_W-FRAC_W-1:0]                    req_col  [NUM_PORTS];
  logic                                                 rsp_valid[NUM_PORTS];
  logic        [                1:0]                    rsp_ok   [NUM_PORTS];
  logic        [                1:0][1:0][2*HAAR_W-1:0] rsp_data [NUM_PORTS];

  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_port
    assign sii_rd[s].req_valid = req_valid[s];
    assign sii_rd[s].req_frame = req_frame[s];
    assign sii_rd[s].req_row = req_row[s];
    assign sii_rd[s].req_col = req_col[s];
    assign rsp_valid[s] = sii_rd[s].rsp_valid;
    assign rsp_ok[s] = sii_rd[s].rsp_row_ok;
    for (genvar i = 0; i < 2; i++) begin : g_i
      for (genvar j = 0; j < 2; j++) begin : g_j
        assign rsp_data[s][i][j] = 32'(sii_rd[s].rsp_data[i][j]);
        assign rsp_data[NUM_SCALES+s][i][j] = haar_rd[s].rsp_data[i][j];
      end
    end
    assign haar_rd[s].req_valid = req_valid[NUM_SCALES+s];
    assign haar_rd[s].req_frame = req_frame[NUM_SCALES+s];
    assign haar_rd[s].req_row = req_row[NUM_SCALES+s];
    assign haar_rd[s].req_col = req_col[NUM_SCALES+s];
    assign rsp_valid[NUM_SCALES+s] = haar_rd[s].rsp_valid;
    assign rsp_ok[NUM_SCALES+s] = haar_rd[s].rsp_row_ok;
  end

  typedef struct {
    longint t;
    int     tag;
    int     row;
    int     col;
    bit     must_ok;
    bit     open_rule;
    int     id;
  } read_t;

  read_t    pending          [NUM_PORTS][$];
  read_t    planned          [NUM_PORTS][$];
  msr_model model;
  int       errors = 0;
  int       checked = 0;
  int       checked_rows = 0;
  int       live_rows = 0;
  int       lost_rows = 0;
  int       must_rows = 0;
  int       cut_lost_rows = 0;
  int       cut_flush_rows = 0;
  int       open_rule_rows = 0;
  int       open_rule_lost = 0;
  string    test_name;

  function automatic void fail(string msg);
    errors++;
    $display("TEST FAILED: %s", msg);
    if (errors > 20) $fatal(1);
  endfunction

  // Row flags of the reads that a point waits for, by read id
  logic [1:0] read_ok[int];
  int         next_read_id = 1;

  // Response check against the model
  function automatic void check(int port, read_t rq, logic [1:0] ok,
                                logic [1:0][1:0][2*HAAR_W-1:0] data);
    int s = port % NUM_SCALES;
    int ring = port / NUM_SCALES;
    msr_frame f = model.frame_at(rq.tag, rq.t);
    bit closed;
    longint t_close;
    int last;
    int cols;
    checked++;
    if (rq.id != 0) read_ok[rq.id] = ok;
    model.settle(cycle);
    if (model.tag_unsure(rq.tag, rq.t)) return;
    if (f == null) begin
      if (ok != 2'b00 || data != '0)
        fail($sformatf("port %0d answered for an unknown frame", port));
      return;
    end
    t_close = f.closed_from(s);
    if (t_close >= 0 && rq.t > t_close + GUARD) closed = 1'b1;
    else if (t_close < 0 || rq.t < t_close - GUARD) closed = 1'b0;
    else return;
    last = (ring == RING_SII) ? f.rows[s] - 1 : f.haar_last(s);
    cols = f.cols(s);
    for (int i = 0; i < 2; i++) begin
      int r = rq.row + i;
      bit whole = closed && f.whole_at(s);
      bit lost;
      bit outside;
      bit needed;
      bit any_col;
      int phys;
      row_state_e state;
      logic [1:0][2*HAAR_W-1:0] expect_value;
      // Rows past the last stored row of a cut frame were never written and must be lost
      lost = closed && !f.whole_at(s) && r > last;
      if (ring == RING_SII) begin
        outside = r < 0 || (whole && last < 0);
        phys = (whole && r > last) ? last : r;
        any_col = rq.col + 1 >= 0;
      end else begin
        outside = r < -1 || (whole && r > last);
        phys = r;
        any_col = (rq.col + 1 >= -1) && (rq.col <= cols - 1);
      end
      needed = !outside && any_col;
      if (!needed) state = ROW_LIVE;
      else if (lost) state = ROW_DEAD;
      else state = model.row_state(s, ring, f.fbase[s] + phys, f.num, rq.t);
      if (needed && lost) cut_lost_rows++;
      if (rq.must_ok && needed) begin
        must_rows++;
        if (!ok[i])
          fail(
              $sformatf(
              "port %0d row %0d of frame %0d lost before its deadline (t %0d)", port, r, f.num, rq.t
              ));
      end
      if (state == ROW_UNSURE) begin
        if (!ok[i]) begin
          if (data[i] != '0) fail($sformatf("port %0d nonzero data on a lost row", port));
          continue;
        end
        state = ROW_LIVE;
      end
      checked_rows++;
      if (ok[i] != (state == ROW_LIVE)) begin
        fail($sformatf(
             "port %0d frame %0d row %0d col %0d: row_ok %0d, model %0d (t %0d)",
             port,
             f.num,
             r,
             rq.col,
             ok[i],
             state == ROW_LIVE,
             rq.t
             ));
        continue;
      end
      if (needed && state == ROW_LIVE) live_rows++;
      if (needed && rq.open_rule && r <= last) begin
        open_rule_rows++;
        if (state != ROW_LIVE) open_rule_lost++;
      end
      if (needed && state == ROW_LIVE && ring == RING_HAAR && closed && !f.whole_at(s)
          && r == last)
        cut_flush_rows++;
      if (needed && state != ROW_LIVE) lost_rows++;
      for (int j = 0; j < 2; j++) begin
        int c = rq.col + j;
        if (!needed || state != ROW_LIVE) expect_value[j] = '0;
        else if (ring == RING_SII) expect_value[j] = (c < 0) ? '0 : 32'(f.sii(s, c, phys));
        else expect_value[j] = f.haar(s, c, phys);
        if (data[i][j] != expect_value[j]) begin
          fail($sformatf(
               "port %0d frame %0d (%0d, %0d): data %h, model %h (t %0d)",
               port,
               f.num,
               r,
               c,
               data[i][j],
               expect_value[j],
               rq.t
               ));
        end
      end
    end
  endfunction

  // Read engine: planned reads go out at their cycle, responses are checked in order
  always @(negedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rsp_valid[p]) begin
        if (pending[p].size() == 0) fail($sformatf("port %0d response without a request", p));
        else check(p, pending[p].pop_front(), rsp_ok[p], rsp_data[p]);
      end
      req_valid[p] = 1'b0;
      if (rst_n && planned[p].size() != 0 && planned[p][0].t <= cycle) begin
        automatic read_t rq = planned[p].pop_front();
        rq.t = cycle;
        req_valid[p] = 1'b1;
        req_frame[p] = FTAG_W'(rq.tag);
        req_row[p] = 12'(rq.row);
        req_col[p] = 12'(rq.col);
        pending[p].push_back(rq);
      end
    end
  end

  function automatic void plan(int port, longint t, int tag, int row, int col, bit must_ok,
                               bit open_rule = 1'b0, int id = 0);
    read_t rq;
    rq.id = id;
    rq.t = t;
    rq.tag = tag;
    rq.row = row;
    rq.col = col;
    rq.must_ok = must_ok;
    rq.open_rule = open_rule;
    for (int k = planned[port].size(); k >= 0; k--) begin
      if (k == 0 || planned[port][k-1].t <= t) begin
        planned[port].insert(k, rq);
        break;
      end
    end
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Stream driver
  task automatic idle_until(longint t);
    while (cycle < t) @(negedge clk);
  endtask

  longint abort_cycle = -1;
  bit beat_gaps = 1'b0;

  task automatic drive_frame(msr_frame f, int blank);
    longint line_start;
    cfg[0].width  = 12'(f.width);
    cfg[0].height = 12'(f.height);
    model.add_frame(f, cycle);
    for (int y = 0; y < f.height; y++) begin
      int len = (y == f.cut_line) ? f.cut_len : f.width;
      line_start = cycle;
      if (y == f.cut_line && len == 0) begin
        int_if.tok_valid = 1'b1;
        int_if.tok = '{
            epoch_only: 1'b0,
            eof: 1'b1,
            truncated: 1'b1,
            epoch: '0,
            frame: FTAG_W'(f.tag),
            frame_num: 16'(f.num),
            rows: 12'(y)
        };
        model.end_frame(f, cycle);
        @(negedge clk);
        int_if.tok_valid = 1'b0;
        break;
      end
      for (int x = 0; x < len; x++) begin
        bit sof = x == 0 && y == 0;
        bit eof = x == len - 1 && (y == f.height - 1 || y == f.cut_line);
        int_if.valid = 1'b1;
        int_if.x = 12'(x);
        int_if.y = 12'(y);
        int_if.value = 28'(f.integral[y*f.width+x]);
        int_if.eol = x == f.width - 1;
        int_if.tok_valid = sof || eof;
        if (sof) begin
          int_if.tok = '{
              epoch_only: 1'b0,
              eof: 1'b0,
              truncated: 1'b0,
              epoch: '0,
              frame: FTAG_W'(f.tag),
              frame_num: 16'(f.num),
              rows: '0
          };
          f.sof_cycle = cycle;
        end
        if (abort_cycle >= 0 && cycle >= abort_cycle) begin
          int_if.valid = 1'b0;
          int_if.tok_valid = 1'b0;
          return;
        end
        model.beat(f, x, y, cycle);
        if (eof) begin
          int_if.tok = '{
              epoch_only: 1'b0,
              eof: 1'b1,
              truncated: y == f.cut_line,
              epoch: '0,
              frame: FTAG_W'(f.tag),
              frame_num: 16'(f.num),
              rows: 12'((y == f.cut_line) ? y : f.height)
          };
          model.end_frame(f, cycle);
        end
        @(negedge clk);
        // Optional idle beats inside a line, as when the camera pauses
        if (beat_gaps && x != len - 1 && ($urandom % 8) == 0) begin
          int_if.valid = 1'b0;
          int_if.tok_valid = 1'b0;
          repeat (1 + $urandom % 3) @(negedge clk);
        end
      end
      int_if.valid = 1'b0;
      int_if.tok_valid = 1'b0;
      if (y == f.cut_line) break;
      idle_until(line_start + f.line_period);
    end
    idle_until(cycle + blank);
  endtask

  // Random reads around the rows being written, for every port
  bit random_reads = 1'b0;

  always @(negedge clk) begin
    if (random_reads && rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        automatic int s = p % NUM_SCALES;
        automatic msr_frame f;
        automatic int tag;
        if (planned[p].size() != 0 || model.frames.size() == 0 || ($urandom % 3) == 0) continue;
        f   = model.frames[model.frames.size()-1-(($urandom%4==0&&model.frames.size()>1)?1 : 0)];
        tag = ($urandom % 16 == 0) ? $urandom % 4 : f.tag;
        plan(p, cycle, tag, int'($urandom % (f.rows[s] + 8)) - 3, int'($urandom % (f.cols(s
             ) + 6)) - 3, 1'b0);
      end
    end
  end

  // Every block of a closed frame
  task automatic read_all(msr_frame f);
    for (int s = 0; s < NUM_SCALES; s++) begin
      for (int r = -3; r <= f.rows[s] + 2; r++) begin
        for (int c = -3; c <= f.cols(s) + 2; c++) begin
          plan(s, cycle, f.tag, r, c, 1'b0);
          plan(NUM_SCALES + s, cycle, f.tag, r, c, 1'b0);
        end
      end
    end
    wait_reads();
  endtask

  task automatic wait_reads();
    bit busy = 1'b1;
    while (busy) begin
      @(negedge clk);
      busy = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) busy |= planned[p].size() != 0 || pending[p].size() != 0;
    end
  endtask

  // Dispatch as late as the scheduler's deadline check allows, then read the whole
  // descriptor window with the top row last, at the end of the guaranteed time.
  function automatic int diff16(int a, int b);
    return int'($signed(16'(a - b)));
  endfunction

  // The scheduler's readiness and time-left rules for a point's Haar window
  function automatic bit window_ready(msr_frame f, int s, int bot_seq);
    int newest = int'(wm.haar_newest[s]);
    return (wm.haar_any[s] && diff16(
        newest, bot_seq
    ) >= 0) || (wm.closed[s][f.tag] && diff16(
        newest, int'(wm.last_seq[s][f.tag])
    ) >= 0);
  endfunction

  function automatic longint time_left(msr_frame f, int s, int top_seq, int period);
    int nrows = (f.height + s + 1) / (s + 2);
    return time_left_to(s, top_seq, period, wm.closed[s][f.tag],
                        wm.closed[s][f.tag] ? int'(wm.last_seq[s][f.tag])
                                            : int'(wm.fbase[s][f.tag]) + nrows);
  endfunction

  // The same with a given last row of the frame
  function automatic longint time_left_to(int s, int top_seq, int period, bit closed,
                                          int frame_end);
    int newest = int'(wm.haar_newest[s]);
    int rows_left = diff16(top_seq + HAAR_ROWS - 1, newest);
    int last_row = closed ? frame_end : frame_end - 1;
    int age = int'(wm.haar_age[s]);
    if (diff16(top_seq + HAAR_ROWS - 1, frame_end - FAST_ROWS + 1) >= 0) begin
      rows_left -= FAST_ROWS;
      // The next row is a fast row, and the full periods start from its completion
      if (diff16(newest + 1, last_row - 1) >= 0 && diff16(last_row + 1, newest + 1) >= 0) age = 0;
    end
    if (rows_left < 0) rows_left = 0;
    return longint'(rows_left) * period - ((age < period) ? age : period);
  endfunction

  task automatic deadline_point(msr_frame f, int s, int vq, output bit tested);
    int s0 = s + 2;
    int nrows = (f.height + s0 - 1) / s0;
    int top = (vq - DESC_RADIUS_Q) >>> 8;
    int bot = ((vq + DESC_RADIUS_Q) >>> 8) + 1;
    int top_seq;
    int bot_seq;
    int period;
    longint t_left;
    longint t_prev = -1;
    longint still = 0;
    tested = 1'b0;
    if (top < -1) top = -1;
    if (bot > nrows) bot = nrows;
    while (cycle < f.sof_cycle + 4 || f.sof_cycle < 0) @(negedge clk);
    top_seq = int'(wm.fbase[s][f.tag]) + top;
    bot_seq = int'(wm.fbase[s][f.tag]) + bot;
    period = s0 * ((cfg[0].line_period < cfg[1].line_period) ? int'(cfg[0].line_period)
                                                               : int'(cfg[1].line_period));
    forever begin
      @(negedge clk);
      if (!window_ready(f, s, bot_seq)) continue;
      t_left = time_left(f, s, top_seq, period);
      if (t_left < T_ORI) break;
      // Past the last row the time left stops falling, and the point goes out at once
      still  = (t_left == t_prev) ? still + 1 : 0;
      t_prev = t_left;
      if (t_left <= T_ORI + 1 || still > 64) begin
        if (t_left <= T_ORI + 1) tight_points++;
        for (int r = bot - 1; r >= top; r--) begin
          plan(NUM_SCALES + s, cycle + t_left - 2 - (r - top), f.tag, r, 0, 1'b1);
        end
        tested = 1'b1;
        break;
      end
    end
  endtask

  // A point of a frame that is cut short goes out by the scheduler's rule, which does not
  // know of the cut. Its rows are read at the end of the time left by that rule, where the
  // cut may have taken them, and at the end of the time left by the rule with the cut
  // frame's last row as the frame end, where they must be live.
  int cut_points = 0;
  int exposed_points = 0;

  task automatic cut_point(msr_frame f, int s, int vq);
    int s0 = s + 2;
    int nrows = (f.height + s0 - 1) / s0;
    int last = f.rows[s] - 1;
    int top = (vq - DESC_RADIUS_Q) >>> 8;
    int bot = ((vq + DESC_RADIUS_Q) >>> 8) + 1;
    int top_seq;
    int bot_seq;
    int period;
    longint t_left;
    longint t_known;
    longint t_prev = -1;
    longint still = 0;
    if (top < -1) top = -1;
    if (bot > nrows) bot = nrows;
    while (cycle < f.sof_cycle + 4 || f.sof_cycle < 0) @(negedge clk);
    top_seq = int'(wm.fbase[s][f.tag]) + top;
    bot_seq = int'(wm.fbase[s][f.tag]) + bot;
    period = s0 * ((cfg[0].line_period < cfg[1].line_period) ? int'(cfg[0].line_period)
                                                               : int'(cfg[1].line_period));
    forever begin
      @(negedge clk);
      if (!window_ready(f, s, bot_seq)) continue;
      t_left = time_left(f, s, top_seq, period);
      if (t_left < T_ORI) break;
      still  = (t_left == t_prev) ? still + 1 : 0;
      t_prev = t_left;
      if (t_left <= T_ORI + 1 || still > 64) begin
        t_known = time_left_to(s, top_seq, period, 1'b0, int'(wm.fbase[s][f.tag]) + last);
        cut_points++;
        if (t_known < T_ORI) exposed_points++;
        for (int r = bot - 1; r >= top; r--) begin
          plan(NUM_SCALES + s, cycle + t_left - 2 - (r - top), f.tag, r, 0, 1'b0, 1'b1);
          if (t_known > bot - top + 2)
            plan(NUM_SCALES + s, cycle + t_known - 2 - (r - top), f.tag, r, 0, r < last);
        end
        break;
      end
    end
  endtask

  task automatic cut_scale(msr_frame f, int s);
    for (int v = f.rows[s] - 40; v <= f.rows[s] + 1; v++) cut_point(f, s, v * 256 + 204);
  endtask

  // Points at sub-pixel rows whose rotated window spans 35 rows, through the whole frame
  // or its last 60 rows
  int tested_points = 0;
  int tight_points = 0;
  int points = 0;

  task automatic deadline_scale(msr_frame f, int s, bit whole_frame);
    int nrows = (f.height + s + 1) / (s + 2);
    int start_row = whole_frame ? 1 : nrows - 60;
    for (int v = start_row; v < nrows + 2; v += whole_frame ? 3 : 1) begin
      bit tested;
      deadline_point(f, s, v * 256 + 204, tested);
      points++;
      if (tested) tested_points++;
    end
  endtask

  // At s0 = 2 the last line writes Haar rows 398 and 399, and row 399 takes the slot of
  // row 349. Two hundred cycles into line 799 a point with top row 349 must already be
  // dead by the scheduler's rule, and the row must be gone soon after the line starts.
  task automatic flush_case(msr_frame f);
    longint t = f.sof_cycle + 799 * longint'(f.line_period) + 200;
    longint t_left;
    while (f.sof_cycle < 0) @(negedge clk);
    t = f.sof_cycle + 799 * longint'(f.line_period) + 200;
    idle_until(t);
    t_left = time_left(f, 0, f.fbase[0] + 349, 2 * f.line_period);
    $display("top row 349 at 200 cycles into line 799: time left %0d", t_left);
    if (t_left >= T_ORI) fail("the point with top row 349 still looks dispatchable");
    plan(NUM_SCALES, cycle, f.tag, 349, 4, 1'b0);
    plan(NUM_SCALES, cycle + 1, f.tag, 350, 4, 1'b0);
    flush_lost = 1'b1;
  endtask

  bit flush_lost = 1'b0;

  // Tests
  task automatic reset_dut();
    rst_n = 1'b0;
    int_if.valid = 1'b0;
    int_if.tok_valid = 1'b0;
    int_if.eol = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) req_valid[p] = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic void set_period(int line_period);
    cfg[0].line_period = 16'(line_period);
    cfg[1].line_period = 16'(line_period);
  endfunction

  task automatic check_watermarks(msr_frame f, longint t_last);
    // Flushed row at +9, closure at +12, end rows after it
    for (int s = 0; s < NUM_SCALES; s++) begin
      if (int'(wm.haar_newest[s]) != f.fbase[s] + f.rows[s] - 1)
        fail($sformatf(
             "scale %0d haar_newest %0d after the flush, expected %0d",
             s,
             wm.haar_newest[s],
             f.fbase[s] + f.rows[s] - 1
             ));
    end
  endtask

  // Queue in front of each Haar side, seen from outside: its largest fill and whether it
  // was ever full
  int hold_peak[NUM_SCALES];
  bit hold_was_full[NUM_SCALES];

  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_hold_probe
    always @(negedge clk) begin
      automatic int fill = int'(dut.g_scale[s].g_on.u_scale.u_hold.wr_ptr
          - dut.g_scale[s].g_on.u_scale.u_hold.rd_ptr);
      if (!rst_n) begin
        hold_peak[s] = 0;
        hold_was_full[s] = 1'b0;
      end else begin
        if (fill > hold_peak[s]) hold_peak[s] = fill;
        if (dut.g_scale[s].g_on.u_scale.u_hold.full) hold_was_full[s] = 1'b1;
      end
    end
  end

  // Frame ends counted for refusal against the queue's own count: the ends that wait in
  // bs_msr_hold and the one still on its way there, two cycles from its token
  int ends_count_errors = 0;

  for (genvar s = 0; s < NUM_SCALES; s++) begin : g_ends_probe
    always @(negedge clk) begin
      automatic int queued = $countones(dut.g_scale[s].g_on.u_scale.u_hold.end_busy)
          + int'(dut.g_scale[s].g_on.u_scale.frame_end_q) + int'(dut.g_scale[s].g_on.u_scale.end_q);
      if (rst_n && int'(dut.g_scale[s].g_on.u_scale.ends_pending) != queued) begin
        ends_count_errors++;
        fail($sformatf("scale %0d counts %0d frame ends, queue %0d (cycle %0d)", s,
                       dut.g_scale[s].g_on.u_scale.ends_pending, queued, cycle));
      end
    end
  end

  // Points that go out as soon as the scheduler's readiness rule lets them, read their whole
  // Haar window and end as emitted or with a drop reason. A point whose frame is two frames
  // old at a start of frame is stale.
  typedef enum int {
    PT_WAITING,
    PT_EMITTED,
    PT_ROW_LOST,
    PT_DEADLINE,
    PT_STALE
  } point_e;

  int     pt_frame    [$];
  int     pt_scale    [$];
  int     pt_row      [$];
  point_e pt_result   [$];
  longint pt_resolved [$];

  function automatic bit frame_stale(msr_frame f);
    foreach (model.frames[k]) begin
      if (model.frames[k].num >= f.num + 2 && model.frames[k].sof_cycle >= 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic run_point(msr_frame f, int s, int vq, int index);
    int s0 = s + 2;
    int nrows = (f.height + s0 - 1) / s0;
    int top = (vq - DESC_RADIUS_Q) >>> 8;
    int bot = ((vq + DESC_RADIUS_Q) >>> 8) + 1;
    int top_seq;
    int bot_seq;
    int period;
    int first_id;
    int last_id;
    bit all_ok;
    if (top < -1) top = -1;
    if (bot > nrows) bot = nrows;
    while (cycle < f.sof_cycle + 4 || f.sof_cycle < 0) @(negedge clk);
    top_seq = int'(wm.fbase[s][f.tag]) + top;
    bot_seq = int'(wm.fbase[s][f.tag]) + bot;
    period = s0 * ((cfg[0].line_period < cfg[1].line_period) ? int'(cfg[0].line_period)
                                                               : int'(cfg[1].line_period));
    forever begin
      @(negedge clk);
      if (frame_stale(f)) begin
        pt_result[index] = PT_STALE;
        break;
      end
      if (!window_ready(f, s, bot_seq)) begin
        if (time_left(f, s, top_seq, period) < T_ORI) begin
          pt_result[index] = PT_DEADLINE;
          break;
        end
        continue;
      end
      first_id = next_read_id;
      for (int r = top; r < bot; r++) begin
        plan(NUM_SCALES + s, cycle + (r - top), f.tag, r, 0, 1'b0, 1'b0, next_read_id);
        next_read_id++;
      end
      // Points that run at once take ids in between, so keep this point's own range
      last_id = next_read_id;
      wait_reads();
      all_ok = 1'b1;
      for (int id = first_id; id < last_id; id++) begin
        if (!read_ok.exists(id)) fail($sformatf("read %0d of a point has no response", id));
        else if (read_ok[id] != 2'b11) all_ok = 1'b0;
      end
      pt_result[index] = all_ok ? PT_EMITTED : PT_ROW_LOST;
      break;
    end
    pt_resolved[index] = cycle;
  endtask

  // Points of a frame at every scale, every few rows of the configured height
  task automatic frame_points(msr_frame f, int step);
    int base = pt_frame.size();
    for (int s = 0; s < NUM_SCALES; s++) begin
      for (int v = 0; v < (f.height + s + 1) / (s + 2); v += step) begin
        pt_frame.push_back(f.num);
        pt_scale.push_back(s);
        pt_row.push_back(v);
        pt_result.push_back(PT_WAITING);
        pt_resolved.push_back(-1);
      end
    end
    for (int index = base; index < pt_frame.size(); index++) begin
      automatic int k = index;
      fork
        run_point(f, pt_scale[k], pt_row[k] * 256 + 204, k);
      join_none
    end
  endtask

  // Every frame's closure as the model has it, for the newest frame of each tag: set, with
  // its last row, two cycles after its time, and clear two cycles before it
  task automatic check_model_closures(msr_frame list[$]);
    foreach (list[k]) begin
      msr_frame f = list[k];
      bit newest = 1'b1;
      foreach (list[j]) if (list[j].tag == f.tag && list[j].num > f.num) newest = 1'b0;
      if (!newest) continue;
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (f.close_cycle[s] < 0) begin
          fail($sformatf("model: frame %0d scale %0d never closes", f.num, s));
          continue;
        end
        if (!wm.closed[s][f.tag] || int'(wm.last_seq[s][f.tag]) != f.fbase[s] + f.rows[s] - 1)
          fail($sformatf("frame %0d scale %0d: closed %0d, last_seq %0d, expected %0d", f.num,
                         s, wm.closed[s][f.tag], wm.last_seq[s][f.tag],
                         f.fbase[s] + f.rows[s] - 1));
      end
    end
  endtask

  // Closure times of one frame against the model, watched from its end
  task automatic watch_closure(msr_frame f);
    bit seen[NUM_SCALES];
    longint first[NUM_SCALES];
    while (f.eof_cycle < 0) @(negedge clk);
    foreach (seen[s]) seen[s] = 1'b0;
    // The start of frame clears an earlier closure of the same tag two cycles after it
    for (longint t = (f.eof_cycle > f.sof_cycle + 2) ? f.eof_cycle : f.sof_cycle + 3;
         t <= f.eof_cycle + 6000; t++) begin
      idle_until(t);
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (!seen[s] && wm.closed[s][f.tag] && !frame_stale_at(f, t)) begin
          seen[s]  = 1'b1;
          first[s] = t;
        end
      end
    end
    model.settle(cycle);
    for (int s = 0; s < NUM_SCALES; s++) begin
      if (f.close_cycle[s] < 0) continue;
      if (!seen[s] || first[s] < f.close_cycle[s] - 1 || first[s] > f.close_cycle[s] + 2)
        fail($sformatf("frame %0d scale %0d closed at %0d, model %0d", f.num, s,
                       seen[s] ? first[s] : -1, f.close_cycle[s]));
    end
  endtask

  int end_rows_read[NUM_SCALES];


  // The last rows of a frame, read once its closure is known and the rows have settled,
  // while its tag still names it
  task automatic read_end_rows(msr_frame f);
    for (int s = 0; s < NUM_SCALES; s++) begin
      automatic int scale = s;
      fork
        begin
          while (!f.close_final[scale]) begin
            @(negedge clk);
            model.settle(cycle);
          end
          if (f.close_cycle[scale] >= 0) begin
            idle_until(f.close_cycle[scale] + GUARD + 1);
            if (!frame_stale_at(f, cycle + 8)) begin
              for (int r = f.rows[scale] - 3; r <= f.rows[scale] + 1; r++) begin
                for (int c = -2; c <= f.cols(scale) + 1; c++) begin
                  plan(NUM_SCALES + scale, cycle, f.tag, r, c, 1'b0);
                  plan(scale, cycle, f.tag, r, c, 1'b0);
                end
              end
              end_rows_read[scale]++;
            end
          end
        end
      join_none
    end
  endtask

  // True once a later frame with the same tag has started
  function automatic bit frame_stale_at(msr_frame f, longint t);
    foreach (model.frames[k]) begin
      if (model.frames[k].tag == f.tag && model.frames[k].num > f.num
          && model.frames[k].sof_cycle >= 0 && model.frames[k].sof_cycle <= t) return 1'b1;
    end
    return 1'b0;
  endfunction

  // After a burst of frame ends and a long pause: the Haar sides as the model has them, every
  // frame closed, every point resolved by the bound, and the displaced frame's points lost
  task automatic check_displaced(msr_frame all[$], msr_frame displaced, longint bound);
    int done_frames = 0;
    int counts[point_e];
    wait_reads();
    model.settle(cycle);
    for (int s = 0; s < NUM_SCALES; s++) begin
      $display("scale %0d: replays stopped %0d, skipped %0d, ends displaced %0d, frames refused %0d, stale closures %0d, events held at most %0d (store %0d)",
               s, model.sides[s].stops, model.sides[s].skips, model.sides[s].displacements,
               model.sides[s].refusals, model.sides[s].stale_closures, model.sides[s].held_max,
               hold_peak[s]);
    end
    if (model.sides[0].displacements == 0) fail("no frame end was displaced at s0 = 2");
    check_model_closures(all);

    // Points and frame done
    foreach (all[k]) begin
      bit done = 1'b1;
      foreach (pt_frame[i]) begin
        if (pt_frame[i] != all[k].num) continue;
        if (pt_result[i] == PT_WAITING || pt_resolved[i] > bound) done = 1'b0;
      end
      if (done) done_frames++;
    end
    foreach (pt_frame[i]) begin
      if (pt_result[i] == PT_WAITING)
        fail($sformatf("point %0d of frame %0d scale %0d never resolved", i, pt_frame[i],
                       pt_scale[i]));
      else if (pt_resolved[i] > bound)
        fail($sformatf("point %0d of frame %0d scale %0d resolved at %0d, after %0d", i,
                       pt_frame[i], pt_scale[i], pt_resolved[i], bound));
      if (pt_frame[i] == displaced.num && pt_scale[i] == 0 && pt_result[i] != PT_ROW_LOST)
        fail($sformatf("point %0d of the displaced frame ended as %0s", i,
                       pt_result[i].name()));
    end
    foreach (pt_result[i]) counts[pt_result[i]]++;
    $display("points %0d: emitted %0d, ROW_LOST %0d, DEADLINE %0d, STALE %0d; frames done %0d of %0d by cycle %0d",
             pt_result.size(), counts[PT_EMITTED], counts[PT_ROW_LOST], counts[PT_DEADLINE],
             counts[PT_STALE], done_frames, all.size(), bound);
    if (done_frames != all.size()) fail("not every frame was done within the bound");
    read_all(displaced);
  endtask

  int frame_num = 0;

  // A cut frame closes at its time, at the latest C + 15 cycles after its end when nothing
  // is queued before it, its last stored row is live then, and a point whose window reaches
  // past that row is ready by the scheduler's rule.
  int closures = 0;

  task automatic check_closure(msr_frame f, bit first);
    longint t_close[NUM_SCALES];
    while (f.eof_cycle < 0) @(negedge clk);
    for (int s = 0; s < NUM_SCALES; s++) t_close[s] = f.close_cycle[s];
    for (longint t = f.eof_cycle; t <= f.eof_cycle + 4000; t++) begin
      idle_until(t);
      for (int s = 0; s < NUM_SCALES; s++) begin
        int last = f.fbase[s] + f.rows[s] - 1;
        if (t == t_close[s] - 2 && wm.closed[s][f.tag])
          fail($sformatf("frame %0d scale %0d closed early", f.num, s));
        if (t != t_close[s] + 2) continue;
        if (first && f.rows[s] > 0 && t_close[s] - f.eof_cycle > f.cols(s) + 15)
          fail($sformatf("frame %0d scale %0d closed %0d cycles after its end", f.num, s,
                         t_close[s] - f.eof_cycle));
        if (!wm.closed[s][f.tag] || int'(wm.last_seq[s][f.tag]) != last)
          fail($sformatf("frame %0d scale %0d: closed %0d, last_seq %0d, expected %0d (t %0d)",
                         f.num, s, wm.closed[s][f.tag], wm.last_seq[s][f.tag], last, t));
        if (!window_ready(f, s, last + 20))
          fail($sformatf("frame %0d scale %0d: a point past the last row is not ready", f.num,
                         s));
        if (!f.whole) closures++;
        for (int r = f.rows[s] - 2; r <= f.rows[s] + 1; r++) begin
          for (int c = -2; c <= f.cols(s) + 1; c++) begin
            plan(NUM_SCALES + s, cycle, f.tag, r, c, f.rows[s] > 0 && r == f.rows[s] - 2);
            plan(s, cycle, f.tag, r, c, f.rows[s] > 0 && r == f.rows[s] - 2 && c >= -1);
          end
        end
      end
    end
  endtask

  // The store's refusal of a frame against the model's, once its start of frame has
  // passed and while it is still open
  int refusals_checked = 0;

  task automatic check_refusal(msr_frame f);
    logic [NUM_SCALES-1:0] refused;
    while (f.sof_cycle < 0) @(negedge clk);
    idle_until(f.sof_cycle + 3);
    refused = {
      dut.g_scale[3].g_on.u_scale.refused,
      dut.g_scale[2].g_on.u_scale.refused,
      dut.g_scale[1].g_on.u_scale.refused,
      dut.g_scale[0].g_on.u_scale.refused
    };
    for (int s = 0; s < NUM_SCALES; s++) begin
      if (refused[s] != f.refused[s])
        fail($sformatf("frame %0d scale %0d: refused %0d, model %0d", f.num, s, refused[s],
                       f.refused[s]));
      if (f.refused[s]) refusals_checked++;
    end
  endtask

  // A full-width cut frame, then during its replay a 160-pixel frame of two lines, whose
  // 81 events of s0 = 2 wait before its end, and three 64-pixel frames cut two beats into
  // their line 1. Their ends and the 160-pixel frame's end wait at s0 = 2, and the fourth
  // stops the replay. The frames go into all.
  task automatic four_ends(ref msr_frame all[$]);
    msr_frame cut;
    msr_frame wide;
    msr_frame short_frames[3];
    set_period(64);
    cut  = new_frame(MAX_W, 100, MAX_W, 51, 0);
    wide = new_frame(160, 40, 160, 2, 0);
    foreach (short_frames[k]) short_frames[k] = new_frame(64, 40, 64, 1, 2);
    all.push_back(cut);
    all.push_back(wide);
    foreach (short_frames[k]) all.push_back(short_frames[k]);
    drive_frame(cut, 0);
    drive_frame(wide, 0);
    foreach (short_frames[k]) drive_frame(short_frames[k], 0);
  endtask

  // Waits until the model's Haar side of s0 = 2 takes the oldest of four waiting ends in the
  // next cycle, so that a start of frame driven now is counted in the cycle of the take
  task automatic wait_for_take();
    longint start = cycle;
    while (!model.sides[0].takes_end(cycle + 1)) begin
      if (cycle > start + 4000) begin
        fail("model: no frame end taken at s0 = 2 within 4000 cycles");
        return;
      end
      @(negedge clk);
    end
    if (model.sides[0].ends_waiting(cycle + 1) != 4)
      fail($sformatf("model: %0d frame ends wait at s0 = 2 when the oldest is taken",
                     model.sides[0].ends_waiting(cycle + 1)));
    $display("oldest of the waiting frame ends at s0 = 2 taken at cycle %0d", cycle + 1);
  endtask

  // Points of one frame against the outcome given for s0 = 2 and, unless only_first is
  // set, for the other scales
  task automatic expect_points(msr_frame f, point_e first_scale, point_e other_scales,
                               bit only_first = 1'b0);
    int counts[point_e];
    foreach (pt_frame[i]) begin
      point_e want = (pt_scale[i] == 0) ? first_scale : other_scales;
      if (pt_frame[i] != f.num) continue;
      counts[pt_result[i]]++;
      if (only_first && pt_scale[i] != 0) continue;
      if (pt_result[i] != want)
        fail($sformatf("point %0d of frame %0d scale %0d ended as %0s, expected %0s", i, f.num,
                       pt_scale[i], pt_result[i].name(), want.name()));
    end
    $display("frame %0d points: emitted %0d, ROW_LOST %0d, DEADLINE %0d, STALE %0d", f.num,
             counts[PT_EMITTED], counts[PT_ROW_LOST], counts[PT_DEADLINE], counts[PT_STALE]);
  endtask

  function automatic msr_frame new_frame(int width, int height, int line_period, int cut_line,
                                         int cut_len);
    msr_frame f = new(
        frame_num, width, height, line_period, cut_line, cut_len, frame_num * 7919 + 17
    );
    frame_num++;
    return f;
  endfunction

  initial begin
    longint watchdog;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tag";
    model = new(GUARD, MAX_W);
    cfg   = '0;
    set_period(80);
    reset_dut();

    case (test_name)
      "tag": begin
        // Reads of rows not yet written, live, retired and of reused frame tags
        random_reads = 1'b1;
        for (int n = 0; n < 6; n++) begin
          drive_frame(new_frame(64 + 8 * (n % 3), 120 - 10 * (n % 2), 80, -1, 0), 200 * (n % 2));
        end
        // Idle beats inside lines, then small frames, so that a reused frame tag still
        // finds its old rows in the rings
        beat_gaps = 1'b1;
        drive_frame(new_frame(64, 100, 120, -1, 0), 0);
        drive_frame(new_frame(70, 60, 120, 45, 20), 0);
        drive_frame(new_frame(64, 47, 120, -1, 0), 0);
        beat_gaps = 1'b0;
        for (int n = 0; n < 6; n++) drive_frame(new_frame(64, 32, 80, -1, 0), 40);
        random_reads = 1'b0;
        wait_reads();
      end
      "border": begin
        msr_frame f;
        f = new_frame(70, 43, 80, -1, 0);
        drive_frame(f, 40);
        read_all(f);
        f = new_frame(66, 40, 80, -1, 0);
        drive_frame(f, 40);
        read_all(f);
      end
      "flush": begin
        msr_frame f;
        longint   t_end;
        for (int n = 0; n < 3; n++) begin
          f = new_frame(64, 41 + 12 * n, 64, -1, 0);
          fork
            drive_frame(f, 0);
            begin
              while (f.eof_cycle < 0) @(negedge clk);
              t_end = f.eof_cycle;
              idle_until(t_end + 9);
              check_watermarks(f, t_end);
              for (int s = 0; s < NUM_SCALES; s++) begin
                if (wm.closed[s][f.tag]) fail("frame closed before its time");
              end
              idle_until(t_end + EOF_CLOSE);
              for (int s = 0; s < NUM_SCALES; s++) begin
                if (!wm.closed[s][f.tag]) fail("frame not closed at its time");
                if (int'(wm.last_seq[s][f.tag]) != f.fbase[s] + f.rows[s] - 1)
                  fail($sformatf(
                       "scale %0d last_seq %0d, expected %0d",
                       s,
                       wm.last_seq[s][f.tag],
                       f.fbase[s] + f.rows[s] - 1
                       ));
              end
              idle_until(t_end + EOF_CLOSE + 1);
              for (int s = 0; s < NUM_SCALES; s++) begin
                if (int'(wm.haar_newest[s]) != f.fbase[s] + f.rows[s])
                  fail($sformatf("scale %0d lower margin row not passed at +13", s));
              end
              idle_until(t_end + EOF_CLOSE + 2);
              for (int s = 0; s < NUM_SCALES; s++) begin
                if (int'(wm.sii_newest[s]) != f.fbase[s] + f.rows[s] + 1)
                  fail($sformatf("scale %0d gap row not passed at +14", s));
              end
              idle_until(t_end + EOF_ROWS + 4);
              for (int s = 0; s < NUM_SCALES; s++) begin
                if (int'(wm.sii_newest[s]) != f.fbase[s] + f.rows[s] + 1)
                  fail($sformatf("scale %0d sii_newest %0d at the end of frame", s, wm.sii_newest[s]
                       ));
                if (int'(wm.haar_newest[s]) != f.fbase[s] + f.rows[s])
                  fail($sformatf(
                       "scale %0d haar_newest %0d at the end of frame", s, wm.haar_newest[s]));
                if (int'(wm.sii_oldest[s]) != max2(2, f.fbase[s] + f.rows[s] + 2 - SII_ROWS))
                  fail($sformatf("scale %0d sii_oldest %0d at the end of frame", s, wm.sii_oldest[s]
                       ));
                if (int'(wm.haar_oldest[s]) != max2(1, f.fbase[s] + f.rows[s] + 1 - HAAR_ROWS))
                  fail($sformatf(
                       "scale %0d haar_oldest %0d at the end of frame", s, wm.haar_oldest[s]));
              end
              for (int s = 0; s < NUM_SCALES; s++) begin
                for (int r = f.rows[s] - 3; r <= f.rows[s] + 1; r++) begin
                  for (int c = -2; c <= f.cols(s) + 1; c++) begin
                    plan(NUM_SCALES + s, cycle, f.tag, r, c, 1'b0);
                    plan(s, cycle, f.tag, r, c, 1'b0);
                  end
                end
              end
            end
          join
          wait_reads();
        end
      end
      "trunc": begin
        msr_frame cut;
        msr_frame next;
        // A short line at row 57, then at once the next frame; then an early start of frame
        cut  = new_frame(64, 100, 70, 57, 30);
        next = new_frame(64, 100, 70, -1, 0);
        fork
          begin
            drive_frame(cut, 0);
            drive_frame(next, 0);
          end
          begin
            while (cut.eof_cycle < 0) @(negedge clk);
            idle_until(cut.eof_cycle + EOF_CLOSE + GUARD + 1);
            while (next.eof_cycle < 0) begin
              for (int s = 0; s < NUM_SCALES; s++) begin
                for (int r = cut.rows[s] - 4; r <= cut.rows[s] + 20; r += 3) begin
                  plan(s, cycle, cut.tag, r, $urandom % 40 - 2, 1'b0);
                  plan(NUM_SCALES + s, cycle, cut.tag, r, $urandom % 40 - 2, 1'b0);
                end
              end
              wait_reads();
              idle_until(cycle + 37);
            end
          end
        join
        wait_reads();
        cut = new_frame(64, 60, 70, 33, 0);
        drive_frame(cut, 0);
        next = new_frame(64, 40, 70, -1, 0);
        drive_frame(next, 30);
        read_all(cut);
        read_all(next);
      end
      "cut": begin
        msr_frame cut;
        // Short lines on each phase of the sampled lines and early starts of frame, each
        // followed at once by a whole frame, then every block around the cut is read. The
        // last two are 120 pixels wide with a 64-pixel frame after them, the second one cut
        // after its line had started the flushed row.
        for (int n = 0; n < 12; n++) begin
          automatic int cut_line = (n < 10) ? 30 + 7 * n + (n % 3) : 5 * n - 9;
          automatic int width = (n < 10) ? 64 + 2 * n : 120;
          automatic int period = (n < 10) ? 80 : 130;
          cut = new_frame(width, 100, period, cut_line, (n % 4 == 3) ? 0 : 10 + 5 * n);
          drive_frame(cut, (n == 11) ? 2 : 0);
          drive_frame(new_frame(64, 40, period, -1, 0), 30);
          for (int s = 0; s < NUM_SCALES; s++) begin
            for (int r = cut.rows[s] - 4; r <= cut.rows[s] + 3; r++) begin
              for (int c = -3; c <= cut.cols(s) + 2; c++) begin
                plan(s, cycle, cut.tag, r, c, 1'b0);
                plan(NUM_SCALES + s, cycle, cut.tag, r, c, 1'b0);
              end
            end
          end
          wait_reads();
        end
        $display("rows past a cut reported lost: %0d, flushed rows of cut frames read: %0d",
                 cut_lost_rows, cut_flush_rows);
        $display("replays %0d", model.replays);
        if (cut_lost_rows == 0) fail("no read reached past a cut");
        if (cut_flush_rows == 0) fail("no flushed row of a cut frame was read");
      end
      "cut_next": begin
        // Full-width cut frames, each followed at once by a 64-pixel frame at a 64-cycle
        // line period, whose lines meet the replay at s0 = 2. In the second and fourth case
        // that frame is itself cut during the replay, and a whole frame follows it.
        for (int n = 0; n < 4; n++) begin
          msr_frame cut;
          msr_frame next;
          msr_frame last;
          cut = new_frame(MAX_W, 100, MAX_W, 51 + 6 * n, (n < 2) ? 0 : 37);
          next = new_frame(64, 40, 64, (n % 2 == 1) ? 2 : -1, (n == 3) ? 20 : 0);
          last = new_frame(64, 40, 64, -1, 0);
          fork
            begin
              drive_frame(cut, 0);
              drive_frame(next, 0);
              drive_frame(last, 200);
            end
            check_closure(cut, 1'b1);
            check_closure(next, 1'b0);
          join
          wait_reads();
        end
        $display("replays %0d, events held %0d, longest hold %0d cycles, cut frames closed %0d",
                 model.replays, model.held, model.held_max, closures);
        if (model.held == 0) fail("no event met a replay");
        if (closures != 6 * NUM_SCALES) fail("not every cut frame was checked at its closure");
      end
      "cut_burst": begin
        msr_frame cut;
        msr_frame tiny[3];
        msr_frame last;
        // A full-width cut frame followed by three frames of two beats each, whose ends
        // arrive every two cycles during the replay and wait. The cut frame still closes
        // with its last row, the short frames close after it, and a whole frame after a
        // pause reads as in the model.
        cut = new_frame(MAX_W, 100, MAX_W, 51, 0);
        foreach (tiny[k]) tiny[k] = new_frame(64, 40, 64, 0, 2);
        fork
          begin
            drive_frame(cut, 0);
            foreach (tiny[k]) drive_frame(tiny[k], 0);
          end
          check_closure(cut, 1'b1);
        join
        wait_reads();
        idle_until(cycle + 2000);
        for (int s = 0; s < NUM_SCALES; s++) begin
          foreach (tiny[k]) begin
            if (!wm.closed[s][tiny[k].tag] || int'(wm.last_seq[s][tiny[k].tag])
                != tiny[k].fbase[s] - 1)
              fail($sformatf("scale %0d: frame %0d, whose end waited, was not closed", s,
                             tiny[k].num));
          end
        end
        last = new_frame(64, 40, 64, -1, 0);
        drive_frame(last, 40);
        read_all(last);
        if (closures != NUM_SCALES) fail("the cut frame was not checked at its closure");
      end
      "cut_displace": begin
        msr_frame cut;
        msr_frame tiny[3];
        msr_frame mid;
        msr_frame last;
        msr_frame all[$];
        longint bound;
        // A full-width cut frame, then during its replay three frames of two beats, a
        // 64-pixel frame cut at line 6 and one more frame of two beats. The 64-pixel frame's
        // end is the fourth to wait at s0 = 2 and 3, so the replay stops there, and the last
        // end displaces it. Then nothing is sent for four frame times of the 64-pixel frame.
        // Every point must be emitted or dropped within 2,000 cycles of the last end.
        model.exact_ends = 1'b1;
        set_period(64);
        cut = new_frame(MAX_W, 100, MAX_W, 51, 0);
        foreach (tiny[k]) tiny[k] = new_frame(64, 40, 64, 0, 2);
        mid  = new_frame(64, 40, 64, 6, 0);
        last = new_frame(64, 40, 64, 0, 2);
        all.push_back(cut);
        foreach (tiny[k]) all.push_back(tiny[k]);
        all.push_back(mid);
        all.push_back(last);
        frame_points(cut, 2);
        frame_points(mid, 1);
        fork
          begin
            drive_frame(cut, 0);
            foreach (tiny[k]) drive_frame(tiny[k], 0);
            drive_frame(mid, 0);
            drive_frame(last, 0);
          end
          watch_closure(mid);
          watch_closure(last);
        join
        bound = last.eof_cycle + 2000;
        idle_until(last.eof_cycle + 4 * 40 * 64);
        check_displaced(all, mid, bound);
        read_all(mid);
        read_all(last);
      end
      "cut_displace_drain": begin
        msr_frame cut;
        msr_frame wide;
        msr_frame tiny[2];
        msr_frame late;
        msr_frame last;
        msr_frame all[$];
        longint bound;
        // A full-width cut frame, then during its replay a 108-pixel frame cut at line 6,
        // whose 165 events of s0 = 2 wait, and two frames of two beats. The cut frame closes
        // before the next frame with its tag starts, a 64-pixel frame cut at line 2 (one row
        // at s0 = 2). Its end is the fourth to wait while the 108-pixel frame's events
        // drain, and a frame of two beats displaces it. Nothing is sent afterwards.
        model.exact_ends = 1'b1;
        set_period(64);
        cut  = new_frame(MAX_W, 100, MAX_W, 51, 0);
        wide = new_frame(108, 40, 108, 6, 0);
        foreach (tiny[k]) tiny[k] = new_frame(64, 40, 64, 0, 2);
        late = new_frame(64, 40, 64, 2, 0);
        last = new_frame(64, 40, 64, 0, 2);
        all.push_back(cut);
        all.push_back(wide);
        foreach (tiny[k]) all.push_back(tiny[k]);
        all.push_back(late);
        all.push_back(last);
        frame_points(cut, 2);
        frame_points(wide, 2);
        frame_points(late, 1);
        fork
          begin
            drive_frame(cut, 0);
            drive_frame(wide, 0);
            drive_frame(tiny[0], 0);
            drive_frame(tiny[1], 10);
            drive_frame(late, 0);
            drive_frame(last, 0);
          end
          watch_closure(cut);
          watch_closure(late);
          watch_closure(last);
        join
        bound = last.eof_cycle + 2000;
        idle_until(last.eof_cycle + 4 * 40 * 64);
        check_displaced(all, late, bound);
      end
      "cut_refuse": begin
        msr_frame cut;
        msr_frame wide;
        msr_frame short_frames[4];
        msr_frame later[3];
        msr_frame all[$];
        longint bound;
        int later_emitted = 0;
        // A full-width cut frame, then during its replay a 160-pixel frame of two lines,
        // whose 81 events of s0 = 2 wait before its end, and four 64-pixel frames cut two
        // beats into their line 1, which is sampled at s0 = 2. The fourth end to wait stops
        // the replay, and the Haar side still takes the 160-pixel frame's events when the
        // last of these frames ends. That frame started while four ends waited, so s0 = 2
        // refuses it, and its end displaces the newest waiting end. After a pause, whole
        // frames must be stored as usual.
        model.exact_ends = 1'b1;
        set_period(64);
        cut  = new_frame(MAX_W, 100, MAX_W, 51, 0);
        wide = new_frame(160, 40, 160, 2, 0);
        foreach (short_frames[k]) short_frames[k] = new_frame(64, 40, 64, 1, 2);
        all.push_back(cut);
        all.push_back(wide);
        foreach (short_frames[k]) all.push_back(short_frames[k]);
        frame_points(cut, 2);
        frame_points(wide, 1);
        foreach (short_frames[k]) frame_points(short_frames[k], 1);
        fork
          begin
            drive_frame(cut, 0);
            drive_frame(wide, 0);
            foreach (short_frames[k]) drive_frame(short_frames[k], 0);
          end
          watch_closure(wide);
          watch_closure(short_frames[2]);
          watch_closure(short_frames[3]);
          check_refusal(wide);
          foreach (short_frames[k]) check_refusal(short_frames[k]);
        join
        bound = short_frames[3].eof_cycle + 2000;
        idle_until(short_frames[3].eof_cycle + 4 * 40 * 64);
        check_displaced(all, short_frames[2], bound);
        if (!short_frames[3].refused[0]) fail("model: the last short frame was not refused");
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (model.sides[s].refusals != ((s == 0) ? 1 : 0))
            fail($sformatf("model: %0d frames refused at scale %0d", model.sides[s].refusals, s));
        end
        foreach (pt_frame[i]) begin
          if (pt_frame[i] == short_frames[3].num && pt_scale[i] == 0 && pt_result[i] != PT_ROW_LOST)
            fail($sformatf("point %0d of the refused frame ended as %0s", i,
                           pt_result[i].name()));
        end
        read_all(short_frames[3]);

        // Whole frames after the event
        foreach (later[k]) begin
          later[k] = new_frame(64 + 32 * k, 40, 64 + 32 * k, -1, 0);
          frame_points(later[k], 1);
          drive_frame(later[k], 40);
          read_all(later[k]);
        end
        idle_until(cycle + 4 * 40 * 128);
        wait_reads();
        foreach (pt_frame[i]) begin
          foreach (later[k]) begin
            if (pt_frame[i] == later[k].num && pt_result[i] == PT_EMITTED) later_emitted++;
            if (pt_frame[i] == later[k].num && pt_result[i] != PT_EMITTED)
              fail($sformatf("point %0d of whole frame %0d scale %0d ended as %0s", i,
                             pt_frame[i], pt_scale[i], pt_result[i].name()));
          end
        end
        foreach (later[k]) begin
          for (int s = 0; s < NUM_SCALES; s++) begin
            if (later[k].refused[s]) fail($sformatf("whole frame %0d refused", later[k].num));
          end
        end
        $display("refusals checked against the store %0d, points of the whole frames emitted %0d",
                 refusals_checked, later_emitted);
        if (refusals_checked == 0) fail("no refusal was checked against the store");
        if (later_emitted == 0) fail("no point of the whole frames was emitted");
      end
      "refuse_take": begin
        msr_frame all[$];
        msr_frame probe;
        int late = 0;
        // Four frame ends wait at s0 = 2, and a whole 64-pixel frame starts so that its
        // count falls in the cycle in which the Haar side takes the oldest of them (+late=0),
        // or one cycle later (+late=1). The end taken in that cycle still counts, so the frame
        // is refused at s0 = 2 in the first case and stored in the second.
        void'($value$plusargs("late=%d", late));
        model.exact_ends = 1'b1;
        four_ends(all);
        wait_for_take();
        repeat (late) @(negedge clk);
        probe = new_frame(64, 40, 64, -1, 0);
        all.push_back(probe);
        frame_points(probe, 1);
        fork
          drive_frame(probe, 0);
          check_refusal(probe);
          watch_closure(probe);
        join
        idle_until(probe.eof_cycle + 4 * 40 * 64);
        wait_reads();
        model.settle(cycle);
        if (probe.refused[0] != (late == 0))
          fail($sformatf("model: frame refused %0d at s0 = 2 with late = %0d", probe.refused[0],
                         late));
        for (int s = 1; s < NUM_SCALES; s++) begin
          if (probe.refused[s]) fail($sformatf("model: frame refused at scale %0d", s));
        end
        check_model_closures(all);
        expect_points(probe, (late == 0) ? PT_ROW_LOST : PT_EMITTED, PT_EMITTED);
        read_all(probe);
        if (refusals_checked != ((late == 0) ? 1 : 0)) fail("refusal not checked against the store");
      end
      "refuse_reset": begin
        msr_frame all[$];
        msr_frame refused_frame;
        msr_frame first;
        // Four frame ends wait at s0 = 2 and a whole 64-pixel frame is refused there. Reset
        // comes in its line 10. The next frame starts in the first cycle after reset and
        // must be stored at every scale, read as in a new model and have every point
        // emitted.
        model.exact_ends = 1'b1;
        four_ends(all);
        refused_frame = new_frame(64, 40, 64, -1, 0);
        abort_cycle = cycle + 10 * 64 + 20;
        fork
          drive_frame(refused_frame, 0);
          check_refusal(refused_frame);
        join
        if (!refused_frame.refused[0]) fail("model: the frame before reset was not refused");
        rst_n = 1'b0;
        int_if.valid = 1'b0;
        int_if.tok_valid = 1'b0;
        repeat (3) @(negedge clk);
        for (int p = 0; p < NUM_PORTS; p++) begin
          planned[p].delete();
          pending[p].delete();
          req_valid[p] = 1'b0;
        end
        model = new(GUARD, MAX_W);
        model.exact_ends = 1'b1;
        abort_cycle = -1;
        all.delete();
        rst_n = 1'b1;
        first = new_frame(64, 40, 64, -1, 0);
        all.push_back(first);
        frame_points(first, 1);
        fork
          drive_frame(first, 40);
          check_refusal(first);
          watch_closure(first);
        join
        idle_until(first.eof_cycle + 4 * 40 * 64);
        wait_reads();
        model.settle(cycle);
        check_model_closures(all);
        expect_points(first, PT_EMITTED, PT_EMITTED);
        read_all(first);
      end
      "refuse_displaced": begin
        msr_frame all[$];
        msr_frame refused_frames[2];
        longint bound;
        // Four frame ends wait at s0 = 2. A 64-pixel frame cut two beats into its line 1
        // follows and is refused, and its end displaces the newest waiting end. A frame of
        // two beats starts so that its count falls in the cycle of that displacement. It is
        // refused too, and its end displaces the end of the first refused frame.
        model.exact_ends = 1'b1;
        four_ends(all);
        foreach (refused_frames[k]) begin
          refused_frames[k] = new_frame(64, 40, 64, 1 - k, 2);
          all.push_back(refused_frames[k]);
          frame_points(refused_frames[k], 1);
        end
        fork
          begin
            drive_frame(refused_frames[0], 1);
            drive_frame(refused_frames[1], 0);
          end
          check_refusal(refused_frames[0]);
          check_refusal(refused_frames[1]);
          watch_closure(refused_frames[0]);
          watch_closure(refused_frames[1]);
        join
        if (refused_frames[1].sof_cycle + 1 != refused_frames[0].eof_cycle + END_TAKEN)
          fail("the second start of frame is not counted in the cycle of the displacement");
        bound = refused_frames[1].eof_cycle + 2000;
        idle_until(refused_frames[1].eof_cycle + 4 * 40 * 64);
        check_displaced(all, refused_frames[0], bound);
        if (model.sides[0].displacements != 2)
          fail($sformatf("model: %0d frame ends displaced at s0 = 2, expected 2",
                         model.sides[0].displacements));
        foreach (refused_frames[k]) begin
          if (!refused_frames[k].refused[0])
            fail($sformatf("model: frame %0d not refused at s0 = 2", refused_frames[k].num));
          expect_points(refused_frames[k], PT_ROW_LOST, PT_ROW_LOST, 1'b1);
        end
        if (refusals_checked != 2) fail("the two refusals were not checked against the store");
        read_all(refused_frames[0]);
        read_all(refused_frames[1]);
      end
      "cut_fill": begin
        msr_frame cut;
        msr_frame next;
        msr_frame last;
        // A full-width cut frame followed at once by a 66-pixel frame at a 66-cycle line
        // period, the legal next frame that fills the queue of s0 = 2 the most. Nothing may
        // be lost: the replay runs, the cut frame and the next frame read as in the model,
        // and the queue stays below its full level.
        set_period(66);
        cut  = new_frame(MAX_W, 100, MAX_W, 51, 0);
        next = new_frame(66, 40, 66, -1, 0);
        last = new_frame(66, 40, 66, -1, 0);
        fork
          begin
            drive_frame(cut, 0);
            drive_frame(next, 0);
            drive_frame(last, 200);
          end
          check_closure(cut, 1'b1);
          check_closure(next, 1'b0);
        join
        wait_reads();
        model.settle(cycle);
        read_all(next);
        if (model.closure_mismatches() != 0) fail("the two timing models differ");
        for (int s = 0; s < NUM_SCALES; s++) begin
          automatic msr_haar_side side = model.sides[s];
          $display("scale %0d: queue depth %0d, events held at most %0d (store %0d), full level %0d",
                   s, side.depth, side.held_max, hold_peak[s], side.depth - side.spare);
          if (side.stops + side.skips + side.displacements != 0)
            fail($sformatf("model: scale %0d queue full in legal traffic", s));
          if (hold_was_full[s] || side.was_full)
            fail($sformatf("scale %0d queue full: store %0d, model %0d", s, hold_was_full[s],
                           side.was_full));
          if (hold_peak[s] != side.held_max)
            fail($sformatf("scale %0d held %0d events, model %0d", s, hold_peak[s],
                           side.held_max));
        end
        if (model.sides[0].held_max <= model.sides[0].depth - 2 * model.sides[0].spare)
          fail("the queue of s0 = 2 did not reach its spare margin's reach");
        if (closures != NUM_SCALES) fail("the cut frame was not checked at its closure");
      end
      "cut_overfill": begin
        msr_frame cut;
        msr_frame short_frames[8];
        msr_frame last;
        // A full-width cut frame followed by eight frames of two 64-pixel lines, below the
        // 32 lines of the ingress contract. Their last lines are sampled at every scale, so
        // the queue of s0 = 5 passes its full level, and at s0 = 2 four of their ends wait.
        // The replay stops there and the cut frame closes without its flushed row. Every
        // frame reads as in the model, and a whole frame after a pause too.
        model.exact_ends = 1'b1;
        set_period(64);
        cut = new_frame(MAX_W, 100, MAX_W, 51, 0);
        foreach (short_frames[k]) short_frames[k] = new_frame(64, 2, 64, -1, 0);
        fork
          begin
            drive_frame(cut, 0);
            foreach (short_frames[k]) drive_frame(short_frames[k], 0);
          end
          watch_closure(cut);
          read_end_rows(cut);
          begin
            // Each small frame is read once it is closed in every scale
            foreach (short_frames[k]) begin
              automatic msr_frame f = short_frames[k];
              while (f.eof_cycle < 0) @(negedge clk);
              idle_until(f.eof_cycle + 900);
              read_all(f);
            end
          end
        join
        wait_reads();
        model.settle(cycle);
        for (int s = 0; s < NUM_SCALES; s++) begin
          $display("scale %0d: replays stopped %0d, skipped %0d, ends displaced %0d, events held at most %0d (store %0d) of %0d, full level %0d",
                   s, model.sides[s].stops, model.sides[s].skips,
                   model.sides[s].displacements, model.sides[s].held_max, hold_peak[s],
                   model.sides[s].depth, model.sides[s].depth - model.sides[s].spare);
          if (hold_was_full[s] != model.sides[s].was_full)
            fail($sformatf("scale %0d: queue full %0d, model %0d", s, hold_was_full[s],
                           model.sides[s].was_full));
        end
        if (model.sides[3].held_max < model.sides[3].depth - model.sides[3].spare)
          fail("the queue of s0 = 5 never reached its full level");
        if (model.sides[0].stops == 0 || model.sides[3].stops == 0)
          fail("the replay was not stopped at s0 = 2 and 5");
        $display("last rows of the cut frame read at closure: %0d %0d %0d %0d",
                 end_rows_read[0], end_rows_read[1], end_rows_read[2], end_rows_read[3]);
        if (end_rows_read[3] == 0) fail("the stopped replay of s0 = 5 was not read");
        last = new_frame(64, 40, 64, -1, 0);
        drive_frame(last, 40);
        read_all(last);
      end
      "reset": begin
        msr_frame f;
        // Reset in the middle of a frame with reads in flight, a read in the first cycle
        // after reset, then two frames with random reads
        random_reads = 1'b1;
        f = new_frame(64, 120, 80, -1, 0);
        abort_cycle = cycle + 70 * 80 + 33;
        drive_frame(f, 0);
        random_reads = 1'b0;
        rst_n = 1'b0;
        int_if.valid = 1'b0;
        int_if.tok_valid = 1'b0;
        repeat (3) @(negedge clk);
        for (int p = 0; p < NUM_PORTS; p++) begin
          planned[p].delete();
          pending[p].delete();
          req_valid[p] = 1'b0;
        end
        model = new(GUARD, MAX_W);
        abort_cycle = -1;
        rst_n = 1'b1;
        for (int p = 0; p < NUM_PORTS; p++) plan(p, cycle, p % 4, 0, 0, 1'b0);
        wait_reads();
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (wm.fbase_valid[p%NUM_SCALES] != '0 || wm.closed[p%NUM_SCALES] != '0
              || wm.sii_any[p%NUM_SCALES] || wm.haar_any[p%NUM_SCALES])
            fail("watermarks not cleared by reset");
        end
        random_reads = 1'b1;
        drive_frame(new_frame(64, 120, 80, -1, 0), 0);
        drive_frame(new_frame(72, 100, 80, -1, 0), 100);
        random_reads = 1'b0;
        wait_reads();
      end
      "deadline", "deadline_eof": begin
        msr_frame f;
        automatic int height = (test_name == "deadline") ? 200 : 800;
        automatic int period = (test_name == "deadline") ? 200 : 5300;
        set_period(period);
        f = new_frame(64, height, period, -1, 0);
        fork
          drive_frame(f, 8 * period);
          deadline_scale(f, 0, test_name == "deadline");
          deadline_scale(f, 1, test_name == "deadline");
          deadline_scale(f, 2, test_name == "deadline");
          deadline_scale(f, 3, test_name == "deadline");
          if (test_name == "deadline_eof") flush_case(f);
        join
        wait_reads();
        $display(
            "deadline points %0d, dispatched %0d, %0d of them at the deadline, window rows %0d",
            points, tested_points, tight_points, must_rows);
        if (tight_points < points / 3) fail("too few points reached their deadline");
      end
      "cut_deadline": begin
        msr_frame f;
        // Frames of 200 lines cut by an early start of frame at line 151 and by a short
        // line at line 121, which is sampled at s0 = 2, with points of every scale due
        // around the cut. The next frame follows at once.
        set_period(200);
        for (int n = 0; n < 2; n++) begin
          f = (n == 0) ? new_frame(64, 200, 200, 151, 0) : new_frame(64, 200, 200, 121, 30);
          fork
            begin
              drive_frame(f, 0);
              drive_frame(new_frame(64, 64, 200, -1, 0), 1600);
            end
            cut_scale(f, 0);
            cut_scale(f, 1);
            cut_scale(f, 2);
            cut_scale(f, 3);
          join
          wait_reads();
        end
        $display("cut points %0d, %0d of them inside the cut's fast rows", cut_points,
                 exposed_points);
        $display("stored rows read by the open-frame rule %0d, lost %0d; rows that had to be live %0d",
                 open_rule_rows, open_rule_lost, must_rows);
        if (exposed_points == 0) fail("no point went out inside the cut's fast rows");
      end
      default: fail({"unknown test ", test_name});
    endcase

    $display("reads %0d, rows checked %0d, live %0d, lost %0d", checked, checked_rows, live_rows,
             lost_rows);
    if (errors == 0 && checked > 0) $display("TEST PASSED");
    else fail("errors or no reads");
    $finish;
  end

  // Watchdog
  initial begin
    longint limit = 6000000;
    void'($value$plusargs("cycles=%d", limit));
    while (cycle < limit) @(negedge clk);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
