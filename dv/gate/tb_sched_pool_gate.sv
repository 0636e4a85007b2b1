// Dispatch unit with two streams on three engines, predicted cycle by cycle from the dispatch rule
`timescale 1ns / 1ps
module tb_sched_pool_gate;
  import bs_pkg::*;

  localparam int NUM_STREAMS = 2;
  localparam int NUM_ENGINES = 3;
  localparam int POINT_W = $bits(bs_point_t);
  localparam int HEADS_W = NUM_SCALES * POINT_W;
  localparam int MAX_POINTS = 128;
  localparam int NEWEST_ROW = 60;
  localparam int CREDIT_POINTS = 8;
  localparam int EVAL_LAT = 8;
  localparam int T_ORI = 1576;
  localparam int T_UPRIGHT = 1256;
  localparam int FLIGHT = 64;
  localparam int SLOTS = 4;
  localparam int FRAME_POINTS = 60;
  localparam int BLANKING = 6;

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
      .match_busy              ('0),
      .resolve                 (resolve),
      .out_epoch               (out_epoch),
      .frame_done              (frame_done),
      .frame_done_tag          (),
      .idle                    (idle)
  );

  int errors = 0;
  bit unknown_seen = 1'b0;
  int now = 0;
  int cycle = 0;
  int reset_end = -1;

  task automatic fail(input string what);
    if (errors < 30) $display("ERROR cycle %0d: %s", now, what);
    errors++;
  endtask

  // A wrong prediction ends the run, because the reference state no longer follows the unit
  bit stopped = 1'b0;

  task automatic mismatch(input string expected, input string seen);
    if (stopped) return;
    stopped = 1'b1;
    $display("ERROR cycle %0d (%0d after reset): expected %s", now, now - reset_end, expected);
    $display("  seen %s", seen);
    $display("FAIL tb_sched_pool_gate: first mismatch at cycle %0d", now);
    $finish;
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

  // Configuration banks: bank 0 runs frame 1 and bank 1 frame 2
  int bank_weight      [NUM_STREAMS][2];
  int bank_line_period [NUM_STREAMS][2];
  bit bank_upright     [NUM_STREAMS][2];

  function automatic bs_cfg_t make_bank(input int k, input int b);
    bs_cfg_t bank = '0;
    bank.enable = 1'b1;
    bank.upright = bank_upright[k][b];
    bank.width = POS_W'(640);
    bank.height = POS_W'(480);
    bank.line_period = LINE_PERIOD_W'(bank_line_period[k][b]);
    bank.weight = WEIGHT_W'(bank_weight[k][b]);
    bank.ring_records = RING_IDX_W'(1024);
    return bank;
  endfunction

  // Time left of a head. The watermarks stay fixed with no age, and every frame end lies
  // beyond the reach of every head, so no fast rows are counted and T = rows * P.
  function automatic int line_period_of(input int k, input int b);
    if (!cfg[k][b].enable && cfg[k][1-b].enable) return int'(cfg[k][1-b].line_period);
    return int'(cfg[k][b].line_period);
  endfunction

  function automatic int time_left(input int k, input int s, input int rows);
    int shorter;
    shorter = line_period_of(k, 0);
    if (line_period_of(k, 1) < shorter) shorter = line_period_of(k, 1);
    return (rows > 255 ? 255 : rows) * (s + 2) * shorter;
  endfunction

  // Queues as bs_adm would present them
  bs_point_t queue_point  [NUM_STREAMS][NUM_SCALES][MAX_POINTS];
  kind_e     queue_kind   [NUM_STREAMS][NUM_SCALES][MAX_POINTS];
  int        queue_time   [NUM_STREAMS][NUM_SCALES][MAX_POINTS];
  int        show_cycle   [NUM_STREAMS][NUM_SCALES][MAX_POINTS];
  int        pop_cycle    [NUM_STREAMS][NUM_SCALES][MAX_POINTS];
  int        queue_length [NUM_STREAMS][NUM_SCALES];
  int        queue_head   [NUM_STREAMS][NUM_SCALES];
  bit        shown        [NUM_STREAMS][NUM_SCALES];
  bit        popped       [NUM_STREAMS][NUM_SCALES];
  int        refill_wait  [NUM_STREAMS][NUM_SCALES];
  int        stream_added [NUM_STREAMS];
  int        serial = 0;
  int        added = 0;
  int        total_live = 0;
  int        short_dead = 0;

  function automatic bs_point_t make_point(input int k, input int s, input int rows,
                                           input int epoch);
    bs_point_t point;
    int        top;
    point = '0;
    top = NEWEST_ROW + rows - (HAAR_ROWS - 1);
    point.stream = STREAM_W'(k);
    point.scale = SCALE_W'(s);
    point.epoch = EPOCH_W'(epoch);
    point.frame = FTAG_W'(1 + epoch);
    point.frame_num = FRAME_NUM_W'(101 + epoch);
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

  function automatic bs_point_t current_head(input int k, input int s);
    return queue_point[k][s][queue_head[k][s]];
  endfunction

  // Claims, slots and points in flight, kept from the dispatches and engine events
  int claim_count  [NUM_STREAMS][NUM_SCALES];
  int claim_engine [NUM_STREAMS][NUM_SCALES];
  bit slot_busy    [NUM_ENGINES][SLOTS];
  int in_flight    [NUM_ENGINES];

  // Output epoch from the ledger of frame 1, and the weight it selects
  int epoch_model    [NUM_STREAMS];
  int epoch_due      [NUM_STREAMS];
  int sof_cycle      [NUM_STREAMS];
  int boundary_cycle [NUM_STREAMS];
  int unresolved     [NUM_STREAMS];

  // What the unit could see in each of the last HISTORY cycles. The registered view of a
  // cycle holds every dispatch up to that cycle's pulse and the engine events before it.
  localparam int HISTORY = 16;
  int shown_at  [HISTORY][NUM_STREAMS][NUM_SCALES];
  bit ready_at  [HISTORY][NUM_ENGINES];
  bit halt_at   [HISTORY];
  int pulse_at  [HISTORY];
  int claims_at [HISTORY][NUM_STREAMS][NUM_SCALES];
  int owner_at  [HISTORY][NUM_STREAMS][NUM_SCALES];
  int flight_at [HISTORY][NUM_ENGINES];
  bit busy_at   [HISTORY][NUM_ENGINES][SLOTS];
  int epoch_at  [HISTORY][NUM_STREAMS];
  int weight_at [HISTORY][NUM_STREAMS];

  task automatic snapshot();
    int i;
    i = now % HISTORY;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        claims_at[i][k][s] = claim_count[k][s];
        owner_at[i][k][s] = claim_engine[k][s];
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      flight_at[i][e] = in_flight[e];
      for (int j = 0; j < SLOTS; j++) busy_at[i][e][j] = slot_busy[e][j];
    end
  endtask

  task automatic record_inputs();
    int i;
    i = now % HISTORY;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) shown_at[i][k][s] = shown[k][s] ? queue_head[k][s] : -1;
    end
    halt_at[i] = halt;
    for (int e = 0; e < NUM_ENGINES; e++) ready_at[i][e] = eng_ready[e];
  endtask

  task automatic update_epochs();
    int i;
    i = now % HISTORY;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (epoch_due[k] >= 0 && now >= epoch_due[k]) epoch_model[k] = 1;
      epoch_at[i][k] = epoch_model[k];
      weight_at[i][k] = bank_weight[k][epoch_model[k]] == 0 ? 1 : bank_weight[k][epoch_model[k]];
    end
  endtask

  // Dispatch rule: flags used from EVAL_LAT cycles after a head is first shown, the pointer
  // at engine 0 in the first cycle out of reset, ready and halt read in the cycle of each
  // stage, engine events counted from the cycle after them, and the engine open in both
  // stages
  function automatic bit flags_valid(input int k, input int s, input int c);
    int n;
    n = shown_at[c % HISTORY][k][s];
    if (n < 0) return 1'b0;
    if (c < show_cycle[k][s][n] + EVAL_LAT) return 1'b0;
    return pop_cycle[k][s][n] < 0 || pop_cycle[k][s][n] > c;
  endfunction

  function automatic bit claim_open(input int k, input int s, input int e, input int c);
    return claims_at[c % HISTORY][k][s] == 0 || owner_at[c % HISTORY][k][s] == e;
  endfunction

  // Lowest free record slot of engine e in cycle c, or -1
  function automatic int free_slot(input int e, input int c);
    for (int j = 0; j < SLOTS; j++) begin
      if (!busy_at[c % HISTORY][e][j]) return j;
    end
    return -1;
  endfunction

  function automatic bit engine_open(input int e, input int c);
    return ready_at[c % HISTORY][e] && !halt_at[c % HISTORY] && flight_at[c % HISTORY][e] < 2
        && free_slot(e, c) >= 0 && pulse_at[(c - 1) % HISTORY] != e;
  endfunction

  // First stage: the eligible head of stream k with the least time left, lowest scale on a tie
  function automatic int stage_one(input int k, input int e, input int c);
    int best;
    int best_time;
    best = -1;
    best_time = 0;
    for (int s = 0; s < NUM_SCALES; s++) begin
      int        n;
      bs_point_t point;
      n = shown_at[c % HISTORY][k][s];
      if (n >= 0) point = queue_point[k][s][n];
      if (flags_valid(k, s, c) && queue_kind[k][s][n] == LIVE
          && int'(point.epoch) == epoch_at[c % HISTORY][k] && claim_open(k, s, e, c)) begin
        if (best < 0 || queue_time[k][s][n] < best_time) begin
          best = s;
          best_time = queue_time[k][s][n];
        end
      end
    end
    return best;
  endfunction

  // Fair share reference: virtual times, system time and service order
  logic [23:0] vtime       [NUM_STREAMS];
  logic [23:0] sys_time;
  int          last_served [NUM_STREAMS];
  int          dispatches = 0;
  int          drops = 0;
  int          contests = 0;
  int          ties = 0;

  function automatic int increment(input int k, input int c);
    return 65536 / weight_at[c % HISTORY][k];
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

  // Floors of this cycle, from the system time and the weights of the cycle before
  task automatic apply_floor();
    for (int j = 0; j < NUM_STREAMS; j++) begin
      logic [23:0] floor_time;
      floor_time = sys_time - 24'(CREDIT_POINTS * increment(j, now - 2));
      if (vt_less(vtime[j], floor_time)) vtime[j] = floor_time;
    end
  endtask

  // Outputs of cycle t: the dispatch decided in t - 1 from the first stage in t - 2, and
  // the drop each stream decided in t - 1
  task automatic predict(input int t, output int engine, output int stream, output int scale,
                         output int slot, output logic [NUM_STREAMS*NUM_SCALES-1:0] drop_pops);
    int pick [NUM_STREAMS];
    int e;
    engine = -1;
    stream = -1;
    scale = -1;
    slot = -1;
    drop_pops = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (t - 1 >= reset_end && drop_pops[k*NUM_SCALES+:NUM_SCALES] == '0 && flags_valid(k, s, t - 1)
            && queue_kind[k][s][shown_at[(t - 1) % HISTORY][k][s]] == DEAD) begin
          drop_pops[k*NUM_SCALES+s] = 1'b1;
        end
      end
    end

    if (t - 2 < reset_end) return;
    if (pulse_at[(t - 1) % HISTORY] >= 0 || pulse_at[(t - 2) % HISTORY] >= 0) return;
    e = (t - 2 - reset_end) % NUM_ENGINES;
    if (!engine_open(e, t - 2) || !engine_open(e, t - 1)) return;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      pick[k] = stage_one(k, e, t - 2);
      if (pick[k] >= 0 && (stream < 0 || stream_wins(k, stream))) stream = k;
    end
    if (stream < 0) return;
    if (pick[0] >= 0 && pick[1] >= 0) begin
      contests++;
      if (vtime[0] == vtime[1]) ties++;
    end
    engine = e;
    scale = pick[stream];
    slot = free_slot(e, t - 1);
  endtask

  function automatic string describe_outputs(input int engine, input int stream, input int scale,
                                             input int slot, input bit upright,
                                             input logic [NUM_STREAMS*NUM_SCALES-1:0] pops,
                                             input logic [NUM_STREAMS-1:0] drops_seen);
    string text;
    if (engine < 0) text = "no dispatch";
    else text = $sformatf("engine %0d gets stream %0d scale %0d slot %0d upright %0d", engine, stream,
                          scale, slot, upright);
    return {text, $sformatf(", pop %b, resolve valid %b", pops, drops_seen)};
  endfunction

  // Compare this cycle's dispatch, pops and drops with the prediction
  task automatic check_predictions();
    int                                engine;
    int                                stream;
    int                                scale;
    int                                slot;
    bit                                upright;
    logic [NUM_STREAMS*NUM_SCALES-1:0] drop_pops;
    logic [NUM_STREAMS*NUM_SCALES-1:0] pops;
    logic [NUM_STREAMS-1:0]            drop_streams;
    logic [NUM_STREAMS-1:0]            drops_seen;
    int                                seen_engine;
    bit                                match;
    if (stopped) return;
    predict(now, engine, stream, scale, slot, drop_pops);
    pops = drop_pops;
    upright = 1'b0;
    match = 1'b1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (disp_valid[e] !== (engine == e)) match = 1'b0;
    end
    if (engine >= 0) begin
      bs_point_t point;
      point = queue_point[stream][scale][shown_at[(now-2)%HISTORY][stream][scale]];
      pops[stream*NUM_SCALES+scale] = 1'b1;
      upright = cfg[stream][point.epoch[0]].upright;
      if (disp_point[engine] !== point || disp_slot[engine] !== SLOT_W'(slot)
          || disp_upright[engine] !== upright) begin
        match = 1'b0;
      end
    end
    for (int k = 0; k < NUM_STREAMS; k++) begin
      drop_streams[k] = drop_pops[k*NUM_SCALES+:NUM_SCALES] != '0;
      drops_seen[k] = resolve[k].valid;
    end
    if (drops_seen !== drop_streams || pop !== pops) match = 1'b0;
    if (!match) begin
      bs_point_t point;
      seen_engine = -1;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        if (disp_valid[e] === 1'b1) seen_engine = e;
      end
      if (seen_engine >= 0) point = disp_point[seen_engine];
      else point = '0;
      mismatch(describe_outputs(engine, stream, scale, slot, upright, pops, drop_streams),
               describe_outputs(seen_engine, int'(point.stream), int'(point.scale),
                                seen_engine >= 0 ? int'(disp_slot[seen_engine]) : -1,
                                seen_engine >= 0 ? disp_upright[seen_engine] : 1'b0, pop, drops_seen));
    end

    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (out_epoch[k] !== EPOCH_W'(epoch_model[k])) begin
        mismatch($sformatf("out_epoch[%0d] %0d", k, epoch_model[k]),
                 $sformatf("out_epoch[%0d] %0d", k, out_epoch[k]));
      end
    end
  endtask

  task automatic apply_dispatch(input int e);
    bs_point_t point;
    int        k;
    int        s;
    point = disp_point[e];
    k = int'(point.stream);
    s = int'(point.scale);
    if (vt_less(sys_time, vtime[k])) sys_time = vtime[k];
    vtime[k] = vtime[k] + 24'(increment(k, now - 1));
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
  int        release_due  [NUM_ENGINES][SLOTS];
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
      if (flight_out[e] < flight_in[e] && flight_done[e][flight_out[e]%FLIGHT] <= cycle) begin
        bs_point_t point;
        int        k;
        int        s;
        point = flight_point[e][flight_out[e]%FLIGHT];
        k = int'(point.stream);
        s = int'(point.scale);
        haar_done[e] = 1'b1;
        haar_stream[e] = point.stream;
        haar_scale[e] = point.scale;
        in_flight[e]--;
        claim_count[k][s]--;
        emit_point[emit_in%256] = point;
        emit_in++;
        release_due[e][flight_slot[e][flight_out[e]%FLIGHT]] = cycle + 6 + random_below(10);
        flight_out[e]++;
      end

      // Slots back, one a cycle
      for (int i = 0; i < SLOTS; i++) begin
        if (!release_valid[e] && slot_busy[e][i] && release_due[e][i] >= 0
            && release_due[e][i] <= cycle) begin
          release_valid[e] = 1'b1;
          release_slot[e] = SLOT_W'(i);
          slot_busy[e][i] = 1'b0;
          release_due[e][i] = -1;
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
      point = emit_point[emit_out%256];
      wr_resolve.valid = 1'b1;
      wr_resolve.stream = point.stream;
      wr_resolve.frame = point.frame;
      wr_resolve.epoch = point.epoch;
      wr_resolve.reason = RSN_EMITTED;
      if (point.epoch == '0) unresolved[point.stream]--;
      emit_out++;
      emitted++;
    end
  endtask

  task automatic show_head(input int k, input int s, input bit valid);
    head_valid[k*NUM_SCALES+s] = valid;
    heads[k][(NUM_SCALES-1-s)*POINT_W+:POINT_W] = valid ? current_head(k, s) : '0;
    shown[k][s] = valid;
    if (valid) show_cycle[k][s][queue_head[k][s]] = now;
  endtask

  // Queue side: a popped head leaves one cycle after its pop, the next one shows 2 cycles
  // later. A head of frame 2 is held back until its epoch is the output epoch, as bs_adm
  // may do, so that no head waits on the epoch flag.
  task automatic run_queues();
    bs_point_t head;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        head = current_head(k, s);
        if (popped[k][s]) begin
          popped[k][s] = 1'b0;
          queue_head[k][s]++;
          show_head(k, s, 1'b0);
          refill_wait[k][s] = 2;
        end else if (!shown[k][s] && queue_head[k][s] < queue_length[k][s]
                     && int'(head.epoch) == epoch_model[k]) begin
          if (refill_wait[k][s] > 0) refill_wait[k][s]--;
          else show_head(k, s, 1'b1);
        end
      end
    end
  endtask

  // A point of stream k at a random scale, skewed for stream 0 towards scale 2 so that
  // its claim keeps it off the other engines, with 1 to 6 rows left, or none. With a
  // row period under T_ORI (or T_UPRIGHT), one row left is dead too.
  task automatic add_point(input int k, input int epoch, input bit may_die);
    int s;
    int n;
    int rows;
    bit upright;
    if (k == 0) s = random_below(10) < 6 ? 2 : random_below(NUM_SCALES);
    else s = random_below(NUM_SCALES);
    n = queue_length[k][s];
    if (n == MAX_POINTS) return;
    rows = random_below(25) == 0 ? 0 : 1 + random_below(6);
    if (!may_die && rows < 2) rows = 2;
    upright = cfg[k][epoch].upright;
    queue_point[k][s][n] = make_point(k, s, rows, epoch);
    queue_time[k][s][n] = time_left(k, s, rows);
    queue_kind[k][s][n] = queue_time[k][s][n] < (upright ? T_UPRIGHT : T_ORI) ? DEAD : LIVE;
    pop_cycle[k][s][n] = -1;
    queue_length[k][s]++;
    serial++;
    added++;
    stream_added[k]++;
    if (queue_kind[k][s][n] == LIVE) total_live++;
    else if (rows > 0) short_dead++;
    if (epoch == 0) unresolved[k]++;
    admit[k] = 1'b1;
    admit_frame[k*FTAG_W+:FTAG_W] = FTAG_W'(1 + epoch);
    admit_epoch[k*EPOCH_W+:EPOCH_W] = EPOCH_W'(epoch);
  endtask

  // Pops, dispatches and drops, sampled on the falling edge before new inputs are driven
  task automatic check_outputs();
    int dispatched;
    if (!unknown_seen && unknown_outputs() != "") begin
      fail({"unknown in traffic:", unknown_outputs()});
      unknown_seen = 1'b1;
    end
    apply_floor();
    check_predictions();

    dispatched = 0;
    pulse_at[now%HISTORY] = -1;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (disp_valid[e] === 1'b1) begin
        dispatched++;
        pulse_at[now%HISTORY] = e;
        apply_dispatch(e);
        flight_point[e][flight_in[e]%FLIGHT] = disp_point[e];
        flight_slot[e][flight_in[e]%FLIGHT] = int'(disp_slot[e]);
        flight_done[e][flight_in[e]%FLIGHT] = cycle + 20 + random_below(100);
        if (flight_in[e] > flight_out[e]
            && flight_done[e][(flight_in[e]-1)%FLIGHT] >= flight_done[e][flight_in[e]%FLIGHT]) begin
          flight_done[e][flight_in[e]%FLIGHT] = flight_done[e][(flight_in[e]-1)%FLIGHT] + 1;
        end
        flight_in[e]++;
        ready_drop[e] = 2;
        ready_wait[e] = random_below(8);
      end
    end

    // Drops carry the reason and the point's frame and epoch
    for (int k = 0; k < NUM_STREAMS; k++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        if (pop[k*NUM_SCALES+s] === 1'b1) begin
          bs_point_t head;
          bit        by_dispatch;
          head = current_head(k, s);
          by_dispatch = 1'b0;
          for (int e = 0; e < NUM_ENGINES; e++) begin
            if (disp_valid[e] === 1'b1 && disp_point[e] === head) by_dispatch = 1'b1;
          end
          if (!by_dispatch) begin
            if (resolve[k].reason !== RSN_DEADLINE || resolve[k].stream !== STREAM_W'(k)
                || resolve[k].frame !== head.frame || resolve[k].epoch !== head.epoch) begin
              fail($sformatf("drop of stream %0d scale %0d: resolve %h", k, s, resolve[k]));
            end
            drops++;
            if (head.epoch == '0) unresolved[k]--;
          end
          pop_cycle[k][s][queue_head[k][s]] = now;
          popped[k][s] = 1'b1;
        end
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

  // Inputs change only in the falling-edge process below, so that both simulators see the
  // same sequence
  // The initial block acts 0.3 ns after the falling edge, so that end_cycle is set and the
  // counters are read once the process below has finished with that edge
  task automatic next_cycle();
    @(negedge clk);
    #0.3;
  endtask

  localparam int TRAFFIC_START = 22;
  localparam int RESET_CYCLES = 10;
  int ticks = 0;
  int end_cycle = -1;
  int frames_done [NUM_STREAMS];

  // Per-cycle stimulus: 60 points a stream and frame, arriving in bursts, a few of them
  // dead, and a halt of 100 cycles. Both streams start in the same cycle, so the first
  // decision is a tie of virtual times. Frame 2 of each stream starts when its frame 1 has
  // been admitted, under epoch 1 and bank 1, and its last points of frame 1 are live, so
  // that the output epoch moves on a record and not on a drop.
  always @(negedge clk) begin
    now++;
    update_epochs();
    if (rst_n) begin
      run_queues();
      check_outputs();
      snapshot();
      admit = '0;
      sof = '0;
      eof = {NUM_STREAMS{cycle == end_cycle}};
      eof_frame = {NUM_STREAMS{FTAG_W'(2)}};
      for (int k = 0; k < NUM_STREAMS; k++) begin
        if (frame_done[k] === 1'b1) frames_done[k]++;
      end
      run_engines();
      for (int k = 0; k < NUM_STREAMS; k++) begin
        bit burst;
        burst = cycle == TRAFFIC_START
            || (cycle > TRAFFIC_START && cycle % 150 < 40 && random_below(3) == 0);
        if (cycle == 0) begin
          sof[k] = 1'b1;
          sof_frame[k*FTAG_W+:FTAG_W] = FTAG_W'(1);
          sof_epoch[k*EPOCH_W+:EPOCH_W] = '0;
        end else if (boundary_cycle[k] < 0 && stream_added[k] == FRAME_POINTS) begin
          eof[k] = 1'b1;
          eof_frame[k*FTAG_W+:FTAG_W] = FTAG_W'(1);
          boundary_cycle[k] = cycle;
        end else if (boundary_cycle[k] >= 0 && cycle == boundary_cycle[k] + BLANKING) begin
          sof[k] = 1'b1;
          sof_frame[k*FTAG_W+:FTAG_W] = FTAG_W'(2);
          sof_epoch[k*EPOCH_W+:EPOCH_W] = EPOCH_W'(1);
          sof_cycle[k] = now;
        end else if (boundary_cycle[k] < 0 && burst) begin
          add_point(k, 0, stream_added[k] < FRAME_POINTS - 8);
        end else if (sof_cycle[k] >= 0 && stream_added[k] < 2 * FRAME_POINTS && burst) begin
          add_point(k, 1, 1'b1);
        end
      end
      halt = cycle >= 1200 && cycle < 1300;
      cycle++;
    end else begin
      pulse_at[now%HISTORY] = -1;
      snapshot();
    end

    // The ledger counts from the cycle after an admission or a resolution, and the
    // output epoch moves in the cycle after that
    for (int k = 0; k < NUM_STREAMS; k++) begin
      if (sof_cycle[k] >= 0 && unresolved[k] == 0 && epoch_due[k] < 0) epoch_due[k] = now + 2;
    end
    record_inputs();
    ticks++;
    rst_n = ticks >= RESET_CYCLES;
    if (rst_n && reset_end < 0) reset_end = now;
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
    sys_time = '0;
    for (int k = 0; k < NUM_STREAMS; k++) begin
      heads[k] = '0;
      vtime[k] = '0;
      last_served[k] = -2 + k;
      stream_added[k] = 0;
      frames_done[k] = 0;
      epoch_model[k] = 0;
      epoch_due[k] = -1;
      sof_cycle[k] = -1;
      boundary_cycle[k] = -1;
      unresolved[k] = 0;
      for (int s = 0; s < NUM_SCALES; s++) begin
        queue_length[k][s] = 0;
        queue_head[k][s] = 0;
        shown[k][s] = 1'b0;
        popped[k][s] = 1'b0;
        refill_wait[k][s] = 0;
        claim_count[k][s] = 0;
        claim_engine[k][s] = 0;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      haar_stream[e] = '0;
      haar_scale[e] = '0;
      in_flight[e] = 0;
      flight_in[e] = 0;
      flight_out[e] = 0;
      ready_wait[e] = 0;
      ready_drop[e] = 0;
      for (int i = 0; i < SLOTS; i++) begin
        slot_busy[e][i] = 1'b0;
        release_due[e][i] = -1;
      end
    end

    // Banks of frame 1 and frame 2. Weights 2 and 1 bring equal virtual times often, and
    // the swap in frame 2 makes the other stream the one served last before a tie. Bank 1
    // has the longer line period, so one row left at scale index 0 is dead in both frames
    // although it would live under bank 1 alone.
    bank_weight[0][0] = 2;
    bank_weight[0][1] = 1;
    bank_weight[1][0] = 1;
    bank_weight[1][1] = 2;
    bank_line_period[0][0] = 700;
    bank_line_period[0][1] = 1000;
    bank_line_period[1][0] = 600;
    bank_line_period[1][1] = 900;
    bank_upright[0][0] = 1'b0;
    bank_upright[0][1] = 1'b0;
    bank_upright[1][0] = 1'b1;
    bank_upright[1][1] = 1'b0;
    cfg[0][0] = make_bank(0, 0);
    cfg[0][1] = make_bank(0, 1);
    cfg[1][0] = make_bank(1, 0);
    cfg[1][1] = make_bank(1, 1);

    // Reset from X
    repeat (10) next_cycle();
    if (pop !== '0 || disp_valid !== '0 || resolve[0].valid !== 1'b0
        || resolve[1].valid !== 1'b0) begin
      fail("pop, dispatch or resolve in reset");
    end
    for (int i = 0; i < 20; i++) begin
      next_cycle();
      if (unknown_outputs() != "") begin
        fail($sformatf("unknown %0d cycles after reset:%s", i, unknown_outputs()));
      end
    end
    if (idle !== 1'b1 || out_epoch !== '0 || claim_valid !== '0) begin
      fail("not idle, epoch 0 and unclaimed after reset");
    end

    while (cycle < 12000 && (added < 4 * FRAME_POINTS || dispatches + drops < added || emitted < dispatches)) begin
      next_cycle();
    end
    repeat (40) next_cycle();
    end_cycle = cycle + 2;
    repeat (20) next_cycle();

    if (dispatches + drops != added) begin
      fail($sformatf("%0d dispatches and %0d drops of %0d points", dispatches, drops, added));
    end
    if (dispatches != total_live) fail($sformatf("%0d dispatches of %0d live points", dispatches, total_live));
    if (idle !== 1'b1 || claim_valid !== '0) fail("not idle and unclaimed at the end");
    if (frames_done[0] != 2 || frames_done[1] != 2) begin
      fail($sformatf("frames done: %0d and %0d, expected two each", frames_done[0], frames_done[1]));
    end
    if (epoch_model[0] != 1 || epoch_model[1] != 1) fail("epoch 1 not reached on both streams");
    if (unknown_outputs() != "") fail({"unknown at the end:", unknown_outputs()});

    $display("%0d dispatches, %0d drops (%0d with one row left), %0d contests, %0d ties, %0d cycles",
             dispatches, drops, short_dead, contests, ties, cycle);
    $display("epoch 1 from cycle %0d on stream 0 and %0d on stream 1", epoch_due[0] - reset_end,
             epoch_due[1] - reset_end);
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
