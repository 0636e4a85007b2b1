// Directed cases of bs_sched with the queue heads, watermarks and engines driven directly.
module tb_sched_directed;
  import bs_pkg::*;
  import bs_sched_pkg::*;

  localparam int NUM_STREAMS = 4;
  localparam int NUM_ENGINES = 3;
  localparam int NUM_TAGS = 1 << FTAG_W;
  localparam int SERVICE_CYCLES = 30;

  typedef struct {
    int stream;
    int scale;
    int slot;
    int frame;
    longint done_at;
  } job_t;

  // Clock and reset
  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  string test_case;
  int errors = 0;

  bs_cfg_t [NUM_STREAMS-1:0][1:0] cfg;
  logic halt = 1'b0;

  bs_wm_if wm_if[NUM_STREAMS] ();
  bs_q_if q_if[NUM_STREAMS] ();
  bs_disp_if disp_if[NUM_ENGINES] ();
  bs_credit_if credit_if ();
  bs_claim_if claim_if ();

  bs_resolve_t [NUM_ENGINES-1:0] eng_resolve;
  bs_resolve_t wr_resolve;
  bs_resolve_t [NUM_STREAMS-1:0] resolve;
  logic [NUM_STREAMS-1:0][EPOCH_W-1:0] out_epoch;
  logic [NUM_STREAMS-1:0] frame_done;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] frame_done_tag;
  logic idle;

  // Stimulus
  logic [NUM_STREAMS-1:0] active;
  logic [NUM_STREAMS-1:0] head_valid;
  logic [NUM_STREAMS-1:0] admit;
  bs_point_t [NUM_STREAMS-1:0] head;
  logic [NUM_STREAMS-1:0] pop;
  logic [NUM_STREAMS-1:0] haar_any;
  logic [NUM_STREAMS-1:0][ROWSEQ_W-1:0] haar_newest;
  logic [NUM_STREAMS-1:0][LINE_PERIOD_W+2:0] haar_age;
  logic [NUM_STREAMS-1:0][NUM_TAGS-1:0] closed;
  logic [NUM_STREAMS-1:0][NUM_TAGS-1:0][ROWSEQ_W-1:0] last_seq;

  // Frame tokens and a writer that can hold one record back
  logic [NUM_STREAMS-1:0] frame_start = '0;
  logic [NUM_STREAMS-1:0] frame_end = '0;
  logic [NUM_STREAMS-1:0][FTAG_W-1:0] token_tag = '0;
  int token_frame = 0;
  bit hold_writer = 1'b0;
  int hold_tag = 0;
  bs_resolve_t held[$];

  // Engines
  logic [NUM_ENGINES-1:0] eng_ready;
  logic [NUM_ENGINES-1:0] disp_valid;
  bs_point_t [NUM_ENGINES-1:0] disp_point;
  logic [NUM_ENGINES-1:0][SLOT_W-1:0] disp_slot;
  logic [NUM_ENGINES-1:0] haar_done;
  logic [NUM_ENGINES-1:0][STREAM_W-1:0] haar_stream;
  logic [NUM_ENGINES-1:0][SCALE_W-1:0] haar_scale;
  logic [MAX_ENGINES-1:0] release_valid;
  logic [MAX_ENGINES-1:0][SLOT_W-1:0] release_slot;
  logic [NUM_ENGINES-1:0] engines_on = '1;
  job_t jobs[NUM_ENGINES][$];
  bs_resolve_t done_queue[$];

  for (genvar k = 0; k < NUM_STREAMS; k++) begin : g_stream
    assign wm_if[k].sii_any = haar_any[k];
    assign wm_if[k].sii_newest = haar_newest[k];
    assign wm_if[k].sii_oldest = '0;
    assign wm_if[k].haar_any = haar_any[k];
    assign wm_if[k].haar_newest = haar_newest[k];
    assign wm_if[k].haar_oldest = '0;
    assign wm_if[k].haar_age = haar_age[k];
    assign wm_if[k].fbase_valid = '1;
    assign wm_if[k].fbase = '0;
    assign wm_if[k].closed = closed[k];
    assign wm_if[k].last_seq = last_seq[k];
    assign q_if[k].head_valid = {{(NUM_SCALES - 1) {1'b0}}, head_valid[k]};
    for (genvar s = 0; s < NUM_SCALES; s++) begin : g_head
      assign q_if[k].head[s] = head[k];
    end
    assign pop[k] = q_if[k].pop[0];
    assign q_if[k].admit = admit[k];
    assign q_if[k].admit_frame = head[k].frame;
    assign q_if[k].admit_epoch = '0;
    assign q_if[k].eof = frame_end[k];
    assign q_if[k].eof_frame = token_tag[k];
    assign q_if[k].sof = frame_start[k];
    assign q_if[k].sof_frame = token_tag[k];
    assign q_if[k].sof_epoch = '0;
  end

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    assign disp_valid[e] = disp_if[e].valid;
    assign disp_point[e] = disp_if[e].point;
    assign disp_slot[e] = disp_if[e].slot;
    assign disp_if[e].ready = eng_ready[e];
    assign disp_if[e].sii_done = haar_done[e];
    assign disp_if[e].sii_stream = haar_stream[e];
    assign disp_if[e].sii_scale = haar_scale[e];
    assign disp_if[e].haar_done = haar_done[e];
    assign disp_if[e].haar_stream = haar_stream[e];
    assign disp_if[e].haar_scale = haar_scale[e];
    assign disp_if[e].busy = !eng_ready[e];
    assign disp_if[e].abort_valid = 1'b0;
    assign disp_if[e].abort_slot = '0;
  end

  assign credit_if.release_valid = release_valid;
  assign credit_if.release_slot = release_slot;
  assign credit_if.ring_fill = '0;
  assign credit_if.out_halted = '0;
  assign eng_resolve = '0;

  bs_sched #(
      .NUM_STREAMS(NUM_STREAMS),
      .NUM_ENGINES(NUM_ENGINES)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .halt       (halt),
      .q          (q_if),
      .wm         (wm_if),
      .disp       (disp_if),
      .credit     (credit_if),
      .claim      (claim_if),
      .eng_resolve(eng_resolve),
      .wr_resolve (wr_resolve),
      .resolve    (resolve),
      .out_epoch  (out_epoch),
      .frame_done (frame_done),
      .frame_done_tag(frame_done_tag),
      .match_busy('0),
      .idle       (idle)
  );

  task automatic fail(string msg);
    errors++;
    $display("TEST FAILED at cycle %0d: %s", cycle, msg);
  endtask

  // Queue heads: a popped head leaves for one cycle, and an active stream then shows the next
  // one, announced by admit. A stream in single mode waits until its last point is done, so
  // that it holds no claim and meets the other streams on every engine.
  logic [NUM_STREAMS-1:0] popped;
  logic [NUM_STREAMS-1:0] single = '0;
  int in_flight[NUM_STREAMS];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_STREAMS; k++) in_flight[k] <= 0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        int count;
        count = in_flight[k];
        for (int e = 0; e < NUM_ENGINES; e++) begin
          if (disp_valid[e] && int'(disp_point[e].stream) == k) count++;
          if (haar_done[e] && int'(haar_stream[e]) == k) count--;
        end
        in_flight[k] <= count;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
      admit <= '0;
      popped <= '0;
    end else begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        admit[k]  <= 1'b0;
        popped[k] <= pop[k];
        if (pop[k]) begin
          head_valid[k] <= 1'b0;
        end else if (!head_valid[k] && !popped[k] && active[k] &&
                     !(single[k] && in_flight[k] != 0)) begin
          head_valid[k] <= 1'b1;
          admit[k] <= 1'b1;
        end
      end
    end
  end

  // Engines: two points at a time, each done SERVICE_CYCLES after it reached the head of the
  // engine, the record slot and the point resolved as it finishes
  always @(posedge clk) begin
    if (!rst_n) begin
      haar_done <= '0;
      release_valid <= '0;
      wr_resolve <= '0;
      for (int e = 0; e < NUM_ENGINES; e++) jobs[e].delete();
      done_queue.delete();
      held.delete();
    end else begin
      haar_done <= '0;
      release_valid <= '0;
      wr_resolve <= '0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (disp_valid[e]) begin
          job_t job;
          job.stream = int'(disp_point[e].stream);
          job.scale = int'(disp_point[e].scale);
          job.slot = int'(disp_slot[e]);
          job.frame = int'(disp_point[e].frame);
          job.done_at = ((jobs[e].size() == 0) ? cycle : jobs[e][jobs[e].size()-1].done_at) +
              SERVICE_CYCLES;
          jobs[e].push_back(job);
        end
        if (jobs[e].size() != 0 && jobs[e][0].done_at <= cycle) begin
          bs_resolve_t done;
          haar_done[e] <= 1'b1;
          haar_stream[e] <= STREAM_W'(jobs[e][0].stream);
          haar_scale[e] <= SCALE_W'(jobs[e][0].scale);
          release_valid[e] <= 1'b1;
          release_slot[e] <= SLOT_W'(jobs[e][0].slot);
          done = '0;
          done.valid = 1'b1;
          done.stream = STREAM_W'(jobs[e][0].stream);
          done.frame = FTAG_W'(jobs[e][0].frame);
          done.reason = RSN_EMITTED;
          if (hold_writer && held.size() == 0 && done.stream == 0 &&
              int'(done.frame) == hold_tag) begin
            held.push_back(done);
          end else begin
            done_queue.push_back(done);
          end
          void'(jobs[e].pop_front());
        end
      end
      if (!hold_writer && held.size() != 0) done_queue.push_back(held.pop_front());
      if (done_queue.size() != 0) begin
        wr_resolve <= done_queue.pop_front();
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      eng_ready[e] = (jobs[e].size() < 2) && engines_on[e];
    end
  end

  // Contested decisions stream 0 lost in a row, in all and to each other stream, and the
  // longest such runs
  int losses = 0;
  int losses_max = 0;
  int pair_losses[NUM_STREAMS];
  int pair_max[NUM_STREAMS];
  int dispatches[NUM_STREAMS];

  always @(posedge clk) begin
    if (!rst_n) begin
      losses <= 0;
      losses_max <= 0;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        dispatches[k] <= 0;
        pair_losses[k] <= 0;
        pair_max[k] <= 0;
      end
    end else begin
      if (u_sched.dispatch) begin
        dispatches[u_sched.win_stream] <= dispatches[u_sched.win_stream] + 1;
      end
      if ((u_sched.dispatch && u_sched.win_stream == 0) || !u_sched.backlog[0]) begin
        losses <= 0;
        for (int j = 0; j < NUM_STREAMS; j++) pair_losses[j] <= 0;
      end else if (u_sched.dispatch && u_sched.d2_cand[0]) begin
        losses <= losses + 1;
        if (losses + 1 > losses_max) losses_max <= losses + 1;
        pair_losses[u_sched.win_stream] <= pair_losses[u_sched.win_stream] + 1;
        if (pair_losses[u_sched.win_stream] + 1 > pair_max[u_sched.win_stream]) begin
          pair_max[u_sched.win_stream] <= pair_losses[u_sched.win_stream] + 1;
        end
      end
    end
  end

  function automatic int pair_max_all();
    int most;
    most = 0;
    for (int j = 1; j < NUM_STREAMS; j++) if (pair_max[j] > most) most = pair_max[j];
    return most;
  endfunction

  function automatic int wait_bound(int weight_k, int weight_j);
    return int'(INC_TABLE[weight_k]) / int'(INC_TABLE[weight_j]) + CREDIT_POINTS + 1;
  endfunction

  function automatic bs_cfg_t stream_cfg(int weight, bit upright, int line_period);
    bs_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.upright = upright;
    c.width = POS_W'(1280);
    c.height = POS_W'(800);
    c.line_period = LINE_PERIOD_W'(line_period);
    c.weight = WEIGHT_W'(weight);
    c.max_pts = '1;
    c.ring_records = RING_IDX_W'(64);
    return c;
  endfunction

  function automatic bs_point_t make_point(int k, int desc_top);
    bs_point_t p;
    p = '0;
    p.stream = STREAM_W'(k);
    p.desc_top = ROWSEQ_W'(desc_top);
    p.desc_bot = ROWSEQ_W'(desc_top);
    p.ori_top = ROWSEQ_W'(desc_top);
    p.ori_bot = ROWSEQ_W'(desc_top);
    return p;
  endfunction

  task automatic start(int weights[NUM_STREAMS], bit upright, int line_period);
    for (int k = 0; k < NUM_STREAMS; k++) begin
      cfg[k][0] = stream_cfg(weights[k], upright, line_period);
      cfg[k][1] = cfg[k][0];
      head[k]   = make_point(k, 0);
    end
    // Without a completed row every head has time enough, and a closed frame makes it ready
    active = '0;
    haar_any = '0;
    haar_newest = '0;
    haar_age = '0;
    closed = '1;
    last_seq = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Stream 0 at weight 1 is served alone for a while, so the three streams of weight 40 sit on
  // their floors when they come in. Stream 0 must still win within its bound.
  task automatic run_bank();
    int bound;
    start('{1, 40, 40, 40}, 1'b0, 2624);
    single = 4'b0001;
    active = 4'b0001;
    wait (dispatches[0] == 20);
    active = 4'b1111;
    repeat (200000) @(posedge clk);
    bound = wait_bound(1, 40);
    $display("bank: stream 0 lost at most %0d decisions in a row, %0d to one stream (bound %0d)",
             losses_max, pair_max_all(), bound);
    $display("bank: dispatches %0d %0d %0d %0d", dispatches[0], dispatches[1], dispatches[2],
             dispatches[3]);
    if (pair_max_all() > bound) fail($sformatf("stream 0 waited %0d decisions", losses_max));
    if (losses_max > 3 * bound) fail($sformatf("stream 0 waited %0d decisions", losses_max));
  endtask

  // Stream 0 leaves with the increment of weight 1 and then moves to weight 15. The streams of
  // weight 15 on their floors win more than the bound at the new weight alone allows, and the
  // bound checker must accept it. One engine makes every decision a contest.
  task automatic run_weight();
    int bound;
    engines_on = 3'b001;
    start('{1, 15, 15, 15}, 1'b0, 2624);
    single = 4'b0001;
    active = 4'b0001;
    wait (dispatches[0] == 20);
    halt = 1'b1;
    repeat (100) @(posedge clk);
    cfg[0][0].weight = WEIGHT_W'(15);
    cfg[0][1].weight = WEIGHT_W'(15);
    active = 4'b1111;
    repeat (100) @(posedge clk);
    halt = 1'b0;
    repeat (100000) @(posedge clk);
    bound = int'(INC_TABLE[1]) / int'(INC_TABLE[15]) + CREDIT_POINTS + 1;
    $display(
        "weight: stream 0 lost at most %0d decisions in a row to one stream, bound %0d, at weight 15 alone %0d",
        pair_max_all(), bound, wait_bound(15, 15));
    if (pair_max_all() <= wait_bound(15, 15)) fail("weight change did not lengthen the wait");
    if (pair_max_all() > bound) fail($sformatf("stream 0 waited %0d decisions", pair_max_all()));
  endtask

  // Newest row of stream 0 and its age, in one assignment each per cycle. Verilator lets a
  // nonblocking increment win over a nonblocking reset given after it in the same time
  // step, so the age is never counted up in place.
  task automatic set_newest(int row, int age);
    haar_newest[0] <= ROWSEQ_W'(row);
    haar_age[0] <= (LINE_PERIOD_W + 3)'(age);
  endtask

  // At s0 = 2 and a 5,300-cycle line period, a head whose binding row is last_seq + 4 waits
  // at the frame end, halted. It must outlive the fast rows and die only when its binding row
  // itself is the newest.
  task automatic run_frame_end();
    localparam int LAST = 400;
    localparam int PERIOD = 2 * 5300;
    int expect_dead_from;
    start('{1, 1, 1, 1}, 1'b1, 5300);
    halt = 1'b1;
    head[0] = make_point(0, LAST + 4 - (HAAR_ROWS - 1));
    haar_any[0] = 1'b1;
    last_seq[0][0] = ROWSEQ_W'(LAST);
    @(posedge clk);
    active = 4'b0001;
    // Rows last - 2 to last + 4 complete, the three fast ones close together
    for (int n = LAST - 2; n <= LAST + 4; n++) begin
      for (int t = 0; t < ((n >= LAST - 1 && n <= LAST + 1) ? 40 : 2000); t++) begin
        set_newest(n, t);
        @(posedge clk);
        if (resolve[0].valid) begin
          if (n <= LAST + 3) begin
            fail($sformatf(
                 "head dropped with newest row last_seq + (%0d), reason %0d",
                 n - LAST,
                 resolve[0].reason
                 ));
          end else begin
            $display("frame end: head dropped at newest row last_seq + (%0d) as %s", n - LAST,
                     resolve[0].reason.name());
            expect_dead_from = n;
            active = '0;
          end
        end
      end
    end
    if (expect_dead_from != LAST + 4) fail("head not dropped once its rows were short");
  endtask

  // Same line period, with the head's binding row at last_seq + 2, so one full row period is
  // left once the own fast rows are counted. Row last_seq - 2 stays the newest for almost a
  // whole period, and then the three fast rows complete close together. The head must
  // survive all of that and die only one service time before the end of the period that
  // follows the lower margin row. Its time left must never rise on the way. With
  // armed_period set, the other bank holds that longer line period, and the row period must
  // still follow the shorter one of the active bank.
  task automatic run_frame_end_age(int armed_period = 0);
    localparam int LAST = 400;
    localparam int PERIOD = 2 * 5300;
    localparam int LATE = 60;
    int dropped_row;
    longint dropped_age;
    longint prev_left;
    start('{1, 1, 1, 1}, 1'b1, 5300);
    if (armed_period != 0) begin
      for (int k = 0; k < NUM_STREAMS; k++) begin
        cfg[k][1].line_period = LINE_PERIOD_W'(armed_period);
      end
    end
    halt = 1'b1;
    head[0] = make_point(0, LAST + 2 - (HAAR_ROWS - 1));
    haar_any[0] = 1'b1;
    last_seq[0][0] = ROWSEQ_W'(LAST);
    dropped_row = -1;
    dropped_age = -1;
    prev_left = -1;
    @(posedge clk);
    active = 4'b0001;
    for (int n = LAST - 3; n <= LAST + 1 && dropped_row < 0; n++) begin
      int hold;
      hold = (n >= LAST - 1 && n <= LAST) ? 40 : PERIOD - 200;
      if (n == LAST + 1) hold = PERIOD + 200;
      for (int t = 0; t < hold && dropped_row < 0; t++) begin
        set_newest(n, t);
        @(posedge clk);
        if (u_sched.flags_ok[0][0]) begin
          longint left;
          left = longint'(u_sched.time_left[0][0]);
          if (prev_left >= 0 && left > prev_left) begin
            fail($sformatf("time left rose from %0d to %0d with newest row last_seq + (%0d)",
                           prev_left, left, n - LAST));
          end
          prev_left = left;
        end
        if (resolve[0].valid) begin
          dropped_row = n;
          dropped_age = longint'(haar_age[0]);
          active = '0;
          $display("frame end age: head dropped as %s with newest row last_seq + (%0d), age %0d",
                   resolve[0].reason.name(), n - LAST, dropped_age);
        end
      end
    end
    if (dropped_row != LAST + 1) begin
      fail($sformatf("head dropped with newest row last_seq + (%0d), expected + 1",
                     dropped_row - LAST));
    end else if (dropped_age < PERIOD - T_UPRIGHT || dropped_age > PERIOD - T_UPRIGHT + LATE) begin
      fail($sformatf("head dropped at age %0d, expected %0d to %0d", dropped_age,
                     PERIOD - T_UPRIGHT, PERIOD - T_UPRIGHT + LATE));
    end
  endtask

  // The writer holds the only record of frame 2 while 45 more frames of stream 0 end, so
  // the ends of frames 2, 6, ..., 46 wait on tag 2. Frames with late points check that the
  // other tags still wait for their own counts and then go on. Once the record is written
  // the twelve waiting ends must be reported in successive cycles.
  localparam int STALL_FRAMES = 48;
  localparam int HELD_FRAME = 2;
  localparam int FRAME_CYCLES = 300;
  localparam int END_CYCLE = FRAME_CYCLES - 60;
  localparam int DONE_BOUND = 16;

  bit ledger_watch = 1'b0;
  int waiting[NUM_TAGS][$];
  int unresolved[NUM_TAGS];
  int ends_seen = 0;
  int dones_seen = 0;
  int last_done = -1;
  bit hold_seen = 1'b0;
  longint held_written_at = -1;
  int held_dones = 0;
  longint first_held_done = -1;
  longint last_held_done = -1;

  // Ledger reference of stream 0
  always @(posedge clk) begin
    if (rst_n && ledger_watch) begin
      if (held.size() != 0) hold_seen = 1'b1;
      if (admit[0]) unresolved[head[0].frame]++;
      if (resolve[0].valid) begin
        unresolved[resolve[0].frame]--;
        fail($sformatf("point of tag %0d dropped as %s", resolve[0].frame, resolve[0].reason.name()
             ));
      end
      if (wr_resolve.valid && wr_resolve.stream == 0) begin
        unresolved[wr_resolve.frame]--;
        if (hold_seen && !hold_writer && int'(wr_resolve.frame) == hold_tag &&
            held_written_at < 0) begin
          held_written_at = cycle;
        end
      end

      if (frame_end[0]) begin
        waiting[token_tag[0]].push_back(token_frame);
        ends_seen++;
      end

      if (frame_done[0]) begin
        int tag;
        int number;
        tag = int'(frame_done_tag[0]);
        dones_seen++;
        if (waiting[tag].size() == 0) begin
          fail($sformatf("frame done on tag %0d with no end waiting", tag));
        end else begin
          number = waiting[tag].pop_front();
          if (unresolved[tag] != 0) begin
            fail($sformatf(
                 "frame %0d done with %0d points of its tag unresolved", number, unresolved[tag]));
          end
          if (tag == hold_tag && number >= HELD_FRAME) begin
            if (held_written_at < 0) begin
              fail($sformatf(
                   "frame %0d done while the record of frame %0d is held", number, HELD_FRAME));
            end
            if (first_held_done < 0) first_held_done = cycle;
            last_held_done = cycle;
            held_dones++;
          end else begin
            if (number < last_done) begin
              fail($sformatf("frame %0d done after frame %0d", number, last_done));
            end
            last_done = number;
          end
        end
      end
    end
  end

  task automatic send_token(bit end_of_frame, int number);
    token_tag[0] <= FTAG_W'(number % NUM_TAGS);
    token_frame  <= number;
    if (end_of_frame) frame_end[0] <= 1'b1;
    else frame_start[0] <= 1'b1;
    @(posedge clk);
    frame_end[0]   <= 1'b0;
    frame_start[0] <= 1'b0;
  endtask

  // One point of the frame at the head of stream 0, taken as soon as it is admitted
  task automatic offer_point(int number);
    head[0] = make_point(0, 0);
    head[0].frame = FTAG_W'(number % NUM_TAGS);
    active[0] = 1'b1;
    do @(posedge clk); while (!admit[0]);
    active[0] = 1'b0;
  endtask

  task automatic wait_cycle(longint at);
    while (cycle < at) @(posedge clk);
  endtask

  task automatic run_ledger_stall();
    int expect_held;
    start('{1, 1, 1, 1}, 1'b1, 2624);
    hold_tag = HELD_FRAME % NUM_TAGS;
    for (int t = 0; t < NUM_TAGS; t++) unresolved[t] = 0;
    wait (rst_n);
    repeat (4) @(posedge clk);
    ledger_watch = 1'b1;
    expect_held  = 0;

    // Every frame ends 60 cycles before the next starts. Points of frames 1, 5, 9, ...
    // come 20 cycles before the end, so their frames wait for the resolve.
    for (int number = 0; number < STALL_FRAMES; number++) begin
      longint begin_at;
      if (number == HELD_FRAME) hold_writer = 1'b1;
      if (number >= HELD_FRAME && number % NUM_TAGS == hold_tag) expect_held++;
      begin_at = cycle;
      send_token(1'b0, number);
      if (number % 3 == 0 || number == HELD_FRAME) begin
        repeat (4) @(posedge clk);
        offer_point(number);
      end
      if (number % NUM_TAGS == 1) begin
        wait_cycle(begin_at + END_CYCLE - 20);
        offer_point(number);
      end
      wait_cycle(begin_at + END_CYCLE);
      send_token(1'b1, number);
      wait_cycle(begin_at + FRAME_CYCLES);
      for (int t = 0; t < NUM_TAGS; t++) begin
        if ((number >= HELD_FRAME && t == hold_tag) || waiting[t].size() == 0) continue;
        fail($sformatf(
             "frame %0d on tag %0d not done when frame %0d starts", waiting[t][0], t, number + 1));
      end
    end
    $display("ledger stall: %0d ends waiting on tag %0d, %0d points unresolved there",
             waiting[hold_tag].size(), hold_tag, unresolved[hold_tag]);
    if (waiting[hold_tag].size() != expect_held) begin
      fail($sformatf(
           "%0d ends waiting on tag %0d, expected %0d",
           waiting[hold_tag].size(),
           hold_tag,
           expect_held
           ));
    end

    // Write the held record
    hold_writer = 1'b0;
    repeat (100) @(posedge clk);
    $display("ledger stall: record written at cycle %0d, %0d frames done from cycle %0d to %0d",
             held_written_at, held_dones, first_held_done, last_held_done);
    if (held_written_at < 0) fail("held record never written");
    if (held_dones != expect_held) begin
      fail($sformatf(
           "%0d frames of tag %0d done after the write, expected %0d",
           held_dones,
           hold_tag,
           expect_held
           ));
    end else if (last_held_done - first_held_done + 1 != held_dones) begin
      fail("waiting frames not done in successive cycles");
    end else if (first_held_done - held_written_at > DONE_BOUND) begin
      fail($sformatf(
           "first waiting frame done %0d cycles after the write", first_held_done - held_written_at
           ));
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (waiting[t].size() != 0)
        fail($sformatf("%0d ends still waiting on tag %0d", waiting[t].size(), t));
      if (unresolved[t] != 0) fail($sformatf("%0d points unresolved on tag %0d", unresolved[t], t));
    end
    if (ends_seen != STALL_FRAMES || dones_seen != STALL_FRAMES) begin
      fail($sformatf(
           "%0d ends and %0d frames done, expected %0d of each", ends_seen, dones_seen, STALL_FRAMES
           ));
    end
  endtask

  // STATUS.IDLE as the register file shows it, one flop behind idle. Once it reads 1 with
  // halt set, idle must stay high and no point may leave until halt falls.
  bit   watch_idle = 1'b0;
  logic idle_view;
  bit   halted_idle;
  int   halt_starts;

  always @(posedge clk) begin
    if (!rst_n || !watch_idle) begin
      idle_view   = 1'b0;
      halted_idle = 1'b0;
    end else begin
      if (!halt) halted_idle = 1'b0;
      else if (idle_view) halted_idle = 1'b1;
      if (halted_idle && (!idle || disp_valid != '0)) begin
        fail($sformatf(
             "under halt after STATUS.IDLE read 1: idle %0d, dispatch %b", idle, disp_valid));
        halted_idle = 1'b0;
      end
      idle_view = idle;
    end
  end

  // One stream, one point at a time, with halt raised from a flop 0 to 15 cycles after each
  // head appears. One of the offsets lands the halt on the edge that ends a dispatch
  // decision, which is the case of a HALT write in the decision cycle.
  task automatic run_halt_idle();
    localparam int OFFSETS = 16;
    localparam int HOLD = 80;
    start('{1, 1, 1, 1}, 1'b0, 2624);
    watch_idle = 1'b1;
    single = 4'b0001;
    active = 4'b0001;
    halt_starts = 0;
    for (int offset = 0; offset < OFFSETS; offset++) begin
      @(posedge clk iff admit[0]);
      repeat (offset) @(posedge clk);
      halt <= 1'b1;
      @(negedge clk);
      if (disp_valid != '0) halt_starts++;
      repeat (HOLD) @(negedge clk);
      if (!idle_view) fail($sformatf("idle low %0d cycles into a halt", HOLD));
      @(posedge clk);
      halt <= 1'b0;
    end
    $display("halt idle: %0d of %0d halts met a dispatch decided in their write cycle",
             halt_starts, OFFSETS);
    if (halt_starts == 0) fail("no halt met a dispatch decision");
  endtask

  initial begin
    if (!$value$plusargs("case=%s", test_case)) test_case = "bank";
    for (int e = 0; e < NUM_ENGINES; e++) begin
      haar_stream[e]  = '0;
      haar_scale[e]   = '0;
      release_slot[e] = '0;
    end
    case (test_case)
      "bank": run_bank();
      "weight": run_weight();
      "frame_end": run_frame_end();
      "frame_end_age": run_frame_end_age();
      "frame_end_armed": run_frame_end_age(8000);
      "ledger_stall": run_ledger_stall();
      "halt_idle": run_halt_idle();
      default: fail($sformatf("unknown case %s", test_case));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("TEST FAILED watchdog");
    $fatal(1);
  end

endmodule
