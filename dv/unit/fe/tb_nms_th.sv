// Threshold loop of suppression and admission together: bs_nms with one bs_adm per stream,
// driven with response rows that hold planted maxima. Every candidate is checked against
// the threshold that a reference of the loop gives for its frame.
module tb_nms_th
  import bs_pkg::*;
  import bs_adm_pkg::*;
#(
    parameter int NUM_STREAMS = 2,
    parameter int MAX_WIDTH   = 64,
    parameter int DET_LANES   = 2
);

  localparam int MAPS = 6;
  localparam int WIDTH = 16;
  localparam int ROWS = 5;
  localparam int BASE = 100;
  localparam int FRAMES = 4;
  localparam int FILLER_FRAMES = 16;
  localparam int QUEUE_DEPTH = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;

  // Design
  bs_cfg_t     [NUM_STREAMS-1:0][       1:0] cfg;
  bs_adm_evt_t [NUM_STREAMS-1:0]             evt;
  logic        [NUM_STREAMS-1:0][RESP_W-1:0] adm_threshold;

  bs_resp_if #(.LANES(DET_LANES)) resp_if ();
  bs_th_if th_if[NUM_STREAMS] ();
  bs_cand_if cand_if[NUM_STREAMS] ();
  bs_wm_if wm_if[NUM_STREAMS] ();
  bs_q_if q_if[NUM_STREAMS] ();

  bs_nms #(
      .NUM_STREAMS(NUM_STREAMS),
      .MAX_WIDTH  (MAX_WIDTH),
      .MAX_HEIGHT (800),
      .OCTAVE2_EN (1'b1),
      .DET_LANES  (DET_LANES)
  ) u_nms (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .resp (resp_if),
      .th   (th_if),
      .cand (cand_if)
  );

  logic     [NUM_STREAMS-1:0] cand_valid;
  bs_cand_t [NUM_STREAMS-1:0] cand_data;
  logic     [NUM_STREAMS-1:0] cand_tok_valid;
  bs_tok_t  [NUM_STREAMS-1:0] cand_tok;

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_adm
    bs_adm #(
        .STREAM_ID  (k),
        .MAX_WIDTH  (MAX_WIDTH),
        .QUEUE_DEPTH(QUEUE_DEPTH)
    ) u_adm (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg[k]),
        .cand     (cand_if[k]),
        .th       (th_if[k]),
        .wm       (wm_if[k]),
        .q        (q_if[k]),
        .evt      (evt[k]),
        .threshold(adm_threshold[k])
    );

    // Store watermarks are not used by the decision, and every head is taken at once
    assign wm_if[k].sii_any = '0;
    assign wm_if[k].sii_newest = '0;
    assign wm_if[k].sii_oldest = '0;
    assign wm_if[k].haar_any = '0;
    assign wm_if[k].haar_newest = '0;
    assign wm_if[k].haar_oldest = '0;
    assign wm_if[k].haar_age = '0;
    assign wm_if[k].fbase_valid = '1;
    assign wm_if[k].fbase = '0;
    assign wm_if[k].closed = '0;
    assign wm_if[k].last_seq = '0;
    assign q_if[k].pop = q_if[k].head_valid;

    assign cand_valid[k] = cand_if[k].valid;
    assign cand_data[k] = cand_if[k].cand;
    assign cand_tok_valid[k] = cand_if[k].tok_valid;
    assign cand_tok[k] = cand_if[k].tok;
  end

  // Planted maxima of the checked stream, by frame tag
  typedef struct {
    int x;
    int y;
    int scale;
    int response;
  } peak_t;

  peak_t peaks[FRAMES][$];
  int th_ref[FRAMES];
  int epoch_of[FRAMES];
  int seen[FRAMES];
  int ends_seen = 0;

  // Reference of the threshold loop: th_init at the start of an epoch, then
  // th + ((admitted - min_pts) >>> th_gain) clamped to th_min and th_max
  function automatic int loop_step(int th, int admitted, bs_cfg_t bank);
    longint step;
    longint next;
    step = longint'(admitted - int'(bank.min_pts)) >>> int'(bank.th_gain);
    next = longint'(th) + step;
    if (next < longint'(bank.th_min)) next = longint'(bank.th_min);
    if (next > longint'(bank.th_max)) next = longint'(bank.th_max);
    return int'(next);
  endfunction

  function automatic bs_cfg_t make_bank(int th_init, int min_pts, int gain);
    bs_cfg_t bank;
    bank = '0;
    bank.enable = 1'b1;
    bank.width = POS_W'(WIDTH);
    bank.height = POS_W'(ROWS);
    bank.line_period = LINE_PERIOD_W'(200);
    bank.min_pts = PTS_W'(min_pts);
    bank.max_pts = PTS_W'(1000);
    bank.grid_x = GRID_W'(1);
    bank.grid_y = GRID_W'(1);
    bank.th_init = RESP_W'(th_init);
    bank.th_min = RESP_W'(200);
    bank.th_max = RESP_W'(100000);
    bank.th_gain = GAIN_W'(gain);
    return bank;
  endfunction

  // Maxima sit on odd rows and even columns, at map 1 (scale 0) where x mod 4 is 2 and at
  // map 2 (scale 1) where it is 0, on a flat BASE, so each is a strict maximum with a
  // symmetric neighbourhood that the solve accepts with no offset. Every maximum of the
  // first frame of an epoch passes, so its candidates leave no idle cycle that would let
  // the holding queue drain before the end token. The first row of the next frame carries
  // the responses next to its threshold and to the one a late update would leave, because
  // its candidates are the ones that follow the end token closely.
  task automatic plan_frames();
    for (int f = 0; f < FRAMES; f++) begin
      bs_cfg_t bank;
      int values[$];
      int stale;
      int low;
      int high;
      epoch_of[f] = f / 2;
      bank = cfg[0][epoch_of[f]%2];
      if (f % 2 == 0) th_ref[f] = int'(bank.th_init);
      else th_ref[f] = loop_step(th_ref[f-1], admitted_of(f - 1), cfg[0][epoch_of[f-1]%2]);

      // The threshold a late update would leave in place
      if (f == 0) stale = th_ref[f] + 300;
      else if (f % 2 == 1) stale = th_ref[f-1];
      else stale = loop_step(th_ref[f-1], admitted_of(f - 1), cfg[0][epoch_of[f-1]%2]);
      low  = (th_ref[f] < stale) ? th_ref[f] : stale;
      high = (th_ref[f] < stale) ? stale : th_ref[f];
      if (f % 2 == 0) begin
        for (int i = 0; i < 14; i++) values.push_back(th_ref[f] + 1 + 37 * i);
      end else begin
        values = '{th_ref[f] + 1, stale + 1, th_ref[f], stale, th_ref[f] - 1, stale - 1};
        for (int i = 1; values.size() < 14; i++) begin
          values.push_back(low + (high - low) * i / 7 + $urandom_range(0, 3));
          if (values.size() < 14) values.push_back(high + 40 * i);
        end
      end
      for (int i = 0; i < 14; i++) begin
        peak_t p;
        p.x = 2 + 2 * (i % 7);
        p.y = (i < 7) ? 1 : 3;
        p.scale = (p.x % 4 == 2) ? 0 : 1;
        p.response = (values[i] > BASE) ? values[i] : BASE + 1 + i;
        peaks[f].push_back(p);
      end
      $display("frame %0d epoch %0d threshold %0d (late update %0d), %0d of 14 maxima above",
               f, epoch_of[f], th_ref[f], stale, admitted_of(f));
    end
  endtask

  function automatic int admitted_of(int f);
    int n = 0;
    foreach (peaks[f][i]) if (peaks[f][i].response > th_ref[f]) n++;
    return n;
  endfunction

  // Response driver
  task automatic send_token(int stream, bit eof, int epoch, int frame, int rows);
    while (resp_if.hold) @(negedge clk);
    resp_if.tok_valid = 1'b1;
    resp_if.tok_stream = STREAM_W'(stream);
    resp_if.tok = '0;
    resp_if.tok.eof = eof;
    resp_if.tok.truncated = eof && (rows == 0);
    resp_if.tok.epoch = EPOCH_W'(epoch);
    resp_if.tok.frame = FTAG_W'(frame);
    resp_if.tok.frame_num = FRAME_NUM_W'(frame);
    resp_if.tok.rows = POS_W'(rows);
    @(negedge clk);
    resp_if.tok_valid = 1'b0;
  endtask

  function automatic int response_at(int f, int x, int y, int map);
    foreach (peaks[f][i]) begin
      if (peaks[f][i].x == x && peaks[f][i].y == y && peaks[f][i].scale + 1 == map)
        return peaks[f][i].response;
    end
    return BASE;
  endfunction

  task automatic send_row(int stream, int f, int y);
    while (resp_if.hold) @(negedge clk);
    for (int x = 0; x < WIDTH; x += DET_LANES) begin
      resp_if.valid = 1'b1;
      resp_if.stream = STREAM_W'(stream);
      resp_if.y = POS_W'(y);
      resp_if.x = POS_W'(x);
      resp_if.eol = (x + DET_LANES >= WIDTH);
      for (int j = 0; j < DET_LANES; j++) begin
        for (int m = 0; m < MAPS; m++) begin
          resp_if.resp[j][m] = RESP_W'((f < 0) ? BASE : response_at(f, x + j, y, m));
          resp_if.lap[j][m] = 1'((x + j + m) % 2);
          resp_if.ok[j][m] = 1'b1;
        end
      end
      @(negedge clk);
    end
    resp_if.valid = 1'b0;
  endtask

  // Candidate monitor of the checked stream
  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    if (rst_n && cand_valid[0]) begin
      int f;
      int x;
      int y;
      int found;
      f = int'(cand_data[0].frame);
      x = int'(cand_data[0].x) / 16;
      y = int'(cand_data[0].y) / 16;
      found = -1;
      foreach (peaks[f][i]) begin
        if (peaks[f][i].x == x && peaks[f][i].y == y && peaks[f][i].scale == cand_data[0].scale)
          found = i;
      end
      if (found < 0 || int'(cand_data[0].x) % 16 != 0 || int'(cand_data[0].y) % 16 != 0) begin
        $display("ERROR: frame %0d candidate at (%0h, %0h) scale %0d was not planted", f,
                 cand_data[0].x, cand_data[0].y, cand_data[0].scale);
        errors++;
      end else if (int'(cand_data[0].response) != peaks[f][found].response) begin
        $display("ERROR: frame %0d candidate at (%0d, %0d) response %0d, planted %0d", f, x, y,
                 cand_data[0].response, peaks[f][found].response);
        errors++;
      end else if (peaks[f][found].response <= th_ref[f]) begin
        $display("ERROR: frame %0d candidate at (%0d, %0d) response %0d passed, threshold %0d",
                 f, x, y, peaks[f][found].response, th_ref[f]);
        errors++;
      end
      seen[f]++;
    end
    if (rst_n && cand_tok_valid[0] && cand_tok[0].eof) begin
      int f;
      f = int'(cand_tok[0].frame);
      if (seen[f] != admitted_of(f)) begin
        $display("ERROR: frame %0d: %0d candidates, %0d above threshold %0d", f, seen[f],
                 admitted_of(f), th_ref[f]);
        errors++;
      end
      ends_seen++;
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (rst_n && (evt[k].rej_cell || evt[k].rej_frame || evt[k].rej_queue)) begin
        $display("ERROR: stream %0d rejected a candidate, which this test must not cause", k);
        errors++;
      end
    end
  end

  // Longest wait of an end token of stream 0 in the admission holding queue
  longint eof_arrival = 0;
  longint eof_wait_max = 0;
  always @(posedge clk) begin
    if (rst_n && cand_tok_valid[0] && cand_tok[0].eof) eof_arrival = cycle;
    if (rst_n && g_adm[0].u_adm.feed_tok_valid && g_adm[0].u_adm.feed_tok.eof &&
        cycle - eof_arrival > eof_wait_max)
      eof_wait_max = cycle - eof_arrival;
  end

  // Quiet cycles after each end token, over all streams
  longint last_eof = -1;
  longint quiet_min = 1000000;
  longint quiet_max = 0;
  always @(posedge clk) begin
    if (rst_n && ((|cand_valid) || (|cand_tok_valid))) begin
      if (last_eof >= 0) begin
        if (cycle - last_eof - 1 < quiet_min) quiet_min = cycle - last_eof - 1;
        if (cycle - last_eof - 1 > quiet_max) quiet_max = cycle - last_eof - 1;
        last_eof = -1;
      end
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (cand_tok_valid[k] && cand_tok[k].eof) last_eof = cycle;
      end
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "backlog";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    resp_if.valid = 1'b0;
    resp_if.tok_valid = 1'b0;
    resp_if.stream = '0;
    resp_if.tok_stream = '0;
    resp_if.x = '0;
    resp_if.y = '0;
    resp_if.eol = 1'b0;
    resp_if.resp = '0;
    resp_if.lap = '0;
    resp_if.ok = '0;
    resp_if.tok = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      cfg[k][0] = make_bank(5000, 200, 0);
      cfg[k][1] = make_bank(3000, 2, 1);
    end
    plan_frames();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case (test_name)
      "backlog": begin
        // Empty frames of stream 1 stop the suppression queue after each end token, so the
        // frames of stream 0 behind them pile up and leave back to back. The first frame
        // of each epoch of stream 0 then holds its end token in the admission holding queue.
        for (int i = 0; i < FILLER_FRAMES; i++) begin
          send_token(1, 1'b0, 0, i % 4, 0);
          send_token(1, 1'b1, 0, i % 4, 0);
        end
        for (int f = 0; f < FRAMES; f++) begin
          send_token(0, 1'b0, epoch_of[f], f, 0);
          for (int y = 0; y < ROWS; y++) send_row(0, f, y);
          send_token(0, 1'b1, epoch_of[f], f, ROWS);
        end
      end
      default: begin
        $display("ERROR: unknown test %s", test_name);
        errors++;
      end
    endcase

    for (int i = 0; i < 5000 && ends_seen < FRAMES; i++) @(negedge clk);
    repeat (100) @(negedge clk);
    if (ends_seen != FRAMES) begin
      $display("ERROR: %0d of %0d end tokens of stream 0 seen", ends_seen, FRAMES);
      errors++;
    end
    for (int f = 0; f < FRAMES; f++) begin
      $display("frame %0d: %0d candidates at threshold %0d", f, seen[f], th_ref[f]);
    end
    $display("longest end token wait in the holding queue of stream 0: %0d cycles",
             eof_wait_max);
    $display("quiet cycles after an end token: %0d to %0d", quiet_min, quiet_max);
    if (quiet_min < 12) begin
      $display("ERROR: an output %0d cycles after an end token", quiet_min + 1);
      errors++;
    end
    if (eof_wait_max < ADM_DERIVE_CYCLES) begin
      $display("ERROR: no end token waited %0d cycles, so the case was not built",
               ADM_DERIVE_CYCLES);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
