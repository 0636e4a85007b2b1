// Directed test of the synthesized dispatch unit in Icarus, streams 0 and 1 on engine 0,
// then pool traffic with two points in flight whose every cycle is predicted.
// The netlist starts from X, and every control output must be known once reset ends.
`timescale 1ns / 1ps
module tb_sched_gate;
  import bs_pkg::*;

`ifdef BS_GATE_LAYOUT
  localparam int NUM_STREAMS = 2;
  localparam int NUM_ENGINES = 1;
`else
  localparam int NUM_STREAMS = 4;
  localparam int NUM_ENGINES = 3;
`endif
  localparam int POINT_W = $bits(bs_point_t);
  localparam int HEADS_W = NUM_SCALES * POINT_W;
  localparam int MAX_POINTS = 128;
  localparam int NEWEST_ROW = 60;
  localparam int LINE_PERIOD = 1000;
  localparam int ENGINE_LATENCY = 24;
  localparam int SETTLE = 16;
  localparam int T_ORI = 1576;
  localparam int T_UPRIGHT = 1256;
  localparam int SLOTS = 4;

  typedef enum int {
    LIVE,
    DEAD,
    STALE
  } kind_e;

  logic                                             clk = 1'b0;
  logic                                             rst_n;
  bs_cfg_t     [NUM_STREAMS-1:0][              1:0] cfg;
  logic                                             halt;
  logic        [ 2*NUM_SCALES-1:0]                  head_valid;
  logic        [        HEADS_W-1:0]                heads_0;
  logic        [        HEADS_W-1:0]                heads_1;
  logic        [            1:0]                    admit;
  logic        [     2*FTAG_W-1:0]                  admit_frame;
  logic        [    2*EPOCH_W-1:0]                  admit_epoch;
  logic        [            1:0]                    eof;
  logic        [     2*FTAG_W-1:0]                  eof_frame;
  logic        [            1:0]                    sof;
  logic        [     2*FTAG_W-1:0]                  sof_frame;
  logic        [    2*EPOCH_W-1:0]                  sof_epoch;
  logic        [ 2*NUM_SCALES-1:0]                  pop;
  logic                                             disp_valid;
  bs_point_t                                        disp_point;
  logic                                             disp_upright;
  logic        [         SLOT_W-1:0]                disp_slot;
  logic                                             eng_ready;
  logic                                             haar_done;
  logic        [       STREAM_W-1:0]                haar_stream;
  logic        [        SCALE_W-1:0]                haar_scale;
  logic        [    MAX_ENGINES-1:0]                release_valid;
  logic        [    MAX_ENGINES-1:0][   SLOT_W-1:0] release_slot;
  logic        [    MAX_STREAMS-1:0][ RING_IDX_W:0] ring_fill;
  logic        [MAX_STREAMS*NUM_SCALES-1:0]         claim_valid;
  logic        [MAX_STREAMS*NUM_SCALES*ENGINE_W-1:0] claim_owner;
  bs_resolve_t                                      wr_resolve;
  bs_resolve_t [NUM_STREAMS-1:0]                    resolve;
  logic        [NUM_STREAMS-1:0][      EPOCH_W-1:0] out_epoch;
  logic        [NUM_STREAMS-1:0]                    frame_done;
  logic                                             idle;

  // Engine and writer inputs, from the directed engine model or from the pool model
  bit                                               pool_phase = 1'b0;
  logic                                             pool_ready;
  logic                                             pool_done;
  logic        [       STREAM_W-1:0]                pool_done_stream;
  logic        [        SCALE_W-1:0]                pool_done_scale;
  logic        [    MAX_ENGINES-1:0]                pool_release_valid;
  logic        [    MAX_ENGINES-1:0][   SLOT_W-1:0] pool_release_slot;
  bs_resolve_t                                      pool_resolve;
  logic                                             ready_in;
  logic                                             done_in;
  logic        [       STREAM_W-1:0]                done_stream_in;
  logic        [        SCALE_W-1:0]                done_scale_in;
  logic        [    MAX_ENGINES-1:0]                release_valid_in;
  logic        [    MAX_ENGINES-1:0][   SLOT_W-1:0] release_slot_in;
  bs_resolve_t                                      wr_resolve_in;

  assign ready_in = pool_phase ? pool_ready : eng_ready;
  assign done_in = pool_phase ? pool_done : haar_done;
  assign done_stream_in = pool_phase ? pool_done_stream : haar_stream;
  assign done_scale_in = pool_phase ? pool_done_scale : haar_scale;
  assign release_valid_in = pool_phase ? pool_release_valid : release_valid;
  assign release_slot_in = pool_phase ? pool_release_slot : release_slot;
  assign wr_resolve_in = pool_phase ? pool_resolve : wr_resolve;

  // Watermarks of every scale of a stream: rows up to NEWEST_ROW complete, frames open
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
      .\q[0].head              (heads_0),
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
      .\q[1].head              (heads_1),
      .\q[1].admit             (admit[1]),
      .\q[1].admit_frame       (admit_frame[3:2]),
      .\q[1].admit_epoch       (admit_epoch[3:2]),
      .\q[1].eof               (eof[1]),
      .\q[1].eof_frame         (eof_frame[3:2]),
      .\q[1].sof               (sof[1]),
      .\q[1].sof_frame         (sof_frame[3:2]),
      .\q[1].sof_epoch         (sof_epoch[3:2]),
      .\q[1].pop               (pop[7:4]),
`ifndef BS_GATE_LAYOUT
      .\q[2].head_valid        (4'd0),
      .\q[2].head              ('0),
      .\q[2].admit             (1'b0),
      .\q[2].admit_frame       (2'd0),
      .\q[2].admit_epoch       (2'd0),
      .\q[2].eof               (1'b0),
      .\q[2].eof_frame         (2'd0),
      .\q[2].sof               (1'b0),
      .\q[2].sof_frame         (2'd0),
      .\q[2].sof_epoch         (2'd0),
      .\q[2].pop               (),
      .\q[3].head_valid        (4'd0),
      .\q[3].head              ('0),
      .\q[3].admit             (1'b0),
      .\q[3].admit_frame       (2'd0),
      .\q[3].admit_epoch       (2'd0),
      .\q[3].eof               (1'b0),
      .\q[3].eof_frame         (2'd0),
      .\q[3].sof               (1'b0),
      .\q[3].sof_frame         (2'd0),
      .\q[3].sof_epoch         (2'd0),
      .\q[3].pop               (),
      .\wm[2].sii_any          (4'd0),
      .\wm[2].sii_newest       (64'd0),
      .\wm[2].sii_oldest       (64'd0),
      .\wm[2].haar_any         (4'd0),
      .\wm[2].haar_newest      (64'd0),
      .\wm[2].haar_oldest      (64'd0),
      .\wm[2].haar_age         (76'd0),
      .\wm[2].fbase_valid      (16'd0),
      .\wm[2].fbase            (256'd0),
      .\wm[2].closed           (16'd0),
      .\wm[2].last_seq         (256'd0),
      .\wm[3].sii_any          (4'd0),
      .\wm[3].sii_newest       (64'd0),
      .\wm[3].sii_oldest       (64'd0),
      .\wm[3].haar_any         (4'd0),
      .\wm[3].haar_newest      (64'd0),
      .\wm[3].haar_oldest      (64'd0),
      .\wm[3].haar_age         (76'd0),
      .\wm[3].fbase_valid      (16'd0),
      .\wm[3].fbase            (256'd0),
      .\wm[3].closed           (16'd0),
      .\wm[3].last_seq         (256'd0),
      .\disp[1].valid          (),
      .\disp[1].point          (),
      .\disp[1].upright        (),
      .\disp[1].slot           (),
      .\disp[1].ready          (1'b0),
      .\disp[1].sii_done       (1'b0),
      .\disp[1].sii_stream     (2'd0),
      .\disp[1].sii_scale      (2'd0),
      .\disp[1].haar_done      (1'b0),
      .\disp[1].haar_stream    (2'd0),
      .\disp[1].haar_scale     (2'd0),
      .\disp[1].busy           (1'b0),
      .\disp[1].abort_valid    (1'b0),
      .\disp[1].abort_slot     (2'd0),
      .\disp[2].valid          (),
      .\disp[2].point          (),
      .\disp[2].upright        (),
      .\disp[2].slot           (),
      .\disp[2].ready          (1'b0),
      .\disp[2].sii_done       (1'b0),
      .\disp[2].sii_stream     (2'd0),
      .\disp[2].sii_scale      (2'd0),
      .\disp[2].haar_done      (1'b0),
      .\disp[2].haar_stream    (2'd0),
      .\disp[2].haar_scale     (2'd0),
      .\disp[2].busy           (1'b0),
      .\disp[2].abort_valid    (1'b0),
      .\disp[2].abort_slot     (2'd0),
`endif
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
      .\disp[0].valid          (disp_valid),
      .\disp[0].point          (disp_point),
      .\disp[0].upright        (disp_upright),
      .\disp[0].slot           (disp_slot),
      .\disp[0].ready          (ready_in),
      .\disp[0].sii_done       (done_in),
      .\disp[0].sii_stream     (done_stream_in),
      .\disp[0].sii_scale      (done_scale_in),
      .\disp[0].haar_done      (done_in),
      .\disp[0].haar_stream    (done_stream_in),
      .\disp[0].haar_scale     (done_scale_in),
      .\disp[0].busy           (1'b0),
      .\disp[0].abort_valid    (1'b0),
      .\disp[0].abort_slot     (2'd0),
      .\credit.release_valid   (release_valid_in),
      .\credit.release_slot    (release_slot_in),
      .\credit.ring_fill       (ring_fill),
      .\credit.out_halted      (4'd0),
      .\claim.valid            (claim_valid),
      .\claim.owner            (claim_owner),
      .eng_resolve             ('0),
      .wr_resolve              (wr_resolve_in),
      .match_busy              ('0),
      .resolve                 (resolve),
      .out_epoch               (out_epoch),
      .frame_done              (frame_done),
      .frame_done_tag          (),
      .idle                    (idle)
  );

  int errors = 0;
  bit unknown_seen = 1'b0;
  int cycles = 0;

  task automatic fail(input string what);
    if (errors < 40) $display("ERROR %0t: %s", $time, what);
    errors++;
  endtask

  // Control outputs, which must be known whenever reset is not asserted
  function automatic string unknown_outputs();
    string names = "";
    if ($isunknown(pop)) names = {names, " q.pop"};
    if ($isunknown(disp_valid)) names = {names, " disp.valid"};
    if ($isunknown(claim_valid)) names = {names, " claim.valid"};
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if ($isunknown(resolve[k].valid)) names = {names, $sformatf(" resolve[%0d].valid", k)};
    end
    if ($isunknown(out_epoch)) names = {names, " out_epoch"};
    if ($isunknown(frame_done)) names = {names, " frame_done"};
    if ($isunknown(idle)) names = {names, " idle"};
    return names;
  endfunction

  // Queues of the two streams as bs_adm would present them: points, their kinds, and
  // the head register of each scale
  bs_point_t queue_point    [2][NUM_SCALES][MAX_POINTS];
  kind_e     queue_kind     [2][NUM_SCALES][MAX_POINTS];
  int        queue_length   [2][NUM_SCALES];
  int        queue_head     [2][NUM_SCALES];
  bit        head_popped    [2][NUM_SCALES];
  int        refill_wait    [2][NUM_SCALES];
  int        show_cycle     [2][NUM_SCALES][MAX_POINTS];
  int        pop_cycle      [2][NUM_SCALES][MAX_POINTS];
  int        now = 0;

  function automatic bs_point_t current_head(input int k, input int s);
    return queue_point[k][s][queue_head[k][s]];
  endfunction

  function automatic kind_e current_kind(input int k, input int s);
    return queue_kind[k][s][queue_head[k][s]];
  endfunction

  task automatic show_head(input int k, input int s, input bit valid);
    bs_point_t point;
    point = valid ? current_head(k, s) : '0;
    head_valid[k*NUM_SCALES+s] = valid;
    if (valid) show_cycle[k][s][queue_head[k][s]] = now;
    if (k == 0) heads_0[(NUM_SCALES-1-s)*POINT_W+:POINT_W] = point;
    else heads_1[(NUM_SCALES-1-s)*POINT_W+:POINT_W] = point;
  endtask

  // A point whose rows put its binding row 'rows' rows past the newest complete row, so
  // its time left is rows * s0 * line period while no frame end is near
  function automatic bs_point_t make_point(input int k, input int s, input int epoch,
                                           input int frame, input int rows, input int serial);
    bs_point_t point;
    int        top;
    point = '0;
    top = NEWEST_ROW + rows - (HAAR_ROWS - 1);
    point.stream = STREAM_W'(k);
    point.scale = SCALE_W'(s);
    point.epoch = EPOCH_W'(epoch);
    point.frame = FTAG_W'(frame);
    point.frame_num = FRAME_NUM_W'(100 + frame);
    point.x = COORD_W'(16 * (20 + serial));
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

  // Ledger reference: points admitted and not resolved, per stream and frame tag
  int     open_points   [2][4];
  bit     eof_seen      [2][4];
  int     frames_done   [2];
  int     frames_ended  [2];
  int     serial = 0;

  // Inputs and the reference change 0.3 ns after the falling edge, because Icarus can run
  // this process in the middle of a falling-edge checker when both wait on that edge.
  task automatic next_cycle();
    @(negedge clk);
    #0.3;
  endtask

  task automatic add_point(input int k, input int s, input kind_e kind, input int epoch,
                           input int frame, input int rows);
    int n;
    n = queue_length[k][s];
    queue_point[k][s][n] = make_point(k, s, epoch, frame, rows, serial);
    queue_kind[k][s][n] = kind;
    queue_length[k][s]++;
    serial++;
    admit[k] = 1'b1;
    admit_frame[k*2+:2] = FTAG_W'(frame);
    admit_epoch[k*2+:2] = EPOCH_W'(epoch);
    open_points[k][frame]++;
    next_cycle();
    admit[k] = 1'b0;
  endtask

  task automatic send_sof(input int k, input int frame, input int epoch);
    sof[k] = 1'b1;
    sof_frame[k*2+:2] = FTAG_W'(frame);
    sof_epoch[k*2+:2] = EPOCH_W'(epoch);
    next_cycle();
    sof[k] = 1'b0;
  endtask

  task automatic send_eof(input int k, input int frame);
    eof[k] = 1'b1;
    eof_frame[k*2+:2] = FTAG_W'(frame);
    eof_seen[k][frame] = 1'b1;
    frames_ended[k]++;
    next_cycle();
    eof[k] = 1'b0;
  endtask

  // Dispatch reference: output epochs, ring space, virtual times and service order
  int          model_epoch  [2];
  bit          ring_full    [2];
  logic [23:0] vtime        [2];
  logic [23:0] sys_time;
  int          last_served  [2];
  int          dispatches = 0;
  int          drops        [3];
  bit          slot_busy    [4];

  // Banks by stream and index, from a flat copy of cfg
  localparam int CFG_W = $bits(bs_cfg_t);
  logic [NUM_STREAMS*2*CFG_W-1:0] cfg_flat;
  assign cfg_flat = cfg;

  function automatic bs_cfg_t bank(input int k, input int index);
    return cfg_flat[(k*2+index)*CFG_W+:CFG_W];
  endfunction

  function automatic int increment(input int k);
    bs_cfg_t active;
    int      weight;
    active = bank(k, model_epoch[k] % 2);
    weight = int'(active.weight);
    return 65536 / (weight == 0 ? 1 : weight);
  endfunction

  function automatic bit vt_less(input logic [23:0] a, input logic [23:0] b);
    logic [23:0] diff;
    diff = a - b;
    return diff[23];
  endfunction

  // Time left of a live head, by the deadline rule with no frame end in reach
  function automatic int time_left(input int k, input int s);
    return point_time_left(k, s, current_head(k, s));
  endfunction

  function automatic int point_time_left(input int k, input int s, input bs_point_t point);
    int        binding;
    int        rows;
    bs_cfg_t   active;
    active = bank(k, int'(point.epoch[0]));
    binding = int'(point.desc_top) + HAAR_ROWS - 1;
    if (!active.upright && int'(point.ori_top) + SII_ROWS - 2 < binding) begin
      binding = int'(point.ori_top) + SII_ROWS - 2;
    end
    rows = binding - NEWEST_ROW;
    if (rows < 0) rows = 0;
    if (rows > 255) rows = 255;
    return rows * (s + 2) * shortest_period(k);
  endfunction

  // Row period of a stream: the shorter line period of its two banks, where a disabled
  // bank takes the other one's
  function automatic int shortest_period(input int k);
    bs_cfg_t first;
    bs_cfg_t second;
    first = bank(k, 0);
    second = bank(k, 1);
    if (!first.enable && second.enable) return int'(second.line_period);
    if (!second.enable && first.enable) return int'(first.line_period);
    return first.line_period < second.line_period ? int'(first.line_period)
                                                  : int'(second.line_period);
  endfunction

  // Each stream's earliest-deadline live head, -1 when it has none
  function automatic int stream_pick(input int k);
    int best;
    bs_point_t point;
    best = -1;
    if (ring_full[k]) return -1;
    for (int s = 0; s < NUM_SCALES; s++) begin
      point = current_head(k, s);
      if (head_valid[k*NUM_SCALES+s] && !head_popped[k][s] && current_kind(k, s) == LIVE
          && int'(point.epoch) == model_epoch[k]) begin
        if (best < 0 || time_left(k, s) < time_left(k, best)) best = s;
      end
    end
    return best;
  endfunction

  // Engine 0: one point at a time. Ready rises SETTLE cycles after the last point is done,
  // so every decision sees heads whose flags have settled, and falls after the cycle of
  // the dispatch pulse.
  int   engine_busy = 0;
  int   engine_quiet = 0;
  bit   engine_enable = 1'b0;
  int   done_countdown = -1;
  int   emit_countdown = -1;
  bs_point_t engine_point;
  int   engine_slot;
  int   slots_held = 0;
  int   held_slot [$];

  always @(negedge clk) begin
    if (rst_n && !pool_phase) begin
      haar_done <= 1'b0;
      wr_resolve <= '0;
      release_valid <= '0;
      if (done_countdown == 0) begin
        haar_done <= 1'b1;
        haar_stream <= engine_point.stream;
        haar_scale <= engine_point.scale;
        emit_countdown <= 5;
      end
      if (done_countdown >= 0) done_countdown <= done_countdown - 1;

      // Record written: resolved as emitted, and a slot freed once three are held
      if (emit_countdown == 0) begin
        wr_resolve.valid <= 1'b1;
        wr_resolve.stream <= engine_point.stream;
        wr_resolve.frame <= engine_point.frame;
        wr_resolve.epoch <= engine_point.epoch;
        wr_resolve.reason <= RSN_EMITTED;
        open_points[engine_point.stream][engine_point.frame]--;
        held_slot.push_back(engine_slot);
        if (held_slot.size() >= 3) begin
          int slot;
          slot = held_slot.pop_front();
          release_valid[0] <= 1'b1;
          release_slot[0] <= SLOT_W'(slot);
          slot_busy[slot] = 1'b0;
        end
        engine_busy <= 0;
        engine_quiet <= 0;
      end
      if (emit_countdown >= 0) emit_countdown <= emit_countdown - 1;
      if (engine_busy == 0 && emit_countdown < 0 && done_countdown < 0) begin
        engine_quiet <= engine_quiet + 1;
      end
      eng_ready <= engine_enable && engine_busy == 0 && engine_quiet >= SETTLE
          && done_countdown < 0 && emit_countdown < 0;
    end
  end

  // Pool phase. Engine 0 holds up to two points, each for 20 to 120 cycles, lowers ready
  // after the dispatch pulse and raises it 0 to 7 cycles later. Its haar_done pulses come
  // in dispatch order, each slot returns 6 to 15 cycles after its haar_done, and the
  // writer resolves one record a cycle.
  localparam int HISTORY = 16;
  localparam int FLAGS_DELAY = 8;
  localparam int FLIGHT = 64;
  localparam int POOL_POINTS = 160;
  localparam int POOL_HALT = 1500;
  localparam int POOL_LINE_PERIOD = 500;

  int        pool_start = 0;
  int        pool_added = 0;
  int        pool_live = 0;
  int        pool_dispatches = 0;
  int        pool_drops = 0;
  int        pool_emitted = 0;
  int        pool_frame [2];
  int        pool_epoch [2];
  bit        pool_eof_sent = 1'b0;
  bs_cfg_t   pool_bank;
  int        in_flight = 0;
  int        claim_count [2][NUM_SCALES];
  bs_point_t flight_point [FLIGHT];
  int        flight_slot [FLIGHT];
  int        flight_done [FLIGHT];
  int        flight_in = 0;
  int        flight_out = 0;
  int        ready_wait = 0;
  int        ready_drop = 0;
  int        release_due [SLOTS];
  bs_point_t emit_point [FLIGHT];
  int        emit_in = 0;
  int        emit_out = 0;

  // Repeatable random numbers, the same in both simulators
  logic [63:0] random_state = 64'h0123_4567_89AB_CDEF;

  function automatic int random_below(input int limit);
    random_state = random_state ^ (random_state >> 12);
    random_state = random_state ^ (random_state << 25);
    random_state = random_state ^ (random_state >> 27);
    return int'((random_state * 64'h2545_F491_4F6C_DD1D) >> 33) % limit;
  endfunction

  // What the unit saw in each of the last HISTORY cycles. Inputs are taken at the rising
  // edge. The registered view of a cycle holds every dispatch up to that cycle's pulse and
  // the engine events before it.
  int shown_at  [HISTORY][2][NUM_SCALES];
  bit ready_at  [HISTORY];
  bit halt_at   [HISTORY];
  int pulse_at  [HISTORY];
  int flight_at [HISTORY];
  bit busy_at   [HISTORY][SLOTS];

  always @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        shown_at[now%HISTORY][k][s] = head_valid[k*NUM_SCALES+s] ? queue_head[k][s] : -1;
      end
    end
    ready_at[now%HISTORY] = ready_in;
    halt_at[now%HISTORY] = halt;
  end

  task automatic snapshot();
    flight_at[now%HISTORY] = in_flight;
    for (int j = 0; j < SLOTS; j++) busy_at[now%HISTORY][j] = slot_busy[j];
  endtask

  // Decision timing: flags from SCHED_EVAL_LAT cycles after a head is shown, ready and
  // halt of the decision cycle, haar_done and slot releases from the cycle after them,
  // and an engine open in both stages. Only the pointer's position after reset is left
  // open, which matters when the netlist has more than one engine.
  bit alive       [NUM_ENGINES];
  int alive_count = NUM_ENGINES;
  int predicted_cycles = 0;
  int contested_decisions = 0;
  int tied_decisions = 0;
  bit prediction_failed = 1'b0;
  int second_points = 0;

  function automatic bit flags_valid(input int k, input int s, input int c);
    int n;
    n = shown_at[c%HISTORY][k][s];
    if (n < 0) return 1'b0;
    if (c < show_cycle[k][s][n] + FLAGS_DELAY) return 1'b0;
    return pop_cycle[k][s][n] < 0 || pop_cycle[k][s][n] > c;
  endfunction

  function automatic int free_slot(input int c);
    for (int j = 0; j < SLOTS; j++) begin
      if (!busy_at[c%HISTORY][j]) return j;
    end
    return -1;
  endfunction

  function automatic bit engine_open(input int c);
    return ready_at[c%HISTORY] && !halt_at[c%HISTORY] && flight_at[c%HISTORY] < 2
        && free_slot(c) >= 0 && pulse_at[(c-1)%HISTORY] < 0;
  endfunction

  // First stage: the stream's eligible head with the least time left, lowest scale on a tie
  function automatic int stage_one(input int k, input int c);
    int        best;
    int        best_time;
    int        n;
    bs_point_t point;
    best = -1;
    best_time = 0;
    if (ring_full[k]) return -1;
    for (int s = 0; s < NUM_SCALES; s++) begin
      n = shown_at[c%HISTORY][k][s];
      if (flags_valid(k, s, c) && queue_kind[k][s][n] == LIVE) begin
        point = queue_point[k][s][n];
        if (int'(point.epoch) == model_epoch[k]
            && (best < 0 || point_time_left(k, s, point) < best_time)) begin
          best = s;
          best_time = point_time_left(k, s, point);
        end
      end
    end
    return best;
  endfunction

  function automatic bit stream_wins(input int a, input int b);
    return vt_less(vtime[a], vtime[b])
        || (vtime[a] == vtime[b] && last_served[a] < last_served[b]);
  endfunction

  task automatic apply_floor();
    for (int k = 0; k < 2; k++) begin
      logic [23:0] floor_time;
      floor_time = sys_time - 24'(8 * increment(k));
      if (vt_less(vtime[k], floor_time)) vtime[k] = floor_time;
    end
  endtask

  // Outputs of cycle t with the pointer at engine (c + phase) mod NUM_ENGINES in cycle c:
  // the dispatch decided in t - 1 from the first stage in t - 2, and each stream's drop
  // decided in t - 1
  task automatic predict(input int t, input int phase, output int stream, output int scale,
                         output int slot, output logic [2*NUM_SCALES-1:0] drop_pops,
                         output bit contested);
    int pick [2];
    contested = 1'b0;
    stream = -1;
    scale = -1;
    slot = -1;
    drop_pops = '0;
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (drop_pops[k*NUM_SCALES+:NUM_SCALES] == '0 && flags_valid(k, s, t - 1)
            && queue_kind[k][s][shown_at[(t-1)%HISTORY][k][s]] != LIVE) begin
          drop_pops[k*NUM_SCALES+s] = 1'b1;
        end
      end
    end
    if (pulse_at[(t-1)%HISTORY] >= 0 || pulse_at[(t-2)%HISTORY] >= 0) return;
    if ((t - 2 + phase) % NUM_ENGINES != 0) return;
    if (!engine_open(t - 1) || !engine_open(t - 2)) return;
    for (int k = 0; k < 2; k++) begin
      pick[k] = stage_one(k, t - 2);
      if (pick[k] >= 0 && (stream < 0 || stream_wins(k, stream))) stream = k;
    end
    if (stream < 0) return;
    contested = pick[0] >= 0 && pick[1] >= 0;
    scale = pick[stream];
    slot = free_slot(t - 1);
  endtask

  task automatic check_predictions();
    string lost;
    bit    counted;
    bit    wrong [NUM_ENGINES];
    int    wrong_count;
    counted = 1'b0;
    wrong_count = 0;
    lost = "";
    for (int phase = 0; phase < NUM_ENGINES; phase++) begin
      int                      stream;
      int                      scale;
      int                      slot;
      logic [2*NUM_SCALES-1:0] drop_pops;
      logic [2*NUM_SCALES-1:0] pops;
      bit                      match;
      bit                      contested;
      if (!alive[phase]) continue;
      predict(now, phase, stream, scale, slot, drop_pops, contested);
      if (contested && disp_valid === 1'b1 && !counted) begin
        contested_decisions++;
        if (vtime[0] == vtime[1]) tied_decisions++;
        counted = 1'b1;
      end
      pops = drop_pops;
      match = disp_valid === (stream >= 0);
      if (stream >= 0) begin
        bs_point_t point;
        bs_cfg_t   active;
        point = queue_point[stream][scale][shown_at[(now-2)%HISTORY][stream][scale]];
        pops[stream*NUM_SCALES+scale] = 1'b1;
        active = bank(stream, int'(point.epoch[0]));
        if (disp_point !== point || disp_slot !== SLOT_W'(slot)
            || disp_upright !== active.upright) begin
          match = 1'b0;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (resolve[k].valid !== (drop_pops[k*NUM_SCALES+:NUM_SCALES] != '0)) match = 1'b0;
      end
      if (pop !== pops) match = 1'b0;
      wrong[phase] = !match;
      if (!match) begin
        wrong_count++;
        lost = {lost, $sformatf("\n  pointer phase %0d expected stream %0d scale %0d slot %0d",
                                phase, stream, scale, slot), $sformatf(", pop %b", pops)};
      end
    end

    // A pointer phase leaves the set at its first wrong cycle. When none is left, the
    // last ones stay, so that every later cycle they miss is reported too.
    if (wrong_count == alive_count) begin
      fail({$sformatf("dispatch rule not followed: disp.valid %b stream %0d scale %0d slot %0d",
                      disp_valid, disp_point.stream, disp_point.scale, disp_slot),
            $sformatf(", pop %b, resolve valid %b%b%s", pop, resolve[1].valid,
                      resolve[0].valid, lost)});
      prediction_failed = 1'b1;
    end else begin
      for (int phase = 0; phase < NUM_ENGINES; phase++) begin
        if (alive[phase] && wrong[phase]) begin
          alive[phase] = 1'b0;
          alive_count--;
        end
      end
      if (!prediction_failed) predicted_cycles++;
    end
  endtask

  task automatic pool_dispatch();
    int k;
    int s;
    k = int'(disp_point.stream);
    s = int'(disp_point.scale);
    if (slot_busy[disp_slot]) fail($sformatf("dispatch into busy slot %0d", disp_slot));
    if (in_flight >= 2) fail("third point in flight");
    if (in_flight == 1) second_points++;
    if (vt_less(sys_time, vtime[k])) sys_time = vtime[k];
    vtime[k] = vtime[k] + 24'(increment(k));
    last_served[k] = dispatches;
    slot_busy[disp_slot] = 1'b1;
    claim_count[k][s]++;
    in_flight++;
    pool_dispatches++;
    flight_point[flight_in%FLIGHT] = disp_point;
    flight_slot[flight_in%FLIGHT] = int'(disp_slot);
    flight_done[flight_in%FLIGHT] = now + 20 + random_below(100);
    if (flight_in > flight_out
        && flight_done[(flight_in-1)%FLIGHT] >= flight_done[flight_in%FLIGHT]) begin
      flight_done[flight_in%FLIGHT] = flight_done[(flight_in-1)%FLIGHT] + 1;
    end
    flight_in++;
    ready_drop = 2;
    ready_wait = random_below(8);
  endtask

  task automatic run_pool_engine();
    pool_done = 1'b0;
    pool_release_valid = '0;
    pool_resolve = '0;
    if (flight_out < flight_in && flight_done[flight_out%FLIGHT] <= now) begin
      bs_point_t point;
      point = flight_point[flight_out%FLIGHT];
      pool_done = 1'b1;
      pool_done_stream = point.stream;
      pool_done_scale = point.scale;
      in_flight--;
      claim_count[point.stream][point.scale]--;
      emit_point[emit_in%FLIGHT] = point;
      emit_in++;
      release_due[flight_slot[flight_out%FLIGHT]] = now + 6 + random_below(10);
      flight_out++;
    end

    // Slots back, one a cycle
    for (int j = 0; j < SLOTS; j++) begin
      if (!pool_release_valid[0] && slot_busy[j] && release_due[j] >= 0
          && release_due[j] <= now) begin
        pool_release_valid[0] = 1'b1;
        pool_release_slot[0] = SLOT_W'(j);
        slot_busy[j] = 1'b0;
        release_due[j] = -1;
      end
    end

    // Ready falls after the cycle of the dispatch pulse and rises again later
    if (ready_drop > 0) begin
      ready_drop--;
      if (ready_drop == 0) pool_ready = 1'b0;
    end else if (!pool_ready) begin
      if (ready_wait > 0) ready_wait--;
      else pool_ready = 1'b1;
    end

    // Records, one a cycle
    if (emit_out < emit_in) begin
      bs_point_t point;
      point = emit_point[emit_out%FLIGHT];
      pool_resolve.valid = 1'b1;
      pool_resolve.stream = point.stream;
      pool_resolve.frame = point.frame;
      pool_resolve.epoch = point.epoch;
      pool_resolve.reason = RSN_EMITTED;
      open_points[point.stream][point.frame]--;
      emit_out++;
      pool_emitted++;
    end
  endtask

  // A point of stream k at a random scale, for stream 0 mostly scale 2, with 0 to 8 rows
  // left. One in five points of stream 0 has a single row left, which is too little
  // time at scales 0 and 1 with the line period of its bank 0.
  task automatic add_pool_point(input int k);
    int        s;
    int        n;
    int        rows;
    bit        dead;
    bs_cfg_t   active;
    bs_point_t point;
    s = (k == 0 && random_below(10) < 6) ? 2 : random_below(NUM_SCALES);
    n = queue_length[k][s];
    if (n == MAX_POINTS) return;
    if (random_below(25) == 0) rows = 0;
    else if (k == 0 && random_below(5) == 0) rows = 1;
    else rows = 1 + random_below(8);
    point = make_point(k, s, pool_epoch[k], pool_frame[k], rows, serial);
    active = bank(k, pool_epoch[k] % 2);
    dead = point_time_left(k, s, point) < (active.upright ? T_UPRIGHT : T_ORI);
    queue_point[k][s][n] = point;
    queue_kind[k][s][n] = dead ? DEAD : LIVE;
    queue_length[k][s]++;
    serial++;
    pool_added++;
    if (!dead) pool_live++;
    admit[k] = 1'b1;
    admit_frame[k*2+:2] = FTAG_W'(pool_frame[k]);
    admit_epoch[k*2+:2] = EPOCH_W'(pool_epoch[k]);
    open_points[k][pool_frame[k]]++;
  endtask

  // Stream 0 moves to epoch 2 with frame 3, and stream 1 starts frame 2. Points come in
  // bursts, stream 1 first, with a halt of 100 cycles, and both frames end once every
  // point is resolved.
  task automatic run_pool_traffic();
    int cycle;
    cycle = now - pool_start;
    admit = '0;
    sof = '0;
    eof = '0;
    if (cycle == 1) begin
      for (int k = 0; k < 2; k++) begin
        sof[k] = 1'b1;
        sof_frame[k*2+:2] = FTAG_W'(pool_frame[k]);
        sof_epoch[k*2+:2] = EPOCH_W'(pool_epoch[k]);
      end
    end
    if (cycle >= 40) begin
      for (int k = 0; k < 2; k++) begin
        if (cycle >= 40 + 150 * (1 - k) && pool_added < POOL_POINTS && cycle % 150 < 40
            && random_below(3) == 0) begin
          add_pool_point(k);
        end
      end
    end
    halt = cycle >= POOL_HALT && cycle < POOL_HALT + 100;
    if (!pool_eof_sent && pool_added == POOL_POINTS
        && pool_dispatches + pool_drops == pool_added && pool_emitted == pool_dispatches) begin
      pool_eof_sent = 1'b1;
      for (int k = 0; k < 2; k++) begin
        eof[k] = 1'b1;
        eof_frame[k*2+:2] = FTAG_W'(pool_frame[k]);
        eof_seen[k][pool_frame[k]] = 1'b1;
        frames_ended[k]++;
      end
    end
  endtask

  // Pops, dispatches and drops, sampled on the falling edge
  always @(negedge clk) begin
    now++;
    pulse_at[now%HISTORY] = -1;
    if (rst_n) begin
      cycles <= cycles + 1;
      if (!unknown_seen && unknown_outputs() != "") begin
        fail({"unknown in traffic:", unknown_outputs()});
        unknown_seen = 1'b1;
      end

      // Queue side: the head leaves one cycle after its pop, the next one 2 cycles later
      for (int k = 0; k < 2; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (head_popped[k][s]) begin
            head_popped[k][s] = 1'b0;
            queue_head[k][s]++;
            show_head(k, s, 1'b0);
            refill_wait[k][s] = 2;
          end else if (!head_valid[k*NUM_SCALES+s] && queue_head[k][s] < queue_length[k][s]) begin
            if (refill_wait[k][s] > 0) refill_wait[k][s]--;
            else show_head(k, s, 1'b1);
          end
        end
      end

      if (pool_phase) begin
        apply_floor();
        if (now - pool_start >= 4) check_predictions();
      end

      if (disp_valid === 1'b1) begin
        int expected_stream;
        int expected_scale;
        int pick;
        bit found;

        // Reference decision: credit floors, then the smallest virtual time
        expected_stream = -1;
        for (int k = 0; k < 2 && !pool_phase; k++) begin
          logic [23:0] floor_time;
          floor_time = sys_time - 24'(8 * increment(k));
          if (vt_less(vtime[k], floor_time)) vtime[k] = floor_time;
        end
        for (int k = 0; k < 2 && !pool_phase; k++) begin
          pick = stream_pick(k);
          if (pick >= 0) begin
            if (expected_stream < 0 || vt_less(vtime[k], vtime[expected_stream])
                || (vtime[k] == vtime[expected_stream]
                    && last_served[k] < last_served[expected_stream])) begin
              expected_stream = k;
              expected_scale = pick;
            end
          end
        end

        found = 1'b0;
        for (int k = 0; k < 2; k++) begin
          for (int s = 0; s < NUM_SCALES; s++) begin
            bs_point_t point;
            bs_cfg_t   active;
            point = current_head(k, s);
            active = bank(k, int'(point.epoch[0]));
            if (pop[k*NUM_SCALES+s] === 1'b1 && head_valid[k*NUM_SCALES+s] && disp_point === point) begin
              found = 1'b1;
              if (!pool_phase && (expected_stream != k || expected_scale != s)) begin
                fail($sformatf("dispatch of stream %0d scale %0d, expected stream %0d scale %0d",
                               k, s, expected_stream, expected_scale));
              end
              if (disp_upright !== active.upright) begin
                fail($sformatf("dispatch upright %b", disp_upright));
              end
            end
          end
        end
        if (!found) fail($sformatf("dispatch of %h without the pop of that head", disp_point));
        pulse_at[now%HISTORY] = 0;
        if (pool_phase) begin
          pool_dispatch();
        end else if (expected_stream >= 0) begin
          int slot;
          slot = 0;
          while (slot_busy[slot]) slot++;
          if (disp_slot !== SLOT_W'(slot)) begin
            fail($sformatf("dispatch into slot %0d, expected %0d", disp_slot, slot));
          end
          slot_busy[disp_slot] = 1'b1;
          if (vt_less(sys_time, vtime[expected_stream])) sys_time = vtime[expected_stream];
          vtime[expected_stream] = vtime[expected_stream] + 24'(increment(expected_stream));
          last_served[expected_stream] = dispatches;
        end
        if (claim_valid[disp_point.stream*NUM_SCALES+disp_point.scale] !== 1'b1
            || claim_owner[(disp_point.stream*NUM_SCALES+disp_point.scale)*ENGINE_W+:ENGINE_W] !== '0) begin
          fail("no claim of engine 0 with the dispatch");
        end
        dispatches++;
        if (!pool_phase) begin
          engine_point = disp_point;
          engine_slot = int'(disp_slot);
          engine_busy <= 1;
          done_countdown <= ENGINE_LATENCY;
        end
      end

      // Every pop is the dispatch above or one drop on resolve
      for (int k = 0; k < 2; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (pop[k*NUM_SCALES+s] === 1'b1) begin
            if (!head_valid[k*NUM_SCALES+s] || head_popped[k][s]) begin
              fail($sformatf("pop of stream %0d scale %0d without a head", k, s));
            end else if (!(disp_valid === 1'b1 && disp_point === current_head(k, s))) begin
              bs_point_t point;
              bs_reason_e reason;
              point = current_head(k, s);
              case (current_kind(k, s))
                STALE: reason = RSN_STALE;
                DEAD: reason = ring_full[k] ? RSN_RING_FULL : RSN_DEADLINE;
                default: reason = RSN_EMITTED;
              endcase
              if (resolve[k].valid !== 1'b1 || resolve[k].reason !== reason
                  || resolve[k].frame !== point.frame || resolve[k].epoch !== point.epoch
                  || resolve[k].stream !== STREAM_W'(k)) begin
                fail($sformatf("drop of stream %0d scale %0d: resolve %h, expected reason %0d",
                               k, s, resolve[k], reason));
              end
              if (pool_phase) pool_drops++;
              else if (current_kind(k, s) == STALE) drops[2]++;
              else if (reason == RSN_RING_FULL) drops[1]++;
              else drops[0]++;
              open_points[k][point.frame]--;
            end
            pop_cycle[k][s][queue_head[k][s]] = now;
            head_popped[k][s] = 1'b1;
          end
        end
        if (resolve[k].valid === 1'b1 && pop[k*NUM_SCALES+:NUM_SCALES] === '0) begin
          fail($sformatf("resolve on stream %0d without a pop", k));
        end
        if (frame_done[k] === 1'b1) begin
          bit matched;
          matched = 1'b0;
          for (int f = 0; f < 4; f++) begin
            if (!matched && eof_seen[k][f] && open_points[k][f] == 0) begin
              eof_seen[k][f] = 1'b0;
              matched = 1'b1;
            end
          end
          if (!matched) fail($sformatf("frame done on stream %0d with points open", k));
          frames_done[k]++;
        end
      end
      if (disp_valid === 1'b1 && halt_at[(now-1)%HISTORY]) fail("dispatch while halted");

      // Claim table in every cycle of the pool phase
      for (int k = 0; k < 2 && pool_phase; k++) begin
        for (int s = 0; s < NUM_SCALES; s++) begin
          if (claim_valid[k*NUM_SCALES+s] !== (claim_count[k][s] != 0)
              || (claim_count[k][s] != 0
                  && claim_owner[(k*NUM_SCALES+s)*ENGINE_W+:ENGINE_W] !== '0)) begin
            fail($sformatf("claim of stream %0d scale %0d: %b, owner %0d, expected %0d points",
                           k, s, claim_valid[k*NUM_SCALES+s],
                           claim_owner[(k*NUM_SCALES+s)*ENGINE_W+:ENGINE_W], claim_count[k][s]));
          end
        end
      end
      if (pool_phase) begin
        for (int k = 0; k < 2; k++) begin
          if (out_epoch[k] !== EPOCH_W'(model_epoch[k])) begin
            if (out_epoch[k] === EPOCH_W'(pool_epoch[k]) && now - pool_start < 20) begin
              model_epoch[k] = pool_epoch[k];
            end else begin
              fail($sformatf("output epoch %0d of stream %0d, expected %0d", out_epoch[k], k,
                             model_epoch[k]));
            end
          end
        end
        snapshot();
        run_pool_engine();
        run_pool_traffic();
      end
    end
    if (!(rst_n && pool_phase)) snapshot();
  end

  function automatic bs_cfg_t make_bank(input int weight, input bit upright);
    bs_cfg_t bank = '0;
    bank.enable = 1'b1;
    bank.upright = upright;
    bank.width = POS_W'(640);
    bank.height = POS_W'(480);
    bank.line_period = LINE_PERIOD_W'(LINE_PERIOD);
    bank.weight = WEIGHT_W'(weight);
    bank.ring_records = RING_IDX_W'(64);
    return bank;
  endfunction

  task automatic wait_dispatches(input int count, input int limit);
    int start;
    start = cycles;
    while (dispatches < count && cycles - start < limit) next_cycle();
    if (dispatches < count) fail($sformatf("%0d dispatches, expected %0d", dispatches, count));
  endtask

  initial begin
    rst_n = 1'b0;
    halt = 1'b0;
    head_valid = '0;
    heads_0 = '0;
    heads_1 = '0;
    admit = '0;
    admit_frame = '0;
    admit_epoch = '0;
    eof = '0;
    eof_frame = '0;
    sof = '0;
    sof_frame = '0;
    sof_epoch = '0;
    eng_ready = 1'b0;
    haar_done = 1'b0;
    haar_stream = '0;
    haar_scale = '0;
    release_valid = '0;
    release_slot = '0;
    ring_fill = '0;
    wr_resolve = '0;
    cfg = '0;
    for (int k = 0; k < 2; k++) begin
      model_epoch[k] = 0;
      ring_full[k] = 1'b0;
      vtime[k] = '0;
      last_served[k] = -2 + k;
      frames_done[k] = 0;
      frames_ended[k] = 0;
      for (int f = 0; f < 4; f++) begin
        open_points[k][f] = 0;
        eof_seen[k][f] = 1'b0;
      end
      for (int s = 0; s < NUM_SCALES; s++) begin
        queue_length[k][s] = 0;
        queue_head[k][s] = 0;
        head_popped[k][s] = 1'b0;
        refill_wait[k][s] = 0;
        claim_count[k][s] = 0;
        for (int n = 0; n < MAX_POINTS; n++) pop_cycle[k][s][n] = -1;
      end
    end
    sys_time = '0;
    for (int i = 0; i < 3; i++) drops[i] = 0;
    for (int i = 0; i < 4; i++) slot_busy[i] = 1'b0;
    for (int i = 0; i < SLOTS; i++) release_due[i] = -1;
    for (int e = 0; e < NUM_ENGINES; e++) alive[e] = 1'b1;
    pool_ready = 1'b0;
    pool_done = 1'b0;
    pool_done_stream = '0;
    pool_done_scale = '0;
    pool_release_valid = '0;
    pool_release_slot = '0;
    pool_resolve = '0;

    // Stream 0 oriented at weight 1, stream 1 upright at weight 3. Bank 1 of stream 0 is
    // upright at weight 2.
    cfg[0][0] = make_bank(1, 1'b0);
    cfg[0][1] = make_bank(2, 1'b1);
    cfg[1][0] = make_bank(3, 1'b1);
    cfg[1][1] = make_bank(3, 1'b1);

    // Reset from X
    repeat (10) next_cycle();
    if (pop !== '0 || disp_valid !== 1'b0 || resolve[0].valid !== 1'b0
        || resolve[1].valid !== 1'b0) begin
      fail("pop, dispatch or resolve in reset");
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20; cycle++) begin
      next_cycle();
      if (unknown_outputs() != "") begin
        fail($sformatf("unknown %0d cycles after reset:%s", cycle, unknown_outputs()));
      end
    end
    if (idle !== 1'b1 || out_epoch !== '0 || claim_valid !== '0) begin
      fail("not idle, epoch 0 and unclaimed after reset");
    end

    // Fair share: 12 live points per stream, frame 1 at epoch 0, spread over the scales
    // with deadlines that make every scale the earliest at some point
    send_sof(0, 1, 0);
    send_sof(1, 1, 0);
    for (int n = 0; n < 12; n++) begin
      add_point(0, n % 4, LIVE, 0, 1, 2 + (n * 5) % 7);
      add_point(1, (n + 2) % 4, LIVE, 0, 1, 1 + (n * 3) % 8);
    end
    repeat (SETTLE) next_cycle();
    engine_enable = 1'b1;
    wait_dispatches(24, 24 * 80);
    if (vtime[0] == '0 || vtime[1] == '0) fail("a stream was never served");

    // Drops: a dead head of stream 0 goes for lack of time. Stream 1's ring is full, so
    // its dead head goes as ring full and its live head waits until the ring drains.
    ring_fill[1] = 17'd64;
    ring_full[1] = 1'b1;
    repeat (4) next_cycle();
    add_point(0, 2, DEAD, 0, 1, 0);
    add_point(0, 0, LIVE, 0, 1, 3);
    add_point(1, 3, DEAD, 0, 1, 0);
    add_point(1, 1, LIVE, 0, 1, 4);
    wait_dispatches(25, 200);
    repeat (100) next_cycle();
    if (dispatches != 25) fail("dispatch with the ring full");
    ring_fill[1] = '0;
    ring_full[1] = 1'b0;
    wait_dispatches(26, 200);
    repeat (60) next_cycle();
    send_eof(0, 1);
    send_eof(1, 1);
    repeat (10) next_cycle();

    // New epoch on stream 0: the start of frame 2 at epoch 1 makes a frame 0 head stale,
    // and the output epoch moves because epoch 0 has no point left
    send_sof(0, 2, 1);
    model_epoch[0] = 1;
    repeat (4) next_cycle();
    add_point(0, 1, STALE, 1, 0, 5);
    add_point(0, 0, LIVE, 1, 2, 2);
    add_point(0, 3, LIVE, 1, 2, 1);
    repeat (10) next_cycle();
    if (out_epoch[0] !== 2'd1 || out_epoch[1] !== 2'd0) begin
      fail($sformatf("output epochs %0d and %0d, expected 1 and 0", out_epoch[0], out_epoch[1]));
    end
    wait_dispatches(28, 300);
    repeat (60) next_cycle();
    send_eof(0, 2);
    repeat (20) next_cycle();

    // Pool traffic after a reset, which clears the slots still held, the virtual times and
    // the service order, so that equal weights give ties. Bank 0 of stream 0 becomes
    // oriented at weight 3 with 320-pixel rows and a line period of 500, so stream 0 has
    // banks that differ.
    if (idle !== 1'b1 || claim_valid !== '0) fail("not idle and unclaimed before the pool");

    pool_bank = make_bank(3, 1'b0);
    pool_bank.width = POS_W'(320);
    pool_bank.line_period = LINE_PERIOD_W'(POOL_LINE_PERIOD);
    cfg[0][0] = pool_bank;
    pool_frame[0] = 3;
    pool_epoch[0] = 2;
    pool_frame[1] = 2;
    pool_epoch[1] = 0;
    rst_n = 1'b0;
    pool_phase = 1'b1;
    held_slot.delete();
    sys_time = '0;
    for (int k = 0; k < 2; k++) begin
      vtime[k] = '0;
      last_served[k] = -2 + k;
      model_epoch[k] = 0;
    end
    for (int i = 0; i < SLOTS; i++) slot_busy[i] = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) alive[e] = 1'b1;
    alive_count = NUM_ENGINES;
    repeat (10) next_cycle();
    if (pop !== '0 || disp_valid !== 1'b0 || resolve[0].valid !== 1'b0
        || resolve[1].valid !== 1'b0) begin
      fail("pop, dispatch or resolve in the second reset");
    end
    rst_n = 1'b1;
    pool_start = now;
    next_cycle();
    if (idle !== 1'b1 || out_epoch !== '0 || claim_valid !== '0) begin
      fail("not idle, epoch 0 and unclaimed after the second reset");
    end
    repeat (30) next_cycle();
    if (model_epoch[0] != 2) fail("stream 0 did not move to epoch 2");
    while ((!pool_eof_sent || frames_done[0] != frames_ended[0]
            || frames_done[1] != frames_ended[1]) && now - pool_start < 30000) begin
      next_cycle();
    end
    repeat (20) next_cycle();

    if (unknown_outputs() != "") begin
      fail({"unknown at the end:", unknown_outputs()});
    end
    for (int k = 0; k < 2; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (queue_head[k][s] != queue_length[k][s]) begin
          fail($sformatf("stream %0d scale %0d: %0d of %0d points popped", k, s,
                         queue_head[k][s], queue_length[k][s]));
        end
      end
      if (frames_done[k] != frames_ended[k]) begin
        fail($sformatf("stream %0d: %0d frames done of %0d ended", k, frames_done[k],
                       frames_ended[k]));
      end
    end
    if (drops[0] != 1 || drops[1] != 1 || drops[2] != 1) begin
      fail($sformatf("drops: %0d deadline, %0d ring full, %0d stale, expected one each",
                     drops[0], drops[1], drops[2]));
    end
    if (idle !== 1'b1 || claim_valid !== '0) fail("not idle and unclaimed at the end");
    if (pool_dispatches != pool_live || pool_drops != pool_added - pool_live) begin
      fail($sformatf("pool: %0d dispatches and %0d drops of %0d points, %0d of them live",
                     pool_dispatches, pool_drops, pool_added, pool_live));
    end
    if (prediction_failed) fail("the dispatch rule does not predict the pool traffic");

    $display("%0d dispatches, %0d drops, %0d cycles", dispatches,
             drops[0] + drops[1] + drops[2] + pool_drops, cycles);
    $display("pool: %0d points, %0d dispatches (%0d with a point in flight, %0d contested, %0d %s",
             pool_added, pool_dispatches, second_points, contested_decisions, tied_decisions,
             "of them at equal virtual times)");
    $display("pool: %0d drops, every output predicted in %0d cycles", pool_drops,
             predicted_cycles);
    if (errors == 0) begin
      $display("PASS tb_sched_gate");
    end else begin
      $display("FAIL tb_sched_gate: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL tb_sched_gate: time-out");
    $finish;
  end

endmodule
