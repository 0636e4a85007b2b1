// Testbench of the detection front end: bs_iig per stream, bs_det and bs_nms, driven by
// generated frames and checked against the reference model.
module fe_tb
  import bs_pkg::*;
  import fe_model_pkg::*;
#(
    parameter int NUM_STREAMS = 4,
    parameter int MAX_WIDTH   = 320,
    parameter int DET_LANES   = 2,
    parameter bit OCTAVE2_EN  = 1'b1
);

  localparam int LB_SLOTS = 57;
  localparam int SLOT_W = $clog2(LB_SLOTS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Stimulus and configuration
  logic        [NUM_STREAMS-1:0]              tvalid;
  logic        [NUM_STREAMS-1:0][  PIX_W-1:0] tdata;
  logic        [NUM_STREAMS-1:0]              tuser;
  logic        [NUM_STREAMS-1:0]              tlast;
  logic        [NUM_STREAMS-1:0]              tready;
  bs_cfg_t     [NUM_STREAMS-1:0][        1:0] cfg;
  logic        [NUM_STREAMS-1:0]              arm_pending;
  logic        [NUM_STREAMS-1:0]              epoch_switch;
  logic        [NUM_STREAMS-1:0][EPOCH_W-1:0] epoch;
  bs_iig_evt_t [NUM_STREAMS-1:0]              evt;
  logic        [NUM_STREAMS-1:0]              overrun;
  logic        [NUM_STREAMS-1:0][ RESP_W-1:0] th_value;
  logic        [NUM_STREAMS-1:0][ FTAG_W-1:0] th_frame;

  logic        [NUM_STREAMS-1:0]              cand_valid;
  bs_cand_t    [NUM_STREAMS-1:0]              cand_data;
  logic        [NUM_STREAMS-1:0]              cand_tok_valid;
  bs_tok_t     [NUM_STREAMS-1:0]              cand_tok;
  logic        [NUM_STREAMS-1:0]              int_valid;
  logic        [NUM_STREAMS-1:0][  POS_W-1:0] int_x;
  logic        [NUM_STREAMS-1:0][  POS_W-1:0] int_y;
  logic        [NUM_STREAMS-1:0][  SII_W-1:0] int_value;
  logic        [NUM_STREAMS-1:0]              int_tok_valid;
  bs_tok_t     [NUM_STREAMS-1:0]              int_tok;
  logic        [NUM_STREAMS-1:0]              lb_tok_valid;
  bs_tok_t     [NUM_STREAMS-1:0]              lb_tok;
  logic        [NUM_STREAMS-1:0]              lb_tok_pop;

  logic [NUM_STREAMS-1:0][ROWSEQ_W-1:0] lb_tok_seq;
  logic [NUM_STREAMS-1:0][  SLOT_W-1:0] lb_tok_slot;

  bs_int_if int_if[NUM_STREAMS] ();
  bs_lb_if lb_if[NUM_STREAMS] ();
  bs_resp_if #(.LANES(DET_LANES)) resp_if ();
  bs_th_if th_if[NUM_STREAMS] ();
  bs_cand_if cand_if[NUM_STREAMS] ();

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    bs_iig #(
        .STREAM_ID (k),
        .MAX_WIDTH (MAX_WIDTH),
        .MAX_HEIGHT(800)
    ) u_iig (
        .clk          (clk),
        .rst_n        (rst_n),
        .s_axis_tvalid(tvalid[k]),
        .s_axis_tready(tready[k]),
        .s_axis_tdata (tdata[k]),
        .s_axis_tuser (tuser[k]),
        .s_axis_tlast (tlast[k]),
        .cfg          (cfg[k]),
        .arm_pending  (arm_pending[k]),
        .epoch_switch (epoch_switch[k]),
        .epoch        (epoch[k]),
        .int_o        (int_if[k]),
        .lb           (lb_if[k]),
        .evt          (evt[k])
    );
    assign th_if[k].threshold = th_value[k];
    assign cand_valid[k] = cand_if[k].valid;
    assign cand_data[k] = cand_if[k].cand;
    assign cand_tok_valid[k] = cand_if[k].tok_valid;
    assign cand_tok[k] = cand_if[k].tok;
    assign int_valid[k] = int_if[k].valid;
    assign int_x[k] = int_if[k].x;
    assign int_y[k] = int_if[k].y;
    assign int_value[k] = int_if[k].value;
    assign int_tok_valid[k] = int_if[k].tok_valid;
    assign int_tok[k] = int_if[k].tok;
    assign lb_tok_valid[k] = lb_if[k].tok_valid;
    assign lb_tok[k] = lb_if[k].tok;
    assign lb_tok_pop[k] = lb_if[k].tok_pop;
    assign lb_tok_seq[k] = lb_if[k].tok_seq;
    assign lb_tok_slot[k] = lb_if[k].tok_slot;
    assign th_if[k].frame = th_frame[k];
  end

  bs_det #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (800),
      .OCTAVE2_EN (OCTAVE2_EN),
      .DET_LANES  (DET_LANES)
  ) u_det (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .lb     (lb_if),
      .resp   (resp_if),
      .overrun(overrun)
  );

  bs_nms #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (800),
      .OCTAVE2_EN (OCTAVE2_EN),
      .DET_LANES  (DET_LANES)
  ) u_nms (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .resp (resp_if),
      .th   (th_if),
      .cand (cand_if)
  );

  // Frame plan of one stream
  typedef struct {
    int width;
    int height;
    int period;
    int kind;
    int cut_row;
    int cut_kind;
    int cut_len;
    int blank;
    int fast;
    int idle;
    bit arm;
    bit enable;
    bit refused;
    int reset_line;
    int reset_col;
    bit stray;
    longint th_init;
  } plan_t;

  localparam int CUT_NONE = 0;
  localparam int CUT_SHORT = 1;
  localparam int CUT_LONG = 2;
  localparam int CUT_TUSER = 3;

  typedef struct {
    fe_model model;
    int      rows;
    bit      truncated;
  } expect_t;

  expect_t                   expected              [NUM_STREAMS] [$];
  plan_t                     plans                 [NUM_STREAMS] [$];
  int                        errors = 0;
  int                        violating = -1;
  bit                        want_overrun = 0;
  int                        frames_checked        [NUM_STREAMS];
  int                        cands_checked         [NUM_STREAMS];
  int                        ingress_errs          [NUM_STREAMS];
  int                        timing_errs           [NUM_STREAMS];
  int                        overruns              [NUM_STREAMS];
  int                        integrals_checked = 0;
  int                        seed = 1;
  longint                    cycle = 0;
  bit      [NUM_STREAMS-1:0] done;
  bit                        abort = 1'b0;
  bit      [NUM_STREAMS-1:0] running = '0;
  int                        reset_at = 0;
  plan_t                     after_reset           [NUM_STREAMS] [$];
  int                        th_step = 0;
  bit                        reset_on_cand = 0;
  longint                    last_end_tok = -1000;
  longint                    reset_end = -1;
  int                        th_updates = 0;
  bit                        reset_request = 1'b0;
  bit                        strict_reset = 1'b0;

  // Quiet gap after an end token and the threshold update of the admission unit
  localparam int EOF_QUIET = 12;
  int th_delay = 4;

  // With th_loop set, the threshold follows the admission unit's loop instead of a table.
  // No point is capped here, so every candidate of a frame counts as admitted.
  localparam int LOOP_MIN_PTS = 40;
  localparam int LOOP_GAIN = 2;
  bit th_loop = 1'b0;
  int frame_cands[NUM_STREAMS];
  int last_epoch[NUM_STREAMS];
  longint th_used[NUM_STREAMS][$];

  function automatic void fail(string msg);
    $display("TEST FAILED: %s", msg);
    errors++;
  endfunction

  // Image content
  function automatic void fill(fe_model m, int kind, int frame_seed);
    int rnd;
    rnd = frame_seed;
    case (kind)
      0: begin
        // Blobs on a flat background
        int cx[12], cy[12], rr[12], amp[12];
        for (int i = 0; i < 12; i++) begin
          cx[i]  = $urandom(rnd + i) % m.width;
          cy[i]  = $urandom(rnd + 100 + i) % m.height;
          rr[i]  = 2 + $urandom(rnd + 200 + i) % 7;
          amp[i] = 60 + $urandom(rnd + 300 + i) % 120;
        end
        foreach (m.pix[y, x]) begin
          int v;
          v = 40;
          for (int i = 0; i < 12; i++) begin
            int d2;
            d2 = (x - cx[i]) * (x - cx[i]) + (y - cy[i]) * (y - cy[i]);
            if (d2 < rr[i] * rr[i]) v += amp[i] * (rr[i] * rr[i] - d2) / (rr[i] * rr[i]);
          end
          m.pix[y][x] = (v > 255) ? 8'd255 : 8'(v);
        end
      end
      1: begin
        // Two crossed gratings
        foreach (m.pix[y, x]) begin
          int tx, ty;
          tx = (x * 7) % 40;
          ty = (y * 5 + x) % 52;
          tx = (tx < 20) ? tx : 40 - tx;
          ty = (ty < 26) ? ty : 52 - ty;
          m.pix[y][x] = 8'(20 + tx * 5 + ty * 3);
        end
      end
      default: begin
        // Blocky texture
        int cells[16][16];
        for (int i = 0; i < 16; i++)
        for (int j = 0; j < 16; j++) cells[i][j] = $urandom(rnd + i * 16 + j) % 256;
        foreach (m.pix[y, x]) begin
          m.pix[y][x] = 8'((cells[(y/5)%16][(x/6)%16] * 3 + cells[(y/3)%16][(x/4)%16]) / 4);
        end
      end
    endcase
  endfunction

  // Configuration of a stream's next frame, armed so it switches at the next tuser
  task automatic load_bank(int k, int bank, plan_t p);
    cfg[k][bank].enable = p.enable;
    cfg[k][bank].width = POS_W'(p.width);
    cfg[k][bank].height = POS_W'(p.height);
    cfg[k][bank].line_period = LINE_PERIOD_W'(p.period);
    cfg[k][bank].th_init = (p.th_init >= 0) ? RESP_W'(p.th_init) : th_value[k];
  endtask

  task automatic arm(int k, plan_t p);
    load_bank(k, (epoch[k] + 1) % 2, p);
    arm_pending[k] = 1'b1;
  endtask

  // Pixel driver of one stream
  task automatic drive(int k);
    int frame_no;
    running[k] = 1'b1;
    frame_no   = 0;
    while (plans[k].size() > 0) begin
      plan_t p;
      expect_t e;
      fe_model m;
      int rows_sent;
      p = plans[k].pop_front();
      m = new(p.width, p.height);
      fill(m, p.kind, seed * 1000 + k * 100 + frame_no);
      rows_sent = p.height;
      if (p.cut_kind != CUT_NONE && p.cut_kind != CUT_LONG) rows_sent = p.cut_row;
      m.rows = rows_sent;
      m.run(OCTAVE2_EN);
      e.model = m;
      e.rows = rows_sent;
      e.truncated = (rows_sent != p.height);
      if (p.arm) arm(k, p);
      if (p.enable && !p.refused && !p.stray) expected[k].push_back(e);
      for (int y = 0; y < p.height; y++) begin
        int len;
        len = p.width;
        if (p.cut_kind == CUT_SHORT && y == p.cut_row) begin
          len = (p.cut_len > 0) ? p.cut_len : p.width / 2;
        end
        if (p.cut_kind == CUT_LONG && y == p.cut_row) len = p.width + 5;
        if (p.cut_kind == CUT_TUSER && y == p.cut_row) break;
        for (int x = 0; x < len; x++) begin
          @(negedge clk);
          while (x > 0 && p.idle > 0 && !abort && $urandom_range(99) < p.idle) begin
            if (tvalid[k] && tuser[k]) arm_pending[k] = 1'b0;
            tvalid[k] = 1'b0;
            tuser[k]  = 1'b0;
            tlast[k]  = 1'b0;
            @(negedge clk);
          end
          if (abort) begin
            tvalid[k]  = 1'b0;
            tuser[k]   = 1'b0;
            tlast[k]   = 1'b0;
            running[k] = 1'b0;
            return;
          end
          if (y == p.reset_line && x == p.reset_col) reset_request = 1'b1;
          if (tvalid[k] && tuser[k]) arm_pending[k] = 1'b0;
          tvalid[k] = 1'b1;
          tdata[k]  = (x < p.width) ? m.pix[y][x] : 8'hee;
          tuser[k]  = (x == 0 && y == 0 && !p.stray);
          tlast[k]  = (x == len - 1);
          @(posedge clk);
        end
        @(negedge clk);
        if (tvalid[k] && tuser[k]) arm_pending[k] = 1'b0;
        tvalid[k] = 1'b0;
        tuser[k]  = 1'b0;
        tlast[k]  = 1'b0;
        if (p.cut_kind == CUT_SHORT && y == p.cut_row) break;
        for (int i = 0; i < ((p.fast > 0) ? p.fast : p.period) - len - 1; i++) begin
          @(negedge clk);
          if (abort) begin
            running[k] = 1'b0;
            return;
          end
        end
      end
      for (int i = 0; i < p.blank; i++) begin
        @(negedge clk);
        if (abort) begin
          running[k] = 1'b0;
          return;
        end
      end
      frame_no++;
    end
    running[k] = 1'b0;
    done[k] = 1'b1;
  endtask

  // Candidate and token monitor of one stream
  task automatic monitor(int k);
    fe_cand_t got[4][$];
    bit open;
    open = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        open = 0;
        last_epoch[k] = -1;
        continue;
      end
      if (cand_valid[k]) begin
        fe_cand_t c;
        c.scale = cand_data[k].scale;
        c.x = cand_data[k].x;
        c.y = cand_data[k].y;
        c.sigma = cand_data[k].sigma;
        c.response = cand_data[k].response;
        c.lap = cand_data[k].lap_sign;
        if (!open) fail($sformatf("stream %0d candidate outside a frame", k));
        got[c.scale].push_back(c);
        frame_cands[k]++;
      end
      if (cand_tok_valid[k] && cand_tok[k].epoch_only) begin
        if (open) fail($sformatf("stream %0d epoch-only token inside a frame", k));
        last_epoch[k] = cand_tok[k].epoch;
      end
      if (cand_tok_valid[k] && !cand_tok[k].eof && !cand_tok[k].epoch_only) begin
        if (open) fail($sformatf("stream %0d start token inside a frame", k));
        open = 1;
        for (int s = 0; s < 4; s++) got[s].delete();
        frame_cands[k] = 0;
        // A new epoch starts from its TH_INIT
        if (th_loop && int'(cand_tok[k].epoch) != last_epoch[k])
          th_value[k] = cfg[k][cand_tok[k].epoch[0]].th_init;
        last_epoch[k] = cand_tok[k].epoch;
      end
      if (cand_tok_valid[k] && cand_tok[k].eof) begin
        expect_t  e;
        fe_cand_t want[4][$];
        if (!open) fail($sformatf("stream %0d end token outside a frame", k));
        open = 0;
        if (expected[k].size() == 0) begin
          fail($sformatf("stream %0d unexpected frame", k));
          continue;
        end
        e = expected[k].pop_front();
        th_used[k].push_back(th_value[k]);
        if (cand_tok[k].rows != POS_W'(e.rows) || cand_tok[k].truncated != e.truncated)
          fail($sformatf(
               "stream %0d end token rows %0d truncated %0d, expected %0d %0d",
               k,
               cand_tok[k].rows,
               cand_tok[k].truncated,
               e.rows,
               e.truncated
               ));
        // The stream that breaks its line period may lose rows, so only its tokens count
        if (k == violating) begin
          frames_checked[k]++;
          continue;
        end
        foreach (e.model.cands[i]) begin
          if (e.model.cands[i].response > longint'(th_value[k]))
            want[e.model.cands[i].scale].push_back(e.model.cands[i]);
        end
        for (int s = 0; s < 4; s++) begin
          if (got[s].size() != want[s].size()) begin
            fail($sformatf(
                 "stream %0d frame %0d scale %0d: %0d candidates, expected %0d",
                 k,
                 frames_checked[k],
                 s,
                 got[s].size(),
                 want[s].size()
                 ));
          end
          for (int i = 0; i < got[s].size() && i < want[s].size(); i++) begin
            if (got[s][i] != want[s][i]) begin
              fail($sformatf(
                   "stream %0d scale %0d cand %0d: got x %0d y %0d sg %0d r %0d l %0d, expected x %0d y %0d sg %0d r %0d l %0d",
                   k,
                   s,
                   i,
                   got[s][i].x,
                   got[s][i].y,
                   got[s][i].sigma,
                   got[s][i].response,
                   got[s][i].lap,
                   want[s][i].x,
                   want[s][i].y,
                   want[s][i].sigma,
                   want[s][i].response,
                   want[s][i].lap
                   ));
              break;
            end
          end
          cands_checked[k] += got[s].size();
        end
        frames_checked[k]++;
      end
    end
  endtask

  // Integral monitor: every value against the model of the frame being ingested
  task automatic integrals(int k);
    int frame;
    frame = 0;
    forever begin
      @(posedge clk);
      if (int_tok_valid[k] && int_tok[k].eof) frame++;
      if (int_valid[k]) begin
        expect_t e;
        longint  want;
        int x, y;
        x = int_x[k];
        y = int_y[k];
        if (expected[k].size() == 0) continue;
        e = expected[k][$];
        if (y < e.model.rows && x < e.model.width) begin
          want = e.model.integral[y][x];
          if (longint'(int_value[k]) != want) begin
            fail(
                $sformatf(
                "stream %0d integral at (%0d, %0d) = %0d, expected %0d", k, x, y, int_value[k], want
                ));
          end
          integrals_checked++;
        end
      end
    end
  endtask

  // Event counters
  always @(posedge clk) begin
    cycle++;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (evt[k].ingress_err) ingress_errs[k]++;
      if (evt[k].timing_err) timing_errs[k]++;
      if (overrun[k]) overruns[k]++;
    end
  end

  // Tokens into the detector and out of suppression, and starts of frame
  typedef struct {
    bs_tok_t tok;
    longint  cycle;
    int      seq;
    int      slot;
  } tok_log_t;

  typedef struct {
    longint cycle;
    bit     switched;
    int     held;
    int     epoch;
  } sof_log_t;

  tok_log_t lb_log  [NUM_STREAMS] [$];
  tok_log_t out_log [NUM_STREAMS] [$];
  sof_log_t sof_log [NUM_STREAMS] [$];
  int       held    [NUM_STREAMS];
  bit       sof_seen[NUM_STREAMS];

  // The count follows the line buffer port, a few cycles behind the ingress's own count.
  // It can never pass the detector's four places.
  always @(posedge clk) begin
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (!rst_n) begin
        held[k] = 0;
        sof_seen[k] = 0;
        continue;
      end

      if (sof_seen[k]) sof_log[k][$].epoch = epoch[k];
      sof_seen[k] = tvalid[k] && tuser[k];
      if (sof_seen[k]) sof_log[k].push_back(sof_log_t'{cycle, epoch_switch[k], held[k], -1});

      if (lb_tok_valid[k])
        lb_log[k].push_back(tok_log_t'{lb_tok[k], cycle, lb_tok_seq[k], lb_tok_slot[k]});
      if (cand_tok_valid[k]) out_log[k].push_back(tok_log_t'{cand_tok[k], cycle, -1, -1});
      held[k] += int'(lb_tok_valid[k]) - int'(lb_tok_pop[k]);
      if (held[k] > 4 || held[k] < 0)
        fail($sformatf("stream %0d holds %0d tokens in the detector", k, held[k]));
    end
  end

  // Resets in mid-traffic, with the count and ingress errors of every stream as they stood
  typedef struct {
    longint start;
    longint stop;
    int     held[NUM_STREAMS];
    int     ingress[NUM_STREAMS];
  } reset_log_t;

  reset_log_t reset_log[$];
  bit         rst_was = 1'b0;

  // Quiet front end in reset, from its second cycle on, and no integral without a frame
  always @(posedge clk) begin
    if (strict_reset) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (tready[k] != rst_n)
          fail($sformatf("stream %0d tready %0d with rst_n %0d", k, tready[k], rst_n));
        if (!rst_n && !rst_was && (lb_tok_valid[k] || lb_tok_pop[k] || cand_valid[k] ||
                                   cand_tok_valid[k] || int_valid[k] || int_tok_valid[k] ||
                                   evt[k].ingress_err || evt[k].timing_err || overrun[k]))
          fail($sformatf("stream %0d output in reset at cycle %0d", k, cycle));
        if (rst_n && expected[k].size() == 0 && (int_valid[k] || int_tok_valid[k]))
          fail($sformatf("stream %0d integral output with no frame taken, cycle %0d", k, cycle));
      end
    end
    rst_was = rst_n;
  end

  // Nothing leaves for any stream in the quiet cycles after an end token
  always @(posedge clk) begin
    if (!rst_n) begin
      last_end_tok = -1000;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if ((cand_valid[k] || cand_tok_valid[k]) && cycle - last_end_tok <= EOF_QUIET)
          fail($sformatf(
               "stream %0d output %0d cycles after an end token", k, cycle - last_end_tok
               ));
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (cand_tok_valid[k] && cand_tok[k].eof) last_end_tok = cycle;
      end
    end
  end

  // Threshold update after each end token, as the admission unit makes it
  localparam int TH_STEPS = 4;
  int th_table[TH_STEPS] = '{700, 9000, 150, 3000};

  function automatic logic [RESP_W-1:0] loop_next(logic [RESP_W-1:0] th, int admitted);
    longint next;
    next = longint'(th) + ((admitted - LOOP_MIN_PTS) >>> LOOP_GAIN);
    if (next < 0) next = 0;
    if (next > 64'hFFFF_FFFF) next = 64'hFFFF_FFFF;
    return RESP_W'(next);
  endfunction

  task automatic update_threshold(int k, int step, logic [FTAG_W-1:0] frame, int admitted);
    repeat (th_delay) @(posedge clk);
    if (!rst_n) return;
    if (th_step > 0) begin
      th_value[k] = RESP_W'(th_table[step%TH_STEPS]);
      th_updates++;
    end else if (th_loop) begin
      th_value[k] = loop_next(th_value[k], admitted);
    end
    th_frame[k] = frame + 1'b1;
  endtask

  // Every end token gets its update, which suppression waits for, and the value changes
  // only in the tests that step it
  always @(posedge clk) begin
    if (!rst_n) begin
      th_frame = '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (cand_tok_valid[k] && cand_tok[k].eof) begin
          automatic int kk = k;
          automatic int step = frames_checked[k] + k;
          automatic logic [FTAG_W-1:0] frame = cand_tok[k].frame;
          automatic int admitted = frame_cands[k];
          fork
            update_threshold(kk, step, frame, admitted);
          join_none
        end
      end
    end
  end

  // Scenarios
  function automatic plan_t mk(int width, int height, int period, int kind);
    plan_t p;
    p.width = width;
    p.height = height;
    p.period = period;
    p.kind = kind;
    p.cut_row = 0;
    p.cut_kind = CUT_NONE;
    p.cut_len = 0;
    p.blank = 200;
    p.fast = 0;
    p.idle = 0;
    p.arm = 1'b0;
    p.enable = 1'b1;
    p.refused = 1'b0;
    p.reset_line = -1;
    p.reset_col = 0;
    p.stray = 1'b0;
    p.th_init = -1;
    return p;
  endfunction

  // A frame of two beats whose first line is short
  function automatic plan_t tiny(bit enable, bit armed, bit refused);
    plan_t p;
    p = mk(4, 4, 0, 0);
    p.enable = enable;
    p.arm = armed;
    p.refused = refused;
    p.cut_kind = CUT_SHORT;
    return p;
  endfunction

  // Token checks of refuse_disabled
  typedef struct {
    bit eof;
    bit epoch_only;
    int epoch;
    int frame_num;
    int rows;
    int seq;
  } tok_want_t;

  function automatic tok_want_t tok_want(bit eof, bit epoch_only, int epoch, int frame_num,
                                         int rows);
    tok_want_t t;
    t.eof = eof;
    t.epoch_only = epoch_only;
    t.epoch = epoch;
    t.frame_num = frame_num;
    t.rows = rows;
    t.seq = -1;
    return t;
  endfunction

  function automatic tok_want_t tok_start(int epoch, int frame_num, int seq);
    tok_want_t t;
    t = tok_want(0, 0, epoch, frame_num, 0);
    t.seq = seq;
    return t;
  endfunction

  // With prefix set, the tokens seen may stop short of the list, as when a reset cuts them off
  function automatic void check_tokens(string where, tok_log_t got[$], tok_want_t want[$],
                                       bit prefix = 0);
    if (got.size() > want.size() || (!prefix && got.size() != want.size()))
      fail($sformatf("%s: %0d tokens, expected %0d", where, got.size(), want.size()));
    for (int i = 0; i < got.size() && i < want.size(); i++) begin
      bs_tok_t t;
      bit match;
      t = got[i].tok;
      match = (t.eof == want[i].eof) && (t.epoch_only == want[i].epoch_only);
      if (want[i].eof) match &= (int'(t.rows) == want[i].rows);
      else match &= (int'(t.epoch) == want[i].epoch) && (int'(t.frame_num) == want[i].frame_num);
      if (want[i].seq >= 0 && got[i].seq >= 0) begin
        if (got[i].seq != want[i].seq || got[i].slot != want[i].seq % LB_SLOTS)
          fail($sformatf(
               "%s token %0d: line %0d slot %0d, expected %0d %0d",
               where,
               i,
               got[i].seq,
               got[i].slot,
               want[i].seq,
               want[i].seq % LB_SLOTS
               ));
      end
      if (!match)
        fail($sformatf(
             "%s token %0d at cycle %0d: eof %0d epoch-only %0d epoch %0d frame %0d rows %0d, expected %0d %0d %0d %0d %0d",
             where,
             i,
             got[i].cycle,
             t.eof,
             t.epoch_only,
             t.epoch,
             t.frame_num,
             t.rows,
             want[i].eof,
             want[i].epoch_only,
             want[i].epoch,
             want[i].frame_num,
             want[i].rows
             ));
    end
  endfunction

  // Frames of stream 0: cut, short, disabled with an arm, the same refused, disabled
  // without an arm, whole
  function automatic void check_refuse_disabled();
    tok_want_t want[$];
    bit switched[6] = '{1, 0, 1, 1, 0, 1};
    int epochs[6] = '{1, 1, 2, 3, 3, 0};

    want.push_back(tok_want(0, 0, 1, 0, 0));
    want.push_back(tok_want(1, 0, 0, 0, 60));
    want.push_back(tok_want(0, 0, 1, 1, 0));
    want.push_back(tok_want(1, 0, 0, 0, 0));
    want.push_back(tok_want(0, 1, 2, 1, 0));
    want.push_back(tok_want(0, 1, 3, 1, 0));
    want.push_back(tok_want(0, 0, 0, 2, 0));
    want.push_back(tok_want(1, 0, 0, 0, 48));
    check_tokens("detector input", lb_log[0], want);
    check_tokens("suppression output", out_log[0], want);

    if (sof_log[0].size() != 6) begin
      fail($sformatf("%0d starts of frame, expected 6", sof_log[0].size()));
      return;
    end
    foreach (sof_log[0][i]) begin
      if (sof_log[0][i].switched != switched[i] || sof_log[0][i].epoch != epochs[i])
        fail($sformatf(
             "frame %0d: epoch switch %0d, epoch %0d, expected %0d %0d",
             i,
             sof_log[0][i].switched,
             sof_log[0][i].epoch,
             switched[i],
             epochs[i]
             ));
    end

    // The count seen at the detector's port stands for the ingress's own count here,
    // because the last token before each of these starts was sent 200 cycles earlier.
    if (sof_log[0][2].held != 3)
      fail($sformatf(
           "%0d tokens held at the first disabled frame, expected 3", sof_log[0][2].held));
    if (sof_log[0][3].held != 4)
      fail($sformatf("%0d tokens held at the refused frame, expected 4", sof_log[0][3].held));
    foreach (lb_log[0][i]) begin
      if (lb_log[0][i].cycle >= sof_log[0][3].cycle && lb_log[0][i].cycle < sof_log[0][4].cycle)
        fail($sformatf(
             "token at cycle %0d between the refused frame and the next", lb_log[0][i].cycle));
    end
  endfunction

  // Threshold of the epoch that the cut frame of one_beat opens: the median response of the
  // next frame, so that this candidate passes the next frame's threshold T - 10 and not T
  longint one_beat_th;

  function automatic longint continued_threshold(int width, int height, int kind, int frame_no);
    fe_model m;
    longint responses[$];
    m = new(width, height);
    fill(m, kind, seed * 1000 + frame_no);
    m.run(OCTAVE2_EN);
    foreach (m.cands[i]) responses.push_back(m.cands[i].response);
    if (responses.size() == 0) begin
      fail("no candidate in the frame after the cut one");
      return 4096;
    end
    responses.sort();
    return responses[responses.size()/2];
  endfunction

  // Stream 0 of one_beat: whole, cut after one pixel, whole in the same epoch, one pixel,
  // whole
  function automatic void check_one_beat();
    tok_want_t want[$];
    bit switched[5] = '{1, 1, 0, 1, 1};
    int epochs[5] = '{1, 2, 2, 3, 0};
    longint after_cut;

    want.push_back(tok_start(1, 0, 0));
    want.push_back(tok_want(1, 0, 0, 0, 48));
    want.push_back(tok_start(2, 1, 48));
    want.push_back(tok_want(1, 0, 0, 0, 0));
    want.push_back(tok_start(2, 2, 49));
    want.push_back(tok_want(1, 0, 0, 0, 48));
    want.push_back(tok_start(3, 3, 97));
    want.push_back(tok_want(1, 0, 0, 0, 1));
    want.push_back(tok_start(0, 4, 98));
    want.push_back(tok_want(1, 0, 0, 0, 48));
    check_tokens("detector input", lb_log[0], want);
    check_tokens("suppression output", out_log[0], want);

    if (sof_log[0].size() != 5) begin
      fail($sformatf("%0d starts of frame, expected 5", sof_log[0].size()));
    end else begin
      foreach (sof_log[0][i]) begin
        if (sof_log[0][i].switched != switched[i] || sof_log[0][i].epoch != epochs[i])
          fail($sformatf(
               "frame %0d: epoch switch %0d, epoch %0d, expected %0d %0d",
               i,
               sof_log[0][i].switched,
               sof_log[0][i].epoch,
               switched[i],
               epochs[i]
               ));
      end
    end

    // The cut frame runs at its epoch's TH_INIT, and with no point admitted the next frame
    // is compared with T + ((0 - 40) >>> 2)
    after_cut = one_beat_th - 10;
    if (frames_checked[0] != 5 || th_used[0].size() != 5) begin
      fail($sformatf("%0d frames checked at the output, expected 5", frames_checked[0]));
    end else if (th_used[0][1] != one_beat_th || th_used[0][2] != after_cut) begin
      fail($sformatf(
           "thresholds %0d and %0d after the cut, expected %0d %0d",
           th_used[0][1],
           th_used[0][2],
           one_beat_th,
           after_cut
           ));
    end
  endfunction

  // Parts of a run between resets
  function automatic int part_of(longint at);
    int part;
    part = 0;
    foreach (reset_log[i]) if (reset_log[i].start < at) part++;
    return part;
  endfunction

  // Stream 0 of refuse_reset, in the four parts that its three resets divide it into. The
  // frame that meets the third reset with its tuser beat has no epoch logged (-1).
  localparam int REFUSE_PARTS = 4;

  function automatic void check_refuse_reset();
    tok_want_t want[REFUSE_PARTS][$];
    tok_log_t lb_part[REFUSE_PARTS][$];
    tok_log_t out_part[REFUSE_PARTS][$];
    int parts[23] = '{0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 2, 2, 2, 3, 3, 3, 3, 3};
    bit switched[23] = '{1, 0, 1, 1, 0, 1, 0, 1, 1, 1, 1, 1, 0, 1, 0, 1, 1, 1, 0, 1, 1, 1, 1};
    int epochs[23] = '{1, 1, 2, 3, 0, 1, 1, 2, 3, 0, 1, 2, 0, 1, 1, 2, 3, -1, 0, 1, 2, 3, 0};
    int held_at[23] = '{0, 1, 3, 4, 0, 0, 1, 3, 4, 0, 1, 2, 0, 1, 3, 0, 0, 1, 0, 1, 3, 4, 0};
    int held_reset[REFUSE_PARTS-1] = '{4, 3, 1};
    int ingress_want[REFUSE_PARTS] = '{3, 4, 4, 3};

    if (reset_log.size() != REFUSE_PARTS - 1) begin
      fail($sformatf("%0d resets, expected %0d", reset_log.size(), REFUSE_PARTS - 1));
      return;
    end
    foreach (reset_log[i]) begin
      if (reset_log[i].held[0] != held_reset[i])
        fail($sformatf(
             "%0d tokens held at reset %0d, expected %0d", reset_log[i].held[0], i, held_reset[i]
             ));
    end

    // Cut frame, short frame, disabled with an arm, refused
    want[0].push_back(tok_start(1, 0, 0));
    want[0].push_back(tok_want(1, 0, 0, 0, 60));
    want[0].push_back(tok_start(1, 1, 61));
    want[0].push_back(tok_want(1, 0, 0, 0, 0));
    want[0].push_back(tok_want(0, 1, 2, 1, 0));

    // Stray beats, disabled frame, cut, short, disabled with an arm, refused, then cut,
    // disabled with an arm and the frame in progress at the second reset
    want[1].push_back(tok_start(1, 0, 0));
    want[1].push_back(tok_want(1, 0, 0, 0, 60));
    want[1].push_back(tok_start(1, 1, 61));
    want[1].push_back(tok_want(1, 0, 0, 0, 0));
    want[1].push_back(tok_want(0, 1, 2, 1, 0));
    want[1].push_back(tok_start(0, 2, 62));
    want[1].push_back(tok_want(1, 0, 0, 0, 60));
    want[1].push_back(tok_want(0, 1, 1, 2, 0));
    want[1].push_back(tok_start(2, 3, 123));

    // Cut, short, refused, whole, then cut and the frame whose tuser beat meets the reset
    want[2].push_back(tok_start(0, 0, 0));
    want[2].push_back(tok_want(1, 0, 0, 0, 60));
    want[2].push_back(tok_start(1, 1, 61));
    want[2].push_back(tok_want(1, 0, 0, 0, 0));
    want[2].push_back(tok_start(2, 2, 62));
    want[2].push_back(tok_want(1, 0, 0, 0, 48));
    want[2].push_back(tok_start(3, 3, 110));
    want[2].push_back(tok_want(1, 0, 0, 0, 60));

    // Cut, short, disabled with an arm, refused, whole
    want[3].push_back(tok_start(0, 0, 0));
    want[3].push_back(tok_want(1, 0, 0, 0, 60));
    want[3].push_back(tok_start(1, 1, 61));
    want[3].push_back(tok_want(1, 0, 0, 0, 0));
    want[3].push_back(tok_want(0, 1, 2, 1, 0));
    want[3].push_back(tok_start(0, 2, 62));
    want[3].push_back(tok_want(1, 0, 0, 0, 48));

    foreach (lb_log[0][i]) lb_part[part_of(lb_log[0][i].cycle)].push_back(lb_log[0][i]);
    foreach (out_log[0][i]) out_part[part_of(out_log[0][i].cycle)].push_back(out_log[0][i]);
    for (int part = 0; part < REFUSE_PARTS; part++) begin
      check_tokens($sformatf("detector input, part %0d", part), lb_part[part], want[part]);
      check_tokens($sformatf("suppression output, part %0d", part), out_part[part], want[part],
                   part < REFUSE_PARTS - 1);
    end

    if (sof_log[0].size() != 23) begin
      fail($sformatf("%0d starts of frame, expected 23", sof_log[0].size()));
    end else begin
      foreach (sof_log[0][i]) begin
        int part;
        part = part_of(sof_log[0][i].cycle);
        if (part != parts[i] || sof_log[0][i].switched != switched[i] ||
            sof_log[0][i].epoch != epochs[i] || sof_log[0][i].held != held_at[i])
          fail($sformatf(
               "frame %0d: part %0d, epoch switch %0d, epoch %0d, %0d held, expected %0d %0d %0d %0d",
               i,
               part,
               sof_log[0][i].switched,
               sof_log[0][i].epoch,
               sof_log[0][i].held,
               parts[i],
               switched[i],
               epochs[i],
               held_at[i]
               ));
      end
    end

    for (int part = 0; part < REFUSE_PARTS; part++) begin
      int count;
      count = (part < REFUSE_PARTS - 1) ? reset_log[part].ingress[0] : ingress_errs[0];
      if (part > 0) count -= reset_log[part-1].ingress[0];
      if (count != ingress_want[part])
        fail($sformatf(
             "%0d ingress errors in part %0d, expected %0d", count, part, ingress_want[part]));
    end

    if (frames_checked[0] != 8)
      fail($sformatf("%0d frames checked at the output, expected 8", frames_checked[0]));
  endfunction

  // Reset in mid-traffic. The frames after it either replace the stream's plan or, with
  // keep_plans, are the rest of it. The bank of epoch 0 holds the configuration of the first
  // frame after reset, so that frame needs no arm.
  task automatic apply_reset(bit keep_plans);
    reset_log_t entry;
    @(negedge clk);
    entry.start = cycle;
    entry.held = held;
    entry.ingress = ingress_errs;
    abort = 1'b1;
    rst_n = 1'b0;
    tvalid = '0;
    wait (running == '0);
    @(negedge clk);
    abort = 1'b0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      expected[k].delete();
      arm_pending[k] = 1'b0;
      if (keep_plans) begin
        bit found;
        found = 0;
        foreach (plans[k][i]) begin
          if (!found && !plans[k][i].stray) begin
            found = 1;
            if (!plans[k][i].arm) load_bank(k, 0, plans[k][i]);
          end
        end
      end else begin
        plans[k].delete();
        cfg[k][0] = cfg[k][1];
        while (after_reset[k].size() > 0) plans[k].push_back(after_reset[k].pop_front());
      end
      done[k] = (plans[k].size() == 0);
    end
    repeat (3) @(negedge clk);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (plans[k].size() > 0) begin
        automatic int kk = k;
        fork
          drive(kk);
        join_none
      end
    end
    @(negedge clk);
    rst_n = 1'b1;
    entry.stop = cycle;
    reset_log.push_back(entry);
  endtask

  string test;
  int max_cycles;
  int stimulus_resets = 0;
  int want_ingress[NUM_STREAMS];
  int want_timing_min[NUM_STREAMS];
  int want_overrun_max[NUM_STREAMS];

  initial begin
    plan_t p;
    if (!$value$plusargs("test=%s", test)) test = "blobs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($value$plusargs("th_delay=%d", th_delay));
    violating = -1;
    tvalid = '0;
    tdata = '0;
    tuser = '0;
    tlast = '0;
    cfg = '0;
    arm_pending = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      th_value[k] = 32'd4096;
      last_epoch[k] = -1;
      want_ingress[k] = 0;
      want_timing_min[k] = 0;
      want_overrun_max[k] = 0;
      done[k] = 1'b1;
    end

    case (test)
      "blobs": begin
        // Single stream, detector caught up, three contents and widths
        p = mk(64, 64, 200, 0);
        p.arm = 1;
        plans[0].push_back(p);
        p = mk(128, 48, 300, 1);
        p.arm = 1;
        plans[0].push_back(p);
        p = mk(MAX_WIDTH, 40, MAX_WIDTH + 40, 2);
        p.arm = 1;
        plans[0].push_back(p);
        p = mk(96, 72, 200, 0);
        p.arm = 1;
        plans[0].push_back(p);
      end
      "four": begin
        // Four streams at the capacity limit of the contract
        int w[4] = '{MAX_WIDTH, 200, 128, 64};
        for (int k = 0; k < NUM_STREAMS; k++) begin
          int rc, per;
          rc  = (w[k] + DET_LANES - 1) / DET_LANES + 26 / DET_LANES + 3;
          per = rc * NUM_STREAMS + 4;
          if (per < w[k] + 2) per = w[k] + 2;
          for (int f = 0; f < 2; f++) begin
            p = mk(w[k], 56 + 8 * k, per, (k + f) % 3);
            p.arm = (f == 0);
            p.blank = 0;
            plans[k].push_back(p);
          end
        end
      end
      "violate": begin
        // Stream 1 sends lines far faster than its line period
        int w[4] = '{128, 96, 128, 64};
        violating = 1;
        for (int k = 0; k < NUM_STREAMS; k++) begin
          int per;
          per = (w[k] / DET_LANES + 16) * NUM_STREAMS + 8;
          p = mk(w[k], 64, per, k % 3);
          p.arm = 1;
          p.blank = 0;
          if (k == 1) p.fast = w[k] + 1;
          plans[k].push_back(p);
          p.arm = 0;
          plans[k].push_back(p);
        end
      end
      "errors": begin
        p = mk(96, 64, 160, 0);
        p.arm = 1;
        p.cut_kind = CUT_SHORT;
        p.cut_row = 40;
        p.blank = 400;
        plans[0].push_back(p);
        p = mk(96, 64, 160, 1);
        p.cut_kind = CUT_LONG;
        p.cut_row = 20;
        plans[0].push_back(p);
        p = mk(96, 64, 160, 2);
        p.cut_kind = CUT_TUSER;
        p.cut_row = 50;
        p.blank = 0;
        plans[0].push_back(p);
        p = mk(96, 48, 160, 0);
        p.arm = 1;
        plans[0].push_back(p);
        want_ingress[0] = 3;
      end
      "b2b": begin
        // Back-to-back frames with a width change, no vertical blanking
        p = mk(160, 64, 170, 0);
        p.arm = 1;
        p.blank = 0;
        plans[0].push_back(p);
        p = mk(96, 56, 170, 2);
        p.arm = 1;
        p.blank = 0;
        plans[0].push_back(p);
        p = mk(160, 48, 170, 1);
        p.arm = 1;
        p.blank = 0;
        plans[0].push_back(p);
      end
      "reset": begin
        // Reset in mid-frame on two streams, then a start of frame in the first cycle
        // after reset
        reset_at = 6000;
        for (int k = 0; k < 2; k++) begin
          p = mk(128 - 32 * k, 64, 200, k);
          p.arm = 1;
          p.blank = 0;
          plans[k].push_back(p);
          plans[k].push_back(p);
          p.arm  = 0;
          p.kind = 2 - k;
          after_reset[k].push_back(p);
          p.kind = k;
          after_reset[k].push_back(p);
        end
      end
      "idle": begin
        // Idle beats inside lines on two streams, one pixel in four on average
        for (int k = 0; k < 2; k++) begin
          p = mk(96 + 32 * k, 56, 300, k);
          p.arm = 1;
          p.idle = 25;
          p.blank = 2 * MAX_WIDTH + 40;
          plans[k].push_back(p);
          p = mk(MAX_WIDTH - 1, 40, 2 * MAX_WIDTH + 40, 2 - k);
          p.arm = 1;
          p.idle = 40;
          p.blank = 0;
          plans[k].push_back(p);
        end
      end
      "reset_open": begin
        // Reset in mid-frame right after an octave 1 candidate leaves, with every maximum
        // above the threshold, then a start of frame in the first cycle after reset
        reset_at = 4000;
        reset_on_cand = 1;
        for (int k = 0; k < 2; k++) begin
          th_value[k] = '0;
          p = mk(128 - 32 * k, 64, 200, 2 - k);
          p.arm = 1;
          p.blank = 0;
          plans[k].push_back(p);
          plans[k].push_back(p);
          p.arm  = 0;
          p.kind = k;
          after_reset[k].push_back(p);
        end
      end
      "thrace": begin
        // Back-to-back frames in one epoch on two streams, the threshold changed after
        // every end token, so the next frame's tokens and the other stream's candidates
        // queue right behind it
        th_step = 1;
        for (int k = 0; k < 2; k++) begin
          for (int f = 0; f < 4; f++) begin
            p = mk(64 + 32 * k, 48, 100 + 32 * k, (k + f) % 3);
            p.arm = (f == 0);
            p.blank = 0;
            plans[k].push_back(p);
          end
        end
      end
      "overrun": begin
        // Stream 0 shortens its line period after a wide frame, so the rows that finish
        // the wide frame are overwritten before the detector reaches them
        violating = 0;
        want_overrun = 1;
        p = mk(MAX_WIDTH, 40, MAX_WIDTH + 20, 0);
        p.arm = 1;
        p.blank = 0;
        plans[0].push_back(p);
        p = mk(64, 72, 64, 2);
        p.arm = 1;
        p.blank = 0;
        plans[0].push_back(p);
        p = mk(96, 64, 400, 1);
        p.arm = 1;
        plans[1].push_back(p);
      end
      "refuse": begin
        // A wide frame cut at line 60 leaves 15 detector rows, about 2,700 cycles, after its
        // end token. Three frames of half a line start 200 cycles apart meanwhile. The
        // first one takes the queue to three tokens behind the cut frame's end, so the
        // other two are refused. A whole frame after the tail is taken again.
        p = mk(MAX_WIDTH, 64, MAX_WIDTH + 40, 1);
        p.arm = 1;
        p.cut_kind = CUT_SHORT;
        p.cut_row = 60;
        plans[0].push_back(p);
        for (int f = 0; f < 3; f++) begin
          p = mk(4, 4, 0, 0);
          p.arm = (f == 0);
          p.cut_kind = CUT_SHORT;
          p.refused = (f > 0);
          p.blank = (f == 2) ? 6000 : 200;
          plans[0].push_back(p);
        end
        p = mk(96, 48, 0, 2);
        p.arm = 1;
        plans[0].push_back(p);
        want_ingress[0] = 4;
      end
      "refuse_disabled": begin
        // The cut frame leaves its end token waiting for 15 detector rows, and a short
        // frame behind it brings the count to three. A disabled frame that takes an arm
        // then fills the fourth place with its epoch-only token, so the next disabled
        // frame, armed again, is refused. After the tail a disabled frame without an arm
        // and a whole frame are taken.
        p = mk(MAX_WIDTH, 64, MAX_WIDTH + 40, 1);
        p.arm = 1;
        p.cut_kind = CUT_SHORT;
        p.cut_row = 60;
        p.blank = 300;
        plans[0].push_back(p);
        for (int f = 0; f < 4; f++) begin
          p = mk(4, 4, 0, 0);
          p.arm = (f == 1 || f == 2);
          p.enable = (f == 0);
          p.cut_kind = CUT_SHORT;
          p.refused = (f == 2);
          p.blank = (f == 2) ? 6000 : 200;
          plans[0].push_back(p);
        end
        p = mk(96, 48, 0, 2);
        p.arm = 1;
        plans[0].push_back(p);
        want_ingress[0] = 3;
      end
      "refuse_reset": begin
        // Frames refused behind a cut frame, as in refuse_disabled, and three resets while
        // tokens are held. The first comes in the fourth line of a refused frame with all
        // four places taken, the second in the fifth line of a frame that was taken with
        // two held, and the third in the cycle after the tuser beat of a frame that would be
        // taken with one held. Stray beats and then a disabled frame without an arm follow
        // the first reset, and a cut frame starts in the first cycle after the others.
        strict_reset = 1;
        p = mk(MAX_WIDTH, 64, MAX_WIDTH + 40, 1);
        p.arm = 1;
        p.cut_kind = CUT_SHORT;
        p.cut_row = 60;
        plans[0].push_back(p);
        plans[0].push_back(tiny(1, 0, 0));
        plans[0].push_back(tiny(0, 1, 0));
        p = mk(96, 48, 0, 2);
        p.arm = 1;
        p.refused = 1;
        p.reset_line = 3;
        p.reset_col = 48;
        plans[0].push_back(p);

        p = mk(40, 1, 0, 0);
        p.stray = 1;
        plans[0].push_back(p);
        plans[0].push_back(tiny(0, 0, 0));
        p = mk(MAX_WIDTH, 64, MAX_WIDTH + 40, 1);
        p.arm = 1;
        p.cut_kind = CUT_SHORT;
        p.cut_row = 60;
        plans[0].push_back(p);
        plans[0].push_back(tiny(1, 0, 0));
        plans[0].push_back(tiny(0, 1, 0));
        p = tiny(1, 1, 1);
        p.blank = 6000;
        plans[0].push_back(p);
        p = mk(MAX_WIDTH, 64, MAX_WIDTH + 40, 0);
        p.arm = 1;
        p.cut_kind = CUT_SHORT;
        p.cut_row = 60;
        plans[0].push_back(p);
        plans[0].push_back(tiny(0, 1, 0));
        p = mk(96, 48, 0, 1);
        p.arm = 1;
        p.reset_line = 4;
        p.reset_col = 48;
        plans[0].push_back(p);

        p = mk(MAX_WIDTH, 64, MAX_WIDTH + 40, 2);
        p.cut_kind = CUT_SHORT;
        p.cut_row = 60;
        plans[0].push_back(p);
        plans[0].push_back(tiny(1, 1, 0));
        p = tiny(1, 0, 1);
        p.blank = 6000;
        plans[0].push_back(p);
        p = mk(96, 48, 0, 0);
        p.arm = 1;
        p.blank = 2000;
        plans[0].push_back(p);
        p = mk(MAX_WIDTH, 64, MAX_WIDTH + 40, 1);
        p.arm = 1;
        p.cut_kind = CUT_SHORT;
        p.cut_row = 60;
        plans[0].push_back(p);
        p = mk(96, 48, 0, 2);
        p.arm = 1;
        p.reset_line = 0;
        p.reset_col = 0;
        plans[0].push_back(p);

        p = mk(MAX_WIDTH, 64, MAX_WIDTH + 40, 0);
        p.cut_kind = CUT_SHORT;
        p.cut_row = 60;
        plans[0].push_back(p);
        plans[0].push_back(tiny(1, 1, 0));
        plans[0].push_back(tiny(0, 1, 0));
        p = tiny(1, 1, 1);
        p.blank = 6000;
        plans[0].push_back(p);
        p = mk(96, 48, 0, 1);
        p.arm = 1;
        plans[0].push_back(p);
        want_ingress[0] = 14;
      end
      "one_beat": begin
        // Frames whose tuser beat is also their last beat, each taking an arm between whole
        // frames: a 96 x 48 frame cut after its first pixel, whose epoch the next frame
        // continues, and a frame of one pixel.
        th_loop = 1;
        one_beat_th = continued_threshold(96, 48, 1, 2);
        p = mk(96, 48, 200, 0);
        p.arm = 1;
        p.blank = 3000;
        plans[0].push_back(p);
        p.cut_kind = CUT_SHORT;
        p.cut_len = 1;
        p.th_init = one_beat_th;
        plans[0].push_back(p);
        p = mk(96, 48, 200, 1);
        p.blank = 3000;
        plans[0].push_back(p);
        p = mk(1, 1, 0, 2);
        p.arm = 1;
        p.blank = 3000;
        plans[0].push_back(p);
        p = mk(96, 48, 200, 0);
        p.arm = 1;
        plans[0].push_back(p);
        want_ingress[0] = 1;
      end
      "narrow": begin
        // Three wide streams with long lines and a narrow fast one
        for (int k = 0; k < 3; k++) begin
          p = mk(MAX_WIDTH, 60, 5300, k % 3);
          p.arm = 1;
          p.blank = 0;
          plans[k].push_back(p);
        end
        for (int f = 0; f < 18; f++) begin
          p = mk(160, 64, 240, f % 3);
          p.arm = (f == 0);
          p.blank = 0;
          plans[3].push_back(p);
        end
      end
      default: begin
        fail($sformatf("unknown test %s", test));
      end
    endcase

    // A stream that changes width keeps every line period above the cost of its widest
    // row, because the rows of the previous frame finish under the new frame's period.
    if (test != "narrow" && test != "four" && test != "overrun") begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        foreach (plans[k][i]) begin
          int widest;
          widest = MAX_WIDTH / DET_LANES + 26 / DET_LANES + 3 + 16;
          if (plans[k][i].period < widest) plans[k][i].period = widest;
        end
        foreach (after_reset[k][i]) begin
          int widest;
          widest = MAX_WIDTH / DET_LANES + 26 / DET_LANES + 3 + 16;
          if (after_reset[k][i].period < widest) after_reset[k][i].period = widest;
        end
      end
    end

    for (int k = 0; k < NUM_STREAMS; k++) begin
      done[k] = (plans[k].size() == 0);
      foreach (plans[k][i]) if (plans[k][i].reset_line >= 0) stimulus_resets++;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (plans[k].size() > 0) begin
        automatic int kk = k;
        fork
          drive(kk);
          monitor(kk);
          integrals(kk);
        join_none
      end
    end

    if (reset_at > 0) begin
      wait (cycle == reset_at);
      if (reset_on_cand) begin
        bit seen;
        seen = 0;
        while (!seen) begin
          @(posedge clk);
          for (int k = 0; k < NUM_STREAMS; k++) begin
            if (cand_valid[k] && cand_data[k].scale < 2) seen = 1;
          end
        end
      end
      apply_reset(1'b0);
    end

    // Resets that the frames ask for at a set beat
    repeat (stimulus_resets) begin
      wait (reset_request);
      reset_request = 1'b0;
      apply_reset(1'b1);
    end
  end

  // End of test
  initial begin
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog after %0d cycles", cycle));
        $fatal(1, "TEST FAILED: watchdog");
      end
      if (&done) begin
        bit pending;
        for (int i = 0; i < 200000; i++) begin
          @(posedge clk);
          pending = 0;
          for (int k = 0; k < NUM_STREAMS; k++) if (expected[k].size() != 0) pending = 1;
          if (!pending) break;
        end
        repeat (200) @(posedge clk);
        if (pending) fail("frames without an end token at the output");
        for (int k = 0; k < NUM_STREAMS; k++) begin
          $display(
              "stream %0d: frames %0d candidates %0d ingress errors %0d timing errors %0d overruns %0d",
              k, frames_checked[k], cands_checked[k], ingress_errs[k], timing_errs[k], overruns[k]);
          if (ingress_errs[k] != want_ingress[k])
            fail($sformatf(
                 "stream %0d ingress errors %0d, expected %0d", k, ingress_errs[k], want_ingress[k]
                 ));
          if (k != violating && timing_errs[k] != 0)
            fail($sformatf("stream %0d timing errors %0d", k, timing_errs[k]));
          if (k != violating && overruns[k] != 0)
            fail($sformatf("stream %0d overruns %0d", k, overruns[k]));
        end
        if (violating >= 0 && !want_overrun && timing_errs[violating] == 0)
          fail("violation not counted");
        if (want_overrun && overruns[violating] == 0) fail("no overrun counted");
        if (th_step > 0 && th_updates == 0) fail("no threshold update made");
        if (test == "refuse_disabled") check_refuse_disabled();
        if (test == "refuse_reset") check_refuse_reset();
        if (test == "one_beat") check_one_beat();
        $display("integrals checked %0d, cycles %0d", integrals_checked, cycle);
        if (errors == 0) begin
          $display("TEST PASSED");
          $finish;
        end else begin
          $fatal(1, "TEST FAILED: %0d errors", errors);
        end
      end
    end
  end

endmodule
