// Dispatch unit with two streams on three engines, several points in flight. Every
// dispatch is checked against a reference of the fair-share rule, on the RTL and on
// the netlist.
`timescale 1ns / 1ps
module tb_sched_pool_gate;
  import bs_pkg::*;

  localparam int NUM_STREAMS = 2;
  localparam int NUM_ENGINES = 3;
  localparam int POINT_W = $bits(bs_point_t);
  localparam int HEADS_W = NUM_SCALES * POINT_W;
  localparam int MAX_POINTS = 128;
  localparam int NEWEST_ROW = 60;
  localparam int LINE_PERIOD = 1000;
  localparam int EVAL_LAT = 8;
  localparam int CREDIT_POINTS = 8;
  localparam int FLIGHT = 64;

  // Decisions are judged on the eligibility of the cycles before the dispatch pulse,
  // WINDOW of them. A stream or head that was eligible in all of them had to be
  // considered, one that was eligible in none could not be chosen.
  localparam int WINDOW = 5;
  localparam int HISTORY = 8;

  typedef enum int {
    LIVE,
    DEAD
  } kind_e;

  logic                                              clk = 1'b0;
  logic                                              rst_n;
  bs_cfg_t     [NUM_STREAMS-1:0][              1:0]  cfg;
  logic                                              halt;
  logic        [NUM_STREAMS*NUM_SCALES-1:0]          head_valid;
  logic        [        HEADS_W-1:0]                 heads        [NUM_STREAMS];
  logic        [NUM_STREAMS-1:0]                     admit;
  logic        [NUM_STREAMS*FTAG_W-1:0]              admit_frame;
  logic        [NUM_STREAMS*EPOCH_W-1:0]             admit_epoch;
  logic        [NUM_STREAMS-1:0]                     eof;
  logic        [NUM_STREAMS*FTAG_W-1:0]              eof_frame;
  logic        [NUM_STREAMS-1:0]                     sof;
  logic        [NUM_STREAMS*FTAG_W-1:0]              sof_frame;
  logic        [NUM_STREAMS*EPOCH_W-1:0]             sof_epoch;
  logic        [NUM_STREAMS*NUM_SCALES-1:0]          pop;
  logic        [NUM_ENGINES-1:0]                     disp_valid;
  bs_point_t                                         disp_point   [NUM_ENGINES];
  logic        [NUM_ENGINES-1:0]                     disp_upright;
  logic        [         SLOT_W-1:0]                 disp_slot    [NUM_ENGINES];
  logic        [NUM_ENGINES-1:0]                     eng_ready;
  logic        [NUM_ENGINES-1:0]                     haar_done;
  logic        [       STREAM_W-1:0]                 haar_stream  [NUM_ENGINES];
  logic        [        SCALE_W-1:0]                 haar_scale   [NUM_ENGINES];
  logic        [    MAX_ENGINES-1:0]                 release_valid;
  logic        [    MAX_ENGINES-1:0][   SLOT_W-1:0]  release_slot;
  logic        [    MAX_STREAMS-1:0][ RING_IDX_W:0]  ring_fill;
  logic        [MAX_STREAMS*NUM_SCALES-1:0]          claim_valid;
  logic        [MAX_STREAMS*NUM_SCALES*ENGINE_W-1:0] claim_owner;
  bs_resolve_t                                       wr_resolve;
  bs_resolve_t [NUM_STREAMS-1:0]                     resolve;
  logic        [NUM_STREAMS-1:0][      EPOCH_W-1:0]  out_epoch;
  logic        [NUM_STREAMS-1:0]                     frame_done;
  logic                                              idle;

  // Watermarks of every scale: rows up to NEWEST_ROW complete, frames open
  localparam logic [NUM_SCALES*ROWSEQ_W-1:0] NEWEST = {NUM_SCALES{16'(NEWEST_ROW)}};

  always #1.1765 clk = !clk;

`ifdef BS_GATE_RTL
  bs_sched_flat dut (
`else
  bs_sched dut (
`endif
      .clk                     (clk),
      .rst_n                   (rst_n),
      .cfg                     (cfg),
      .halt                    (halt),
      .\q[0].head_valid        (head_valid[3:0]),
      .\q[0].head              (heads[0]),
      .\q[0].admit             (admit[0]),
      .\q[0].admit_frame       (admit_frame[1:0]),
      .\q[0].admit_epoch       (admit_epoch[1:0]),
      .\q[0].eof               (eof[0]),
      .\q[0].eof_frame         (eof_frame[1:0]),
      .\q[0].sof               (sof[0]),
      .\q[0].sof_frame         (sof_frame[1:0]),
      .\q[0].sof_epoch         (sof_epoch[1:0]),
      .\q[0].pop               (pop[3:0]),
      .\q[1].head_valid        (head_valid[7:4]),
      .\q[1].head              (heads[1]),
      .\q[1].admit             (admit[1]),
      .\q[1].admit_frame       (admit_frame[3:2]),
      .\q[1].admit_epoch       (admit_epoch[3:2]),
      .\q[1].eof               (eof[1]),
      .\q[1].eof_frame         (eof_frame[3:2]),
      .\q[1].sof               (sof[1]),
      .\q[1].sof_frame         (sof_frame[3:2]),
      .\q[1].sof_epoch         (sof_epoch[3:2]),
      .\q[1].pop               (pop[7:4]),
      .\wm[0].sii_any          (4'hF),
      .\wm[0].sii_newest       (NEWEST),
      .\wm[0].sii_oldest       (64'd0),
      .\wm[0].haar_any         (4'hF),
      .\wm[0].haar_newest      (NEWEST),
      .\wm[0].haar_oldest      (64'd0),
      .\wm[0].haar_age         (76'd0),
      .\wm[0].fbase_valid      (16'hFFFF),
      .\wm[0].fbase            (256'd0),
      .\wm[0].closed           (16'd0),
      .\wm[0].last_seq         (256'd0),
      .\wm[1].sii_any          (4'hF),
      .\wm[1].sii_newest       (NEWEST),
      .\wm[1].sii_oldest       (64'd0),
      .\wm[1].haar_any         (4'hF),
      .\wm[1].haar_newest      (NEWEST),
      .\wm[1].haar_oldest      (64'd0),
      .\wm[1].haar_age         (76'd0),
      .\wm[1].fbase_valid      (16'hFFFF),
      .\wm[1].fbase            (256'd0),
      .\wm[1].closed           (16'd0),
      .\wm[1].last_seq         (256'd0),
      .\disp[0].valid          (disp_valid[0]),
      .\disp[0].point          (disp_point[0]),
      .\disp[0].upright        (disp_upright[0]),
      .\disp[0].slot           (disp_slot[0]),
      .\disp[0].ready          (eng_ready[0]),
      .\disp[0].sii_done       (haar_done[0]),
      .\disp[0].sii_stream     (haar_stream[0]),
      .\disp[0].sii_scale      (haar_scale[0]),
      .\disp[0].haar_done      (haar_done[0]),
      .\disp[0].haar_stream    (haar_stream[0]),
      .\disp[0].haar_scale     (haar_scale[0]),
      .\disp[0].busy           (1'b0),
      .\disp[0].abort_valid    (1'b0),
      .\disp[0].abort_slot     (2'd0),
      .\disp[1].valid          (disp_valid[1]),
      .\disp[1].point          (disp_point[1]),
      .\disp[1].upright        (disp_upright[1]),
      .\disp[1].slot           (disp_slot[1]),
      .\disp[1].ready          (eng_ready[1]),
      .\disp[1].sii_done       (haar_done[1]),
      .\disp[1].sii_stream     (haar_stream[1]),
      .\disp[1].sii_scale      (haar_scale[1]),
      .\disp[1].haar_done      (haar_done[1]),
      .\disp[1].haar_stream    (haar_stream[1]),
      .\disp[1].haar_scale     (haar_scale[1]),
      .\disp[1].busy           (1'b0),
      .\disp[1].abort_valid    (1'b0),
      .\disp[1].abort_slot     (2'd0),
      .\disp[2].valid          (disp_valid[2]),
      .\disp[2].point          (disp_point[2]),
      .\disp[2].upright        (disp_upright[2]),
      .\disp[2].slot           (disp_slot[2]),
      .\disp[2].ready          (eng_ready[2]),
      .\disp[2].sii_done       (haar_done[2]),
      .\disp[2].sii_stream     (haar_stream[2]),
      .\disp[2].sii_scale      (haar_scale[2]),
      .\disp[2].haar_done      (haar_done[2]),
      .\disp[2].haar_stream    (haar_stream[2]),
      .\disp[2].haar_scale     (haar_scale[2]),
      .\disp[2].busy           (1'b0),
      .\disp[2].abort_valid    (1'b0),
      .\disp[2].abort_slot     (2'd0),
      .\credit.release_valid   (release_valid),
      .\credit.release_slot    (release_slot),
      .\credit.ring_fill       (ring_fill),
      .\credit.out_halted      (4'd0),
      .\claim.valid            (claim_valid),
      .\claim.owner            (claim_owner),
      .eng_resolve             ('0),
      .wr_resolve              (wr_resolve),
      .resolve                 (resolve),
      .out_epoch               (out_epoch),
      .frame_done              (frame_done),
      .idle                    (idle)
  );

  int errors = 0;
  bit unknown_seen = 1'b0;
  int cycle = 0;

  task automatic fail(input string what);
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, what);
    errors++;
  endtask

  // Control outputs, which must be known whenever reset is not asserted
  function automatic string unknown_outputs();
    string names = "";
    if ((^pop) === 1'bx) names = {names, " q.pop"};
    if ((^disp_valid) === 1'bx) names = {names, " disp.valid"};
    if ((^claim_valid) === 1'bx) names = {names, " claim.valid"};
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (resolve[k].valid === 1'bx) names = {names, $sformatf(" resolve[%0d].valid", k)};
    end
    if ((^out_epoch) === 1'bx) names = {names, " out_epoch"};
    if ((^frame_done) === 1'bx) names = {names, " frame_done"};
    if (idle === 1'bx) names = {names, " idle"};
    return names;
  endfunction

  // Repeatable random numbers, the same in both simulators
  logic [63:0] random_state = 64'h0123_4567_89AB_CDEF;

  function automatic int random_below(input int limit);
    random_state = random_state ^ (random_state >> 12);
    random_state = random_state ^ (random_state << 25);
    random_state = random_state ^ (random_state >> 27);
    return int'((random_state * 64'h2545_F491_4F6C_DD1D) >> 33) % limit;
  endfunction

  // Queues as bs_adm would present them
  bs_point_t queue_point  [NUM_STREAMS][NUM_SCALES][MAX_POINTS];
  kind_e     queue_kind   [NUM_STREAMS][NUM_SCALES][MAX_POINTS];
  int        queue_rows   [NUM_STREAMS][NUM_SCALES][MAX_POINTS];
  int        queue_length [NUM_STREAMS][NUM_SCALES];
  int        queue_head   [NUM_STREAMS][NUM_SCALES];
  bit        shown        [NUM_STREAMS][NUM_SCALES];
  bit        popped       [NUM_STREAMS][NUM_SCALES];
  int        shown_age    [NUM_STREAMS][NUM_SCALES];
  int        refill_wait  [NUM_STREAMS][NUM_SCALES];
  int        serial = 0;
  int        added = 0;
  int        total_live = 0;

  function automatic bs_point_t make_point(input int k, input int s, input int rows);
    bs_point_t point;
    int        top;
    point = '0;
    top = NEWEST_ROW + rows - (HAAR_ROWS - 1);
    point.stream = STREAM_W'(k);
    point.scale = SCALE_W'(s);
    point.epoch = '0;
    point.frame = FTAG_W'(1);
    point.frame_num = FRAME_NUM_W'(101);
    point.x = COORD_W'(16 * (20 + serial % 200));
    point.y = COORD_W'(16 * 200 + serial);
    point.sigma = SIGMA_W'(16'h0200 + s);
    point.response = RESP_W'(32'h0100_0000 + serial);
    point.lap_sign = serial[0];
    point.desc_top = 16'(top);
    point.desc_bot = 16'(top + 34);
    point.ori_top = 16'(top + 9);
    point.ori_bot = 16'(top + 24);
    return point;
  endfunction

  // Time left of a head: watermarks and configuration do not change, so it is fixed
  function automatic int time_left(input int k, input int s);
    return queue_rows[k][s][queue_head[k][s]] * (s + 2) * LINE_PERIOD;
  endfunction

  function automatic bs_point_t current_head(input int k, input int s);
    return queue_point[k][s][queue_head[k][s]];
  endfunction

  // Claims, slots and points in flight, kept from the dispatches and engine events
  int claim_count  [NUM_STREAMS][NUM_SCALES];
  int claim_engine [NUM_STREAMS][NUM_SCALES];
  bit slot_busy    [NUM_ENGINES][4];
  int in_flight    [NUM_ENGINES];
  int dispatch_age [NUM_ENGINES];

  // Eligibility per cycle of the last HISTORY cycles: scales of each stream that engine e
  // must take into account and scales it may, and whether the engine was open. A head's
  // flags count from SCHED_EVAL_LAT cycles after it shows, give or take SETTLE.
  localparam int SETTLE = 3;
  logic [NUM_SCALES-1:0] certain_history  [HISTORY][NUM_ENGINES][NUM_STREAMS];
  logic [NUM_SCALES-1:0] possible_history [HISTORY][NUM_ENGINES][NUM_STREAMS];
  bit                    open_history     [HISTORY][NUM_ENGINES];

  task automatic record_eligibility();
    for (int h = HISTORY - 1; h > 0; h--) begin
      for (int e = 0; e < NUM_ENGINES; e++) begin
        open_history[h][e] = open_history[h-1][e];
        for (int k = 0; k < NUM_STREAMS; k++) begin
          certain_history[h][e][k] = certain_history[h-1][e][k];
          possible_history[h][e][k] = possible_history[h-1][e][k];
        end
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      bit free_slot;
      free_slot = 1'b0;
      for (int i = 0; i < 4; i++) if (!slot_busy[e][i]) free_slot = 1'b1;
      open_history[0][e] = eng_ready[e] && in_flight[e] < 2 && free_slot && !halt;
      for (int k = 0; k < NUM_STREAMS; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          bit live;
          live = shown[k][s] && !popped[k][s] && queue_kind[k][s][queue_head[k][s]] == LIVE
              && (claim_count[k][s] == 0 || claim_engine[k][s] == e);
          certain_history[0][e][k][s] = live && shown_age[k][s] >= EVAL_LAT + SETTLE;
          possible_history[0][e][k][s] = live && shown_age[k][s] >= EVAL_LAT - SETTLE;
        end
      end
    end
  endtask

  // Fair share reference: virtual times, system time and service order
  logic [23:0] vtime       [NUM_STREAMS];
  logic [23:0] sys_time;
  int          last_served [NUM_STREAMS];
  int          dispatches = 0;
  int          exact_decisions = 0;
  int          last_dispatch = -100;
  int          drops = 0;
  int          weight      [NUM_STREAMS];

  function automatic int increment(input int k);
    return 65536 / (weight[k] == 0 ? 1 : weight[k]);
  endfunction

  function automatic bit vt_less(input logic [23:0] a, input logic [23:0] b);
    logic [23:0] diff;
    diff = a - b;
    return diff[23];
  endfunction

  // True when stream a wins a decision against stream b
  function automatic bit stream_wins(input int a, input int b);
    return vt_less(vtime[a], vtime[b])
        || (vtime[a] == vtime[b] && last_served[a] < last_served[b]);
  endfunction

  // True when head a of one stream is picked before head b
  function automatic bit head_wins(input int k, input int a, input int b);
    return time_left(k, a) < time_left(k, b) || (time_left(k, a) == time_left(k, b) && a < b);
  endfunction

  task automatic check_dispatch(input int e);
    bs_point_t point;
    int        k;
    int        s;
    logic [NUM_SCALES-1:0] certain [NUM_STREAMS];
    logic [NUM_SCALES-1:0] possible [NUM_STREAMS];
    bit        engine_open;
    bit        exact;

    point = disp_point[e];
    k = int'(point.stream);
    s = int'(point.scale);
    if (k >= NUM_STREAMS || !shown[k][s] || point !== current_head(k, s)) begin
      fail($sformatf("engine %0d: dispatch of %h, which is no head", e, point));
      return;
    end

    // Eligibility over the window before the pulse
    engine_open = 1'b0;
    for (int j = 0; j < NUM_STREAMS; j++) begin
      certain[j] = '1;
      possible[j] = '0;
    end
    for (int h = 1; h <= WINDOW; h++) begin
      engine_open = engine_open || open_history[h][e];
      for (int j = 0; j < NUM_STREAMS; j++) begin
        certain[j] = certain[j] & certain_history[h][e][j];
        possible[j] = possible[j] | possible_history[h][e][j];
      end
    end
    exact = 1'b1;
    for (int j = 0; j < NUM_STREAMS; j++) begin
      if (certain[j] != possible[j]) exact = 1'b0;
    end
    if (exact) exact_decisions++;

    if (!engine_open) fail($sformatf("dispatch to engine %0d, which was not open", e));
    if (dispatch_age[e] < 2) fail($sformatf("engine %0d dispatched to in successive cycles", e));
    if (!possible[k][s]) begin
      fail($sformatf("engine %0d: stream %0d scale %0d was not eligible", e, k, s));
    end

    // Fair share over the streams, earliest deadline within the stream
    for (int j = 0; j < NUM_STREAMS; j++) begin
      logic [23:0] floor_time;
      floor_time = sys_time - 24'(CREDIT_POINTS * increment(j));
      if (vt_less(vtime[j], floor_time)) vtime[j] = floor_time;
    end
    for (int j = 0; j < NUM_STREAMS; j++) begin
      if (j != k && certain[j] != '0 && !stream_wins(k, j)) begin
        fail($sformatf("engine %0d: stream %0d (vt %0d) chosen over stream %0d (vt %0d)",
                       e, k, vtime[k], j, vtime[j]));
      end
    end
    for (int t = 0; t < NUM_SCALES; t++) begin
      if (t != s && certain[k][t] && !head_wins(k, s, t)) begin
        fail($sformatf("engine %0d: stream %0d scale %0d (T %0d) chosen over scale %0d (T %0d)",
                       e, k, s, time_left(k, s), t, time_left(k, t)));
      end
    end

    if (disp_upright[e] !== cfg[k][0].upright) fail($sformatf("engine %0d: upright flag", e));
    if (slot_busy[e][disp_slot[e]]) fail($sformatf("engine %0d: slot %0d is busy", e, disp_slot[e]));
    if (claim_count[k][s] != 0 && claim_engine[k][s] != e) begin
      fail($sformatf("engine %0d: stream %0d scale %0d is claimed by engine %0d", e, k, s,
                     claim_engine[k][s]));
    end

    // Reference state after the dispatch
    if (vt_less(sys_time, vtime[k])) sys_time = vtime[k];
    vtime[k] = vtime[k] + 24'(increment(k));
    last_served[k] = dispatches;
    dispatches++;
    claim_count[k][s]++;
    claim_engine[k][s] = e;
    slot_busy[e][disp_slot[e]] = 1'b1;
    in_flight[e]++;
  endtask

  // Engines: each point runs for a random time, its Haar reads end with haar_done, its
  // record leaves through wr_resolve and its slot comes back a few cycles later
  bs_point_t flight_point [NUM_ENGINES][FLIGHT];
  int        flight_slot  [NUM_ENGINES][FLIGHT];
  int        flight_done  [NUM_ENGINES][FLIGHT];
  int        flight_in    [NUM_ENGINES];
  int        flight_out   [NUM_ENGINES];
  int        ready_wait   [NUM_ENGINES];
  int        ready_drop   [NUM_ENGINES];
  int        release_at   [NUM_ENGINES][4];
  bs_point_t emit_point   [256];
  int        emit_in = 0;
  int        emit_out = 0;
  int        emitted = 0;

  task automatic run_engines();
    haar_done = '0;
    release_valid = '0;
    wr_resolve = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      // Points in order, one haar_done a cycle
      if (flight_out[e] < flight_in[e] && flight_done[e][flight_out[e] % FLIGHT] <= cycle) begin
        bs_point_t point;
        int        k;
        int        s;
        point = flight_point[e][flight_out[e] % FLIGHT];
        k = int'(point.stream);
        s = int'(point.scale);
        haar_done[e] = 1'b1;
        haar_stream[e] = point.stream;
        haar_scale[e] = point.scale;
        in_flight[e]--;
        claim_count[k][s]--;
        emit_point[emit_in % 256] = point;
        emit_in++;
        release_at[e][flight_slot[e][flight_out[e] % FLIGHT]] = cycle + 6 + random_below(10);
        flight_out[e]++;
      end

      // Slots back, one a cycle
      for (int i = 0; i < 4; i++) begin
        if (!release_valid[e] && slot_busy[e][i] && release_at[e][i] >= 0
            && release_at[e][i] <= cycle) begin
          release_valid[e] = 1'b1;
          release_slot[e] = SLOT_W'(i);
          slot_busy[e][i] = 1'b0;
          release_at[e][i] = -1;
        end
      end

      // Ready falls after the cycle of the dispatch pulse, and rises again some cycles
      // later, to be held until the next dispatch
      if (ready_drop[e] > 0) begin
        ready_drop[e]--;
        if (ready_drop[e] == 0) eng_ready[e] = 1'b0;
      end else if (!eng_ready[e]) begin
        if (ready_wait[e] > 0) ready_wait[e]--;
        else eng_ready[e] = 1'b1;
      end
    end

    // Records, one a cycle
    if (emit_out < emit_in) begin
      bs_point_t point;
      point = emit_point[emit_out % 256];
      wr_resolve.valid = 1'b1;
      wr_resolve.stream = point.stream;
      wr_resolve.frame = point.frame;
      wr_resolve.epoch = point.epoch;
      wr_resolve.reason = RSN_EMITTED;
      emit_out++;
      emitted++;
    end
  endtask

  task automatic show_head(input int k, input int s, input bit valid);
    head_valid[k*NUM_SCALES+s] = valid;
    heads[k][(NUM_SCALES-1-s)*POINT_W+:POINT_W] = valid ? current_head(k, s) : '0;
    shown[k][s] = valid;
    shown_age[k][s] = 0;
  endtask

  // Queue side: a popped head leaves one cycle after its pop, the next one shows 2 cycles
  // later
  task automatic run_queues();
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (popped[k][s]) begin
          popped[k][s] = 1'b0;
          queue_head[k][s]++;
          show_head(k, s, 1'b0);
          refill_wait[k][s] = 2;
        end else if (shown[k][s]) begin
          shown_age[k][s]++;
        end else if (queue_head[k][s] < queue_length[k][s]) begin
          if (refill_wait[k][s] > 0) refill_wait[k][s]--;
          else show_head(k, s, 1'b1);
        end
      end
    end
  endtask

  // A point of stream k at a random scale, skewed for stream 0 towards scale 2 so that
  // its claim keeps it off the other engines, with 1 to 8 rows left, or dead
  task automatic add_point(input int k, input bit dead);
    int s;
    int n;
    if (k == 0) s = random_below(10) < 6 ? 2 : random_below(NUM_SCALES);
    else s = random_below(NUM_SCALES);
    n = queue_length[k][s];
    if (n == MAX_POINTS) return;
    queue_rows[k][s][n] = dead ? 0 : 1 + random_below(8);
    queue_point[k][s][n] = make_point(k, s, queue_rows[k][s][n]);
    queue_kind[k][s][n] = dead ? DEAD : LIVE;
    queue_length[k][s]++;
    serial++;
    added++;
    if (!dead) total_live++;
    admit[k] = 1'b1;
    admit_frame[k*FTAG_W+:FTAG_W] = FTAG_W'(1);
    admit_epoch[k*EPOCH_W+:EPOCH_W] = '0;
  endtask

  // Pops, dispatches and drops, sampled on the falling edge before new inputs are driven
  task automatic check_outputs();
    int dispatched;
    dispatched = 0;
    if (!unknown_seen && unknown_outputs() != "") begin
      fail({"unknown in traffic:", unknown_outputs()});
      unknown_seen = 1'b1;
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      dispatch_age[e]++;
      if (disp_valid[e] === 1'b1) begin
        dispatched++;
        if (halt) fail("dispatch while halted");
        check_dispatch(e);
        dispatch_age[e] = 0;
        flight_point[e][flight_in[e] % FLIGHT] = disp_point[e];
        flight_slot[e][flight_in[e] % FLIGHT] = int'(disp_slot[e]);
        flight_done[e][flight_in[e] % FLIGHT] = cycle + 20 + random_below(100);
        if (flight_in[e] > flight_out[e]
            && flight_done[e][(flight_in[e] - 1) % FLIGHT] >= flight_done[e][flight_in[e] % FLIGHT]) begin
          flight_done[e][flight_in[e] % FLIGHT] = flight_done[e][(flight_in[e] - 1) % FLIGHT] + 1;
        end
        flight_in[e]++;
        ready_drop[e] = 2;
        ready_wait[e] = random_below(8);
      end
    end
    if (dispatched > 1) fail($sformatf("%0d dispatches in one cycle", dispatched));
    if (dispatched > 0) begin
      if (cycle - last_dispatch < 3) fail("dispatches less than 3 cycles apart");
      last_dispatch = cycle;
    end

    // Every pop is one dispatch or one drop with its reason
    for (int k = 0; k < NUM_STREAMS; k++) begin
      int pops;
      pops = 0;
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (pop[k*NUM_SCALES+s] === 1'b1) begin
          bit by_dispatch;
          pops++;
          by_dispatch = 1'b0;
          for (int e = 0; e < NUM_ENGINES; e++) begin
            if (disp_valid[e] === 1'b1 && disp_point[e] === current_head(k, s)) by_dispatch = 1'b1;
          end
          if (!shown[k][s] || popped[k][s]) begin
            fail($sformatf("pop of stream %0d scale %0d without a head", k, s));
          end else if (!by_dispatch) begin
            if (queue_kind[k][s][queue_head[k][s]] != DEAD || resolve[k].valid !== 1'b1
                || resolve[k].reason !== RSN_DEADLINE || resolve[k].stream !== STREAM_W'(k)) begin
              fail($sformatf("drop of stream %0d scale %0d: resolve %h", k, s, resolve[k]));
            end
            drops++;
          end
          popped[k][s] = 1'b1;
        end
      end
      if (resolve[k].valid === 1'b1 && pops == 0) begin
        fail($sformatf("resolve on stream %0d without a pop", k));
      end
    end

    // Claim table as the engines see it
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        int index;
        index = k * NUM_SCALES + s;
        if (claim_valid[index] !== (claim_count[k][s] != 0)) begin
          fail($sformatf("claim of stream %0d scale %0d is %b, expected %0d points", k, s,
                         claim_valid[index], claim_count[k][s]));
        end else if (claim_count[k][s] != 0
                     && claim_owner[index*ENGINE_W+:ENGINE_W] !== ENGINE_W'(claim_engine[k][s])) begin
          fail($sformatf("claim of stream %0d scale %0d owned by %0d, expected %0d", k, s,
                         claim_owner[index*ENGINE_W+:ENGINE_W], claim_engine[k][s]));
        end
      end
    end
  endtask

  function automatic bs_cfg_t make_bank(input int bank_weight, input bit upright);
    bs_cfg_t bank = '0;
    bank.enable = 1'b1;
    bank.upright = upright;
    bank.width = POS_W'(640);
    bank.height = POS_W'(480);
    bank.line_period = LINE_PERIOD_W'(LINE_PERIOD);
    bank.weight = WEIGHT_W'(bank_weight);
    bank.ring_records = RING_IDX_W'(1024);
    return bank;
  endfunction

  // Inputs change only in the falling-edge process below, so that both simulators see the
  // same sequence
  localparam int TRAFFIC_START = 22;
  localparam int RESET_CYCLES = 10;
  int ticks = 0;
  int end_cycle = -1;
  int frames_done [NUM_STREAMS];

  // Per-cycle stimulus: 120 points a stream, arriving in bursts, a few of them dead, and
  // a halt of 100 cycles in the middle
  always @(negedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      run_queues();
      check_outputs();
      admit = '0;
      sof = {NUM_STREAMS{cycle == 0}};
      sof_frame = {NUM_STREAMS{FTAG_W'(1)}};
      eof = {NUM_STREAMS{cycle == end_cycle}};
      eof_frame = {NUM_STREAMS{FTAG_W'(1)}};
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (frame_done[k] === 1'b1) frames_done[k]++;
      end
      run_engines();
      if (cycle >= TRAFFIC_START) begin
        for (int k = 0; k < NUM_STREAMS; k++) begin
          if (added < 240 && (cycle % 150 < 40) && random_below(3) == 0) begin
            add_point(k, random_below(25) == 0);
          end
        end
      end
      halt = cycle >= 1500 && cycle < 1600;
      record_eligibility();
    end
    ticks++;
    rst_n = ticks >= RESET_CYCLES;
  end

  initial begin
    rst_n = 1'b0;
    halt = 1'b0;
    head_valid = '0;
    admit = '0;
    admit_frame = '0;
    admit_epoch = '0;
    eof = '0;
    eof_frame = '0;
    sof = '0;
    sof_frame = '0;
    sof_epoch = '0;
    eng_ready = '0;
    haar_done = '0;
    release_valid = '0;
    release_slot = '0;
    ring_fill = '0;
    wr_resolve = '0;
    cfg = '0;
    sys_time = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      heads[k] = '0;
      vtime[k] = '0;
      last_served[k] = -2 + k;
      for (int s = 0; s < NUM_SCALES; s++) begin
        queue_length[k][s] = 0;
        queue_head[k][s] = 0;
        shown[k][s] = 1'b0;
        popped[k][s] = 1'b0;
        shown_age[k][s] = 0;
        refill_wait[k][s] = 0;
        claim_count[k][s] = 0;
        claim_engine[k][s] = 0;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      haar_stream[e] = '0;
      haar_scale[e] = '0;
      in_flight[e] = 0;
      dispatch_age[e] = 100;
      flight_in[e] = 0;
      flight_out[e] = 0;
      ready_wait[e] = 0;
      ready_drop[e] = 0;
      for (int i = 0; i < 4; i++) begin
        slot_busy[e][i] = 1'b0;
        release_at[e][i] = -1;
      end
      for (int h = 0; h < HISTORY; h++) begin
        open_history[h][e] = 1'b0;
        for (int k = 0; k < NUM_STREAMS; k++) begin
          certain_history[h][e][k] = '0;
          possible_history[h][e][k] = '0;
        end
      end
    end

    // Stream 0 oriented at weight 1, stream 1 upright at weight 3
    frames_done[0] = 0;
    frames_done[1] = 0;
    weight[0] = 1;
    weight[1] = 3;
    cfg[0][0] = make_bank(1, 1'b0);
    cfg[0][1] = make_bank(1, 1'b0);
    cfg[1][0] = make_bank(3, 1'b1);
    cfg[1][1] = make_bank(3, 1'b1);

    // Reset from X
    repeat (10) @(negedge clk);
    if (pop !== '0 || disp_valid !== '0 || resolve[0].valid !== 1'b0
        || resolve[1].valid !== 1'b0) begin
      fail("pop, dispatch or resolve in reset");
    end
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      if (unknown_outputs() != "") begin
        fail($sformatf("unknown %0d cycles after reset:%s", i, unknown_outputs()));
      end
    end
    if (idle !== 1'b1 || out_epoch !== '0 || claim_valid !== '0) begin
      fail("not idle, epoch 0 and unclaimed after reset");
    end

    while (cycle < 12000 && (added < 240 || dispatches + drops < added || emitted < dispatches)) begin
      @(negedge clk);
    end
    repeat (40) @(negedge clk);
    end_cycle = cycle + 2;
    repeat (20) @(negedge clk);

    if (dispatches + drops != added) begin
      fail($sformatf("%0d dispatches and %0d drops of %0d points", dispatches, drops, added));
    end
    if (dispatches != total_live) fail($sformatf("%0d dispatches of %0d live points", dispatches, total_live));
    if (idle !== 1'b1 || claim_valid !== '0) fail("not idle and unclaimed at the end");
    if (frames_done[0] != 1 || frames_done[1] != 1) begin
      fail($sformatf("frames done: %0d and %0d, expected one each", frames_done[0], frames_done[1]));
    end
    if (unknown_outputs() != "") fail({"unknown at the end:", unknown_outputs()});

    $display("%0d dispatches (%0d with settled eligibility), %0d drops, %0d cycles", dispatches,
             exact_decisions, drops, cycle);
    if (errors == 0) $display("PASS tb_sched_pool_gate");
    else $display("FAIL tb_sched_pool_gate: %0d errors", errors);
    $finish;
  end

  initial begin
    #100000;
    $display("FAIL tb_sched_pool_gate: time-out");
    $finish;
  end

endmodule
