// Directed test of the synthesized dispatch unit in Icarus, streams 0 and 1 on engine 0.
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
  localparam int MAX_POINTS = 8;
  localparam int NEWEST_ROW = 60;
  localparam int LINE_PERIOD = 1000;
  localparam int ENGINE_LATENCY = 24;
  localparam int SETTLE = 16;
  localparam int T_ORI = 1576;
  localparam int T_UPRIGHT = 1256;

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
      .\disp[0].ready          (eng_ready),
      .\disp[0].sii_done       (haar_done),
      .\disp[0].sii_stream     (haar_stream),
      .\disp[0].sii_scale      (haar_scale),
      .\disp[0].haar_done      (haar_done),
      .\disp[0].haar_stream    (haar_stream),
      .\disp[0].haar_scale     (haar_scale),
      .\disp[0].busy           (1'b0),
      .\disp[0].abort_valid    (1'b0),
      .\disp[0].abort_slot     (2'd0),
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
  int cycles = 0;

  task automatic fail(input string what);
    $display("ERROR %0t: %s", $time, what);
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
    if (k == 0) heads_0[(NUM_SCALES-1-s)*POINT_W+:POINT_W] = point;
    else heads_1[(NUM_SCALES-1-s)*POINT_W+:POINT_W] = point;
  endtask

  // A point whose rows put its binding row 'rows' rows past the newest complete row, so
  // its time left is rows * s0 * LINE_PERIOD while no frame end is near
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
    @(negedge clk);
    admit[k] = 1'b0;
  endtask

  task automatic send_sof(input int k, input int frame, input int epoch);
    sof[k] = 1'b1;
    sof_frame[k*2+:2] = FTAG_W'(frame);
    sof_epoch[k*2+:2] = EPOCH_W'(epoch);
    @(negedge clk);
    sof[k] = 1'b0;
  endtask

  task automatic send_eof(input int k, input int frame);
    eof[k] = 1'b1;
    eof_frame[k*2+:2] = FTAG_W'(frame);
    eof_seen[k][frame] = 1'b1;
    frames_ended[k]++;
    @(negedge clk);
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
    bs_point_t point;
    int        binding;
    int        rows;
    bs_cfg_t   active;
    point = current_head(k, s);
    active = bank(k, int'(point.epoch[0]));
    binding = int'(point.desc_top) + HAAR_ROWS - 1;
    if (!active.upright && int'(point.ori_top) + SII_ROWS - 2 < binding) begin
      binding = int'(point.ori_top) + SII_ROWS - 2;
    end
    rows = binding - NEWEST_ROW;
    if (rows < 0) rows = 0;
    if (rows > 255) rows = 255;
    return rows * (s + 2) * LINE_PERIOD;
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
    if (rst_n) begin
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

  // Pops, dispatches and drops, sampled on the falling edge
  always @(negedge clk) begin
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

      if (disp_valid === 1'b1) begin
        int expected_stream;
        int expected_scale;
        int pick;
        bit found;

        // Reference decision: credit floors, then the smallest virtual time
        expected_stream = -1;
        for (int k = 0; k < 2; k++) begin
          logic [23:0] floor_time;
          floor_time = sys_time - 24'(8 * increment(k));
          if (vt_less(vtime[k], floor_time)) vtime[k] = floor_time;
        end
        for (int k = 0; k < 2; k++) begin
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
              if (expected_stream != k || expected_scale != s) begin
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
        if (expected_stream >= 0) begin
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
        engine_point = disp_point;
        engine_slot = int'(disp_slot);
        engine_busy <= 1;
        done_countdown <= ENGINE_LATENCY;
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
              if (current_kind(k, s) == STALE) drops[2]++;
              else if (reason == RSN_RING_FULL) drops[1]++;
              else drops[0]++;
              open_points[k][point.frame]--;
            end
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
      if (disp_valid === 1'b1 && halt) fail("dispatch while halted");
    end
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
    while (dispatches < count && cycles - start < limit) @(negedge clk);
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
      end
    end
    sys_time = '0;
    for (int i = 0; i < 3; i++) drops[i] = 0;
    for (int i = 0; i < 4; i++) slot_busy[i] = 1'b0;

    // Stream 0 oriented at weight 1, stream 1 upright at weight 3. Bank 1 of stream 0 is
    // upright at weight 2.
    cfg[0][0] = make_bank(1, 1'b0);
    cfg[0][1] = make_bank(2, 1'b1);
    cfg[1][0] = make_bank(3, 1'b1);
    cfg[1][1] = make_bank(3, 1'b1);

    // Reset from X
    repeat (10) @(negedge clk);
    if (pop !== '0 || disp_valid !== 1'b0 || resolve[0].valid !== 1'b0
        || resolve[1].valid !== 1'b0) begin
      fail("pop, dispatch or resolve in reset");
    end
    rst_n = 1'b1;
    for (int cycle = 0; cycle < 20; cycle++) begin
      @(negedge clk);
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
    repeat (SETTLE) @(negedge clk);
    engine_enable = 1'b1;
    wait_dispatches(24, 24 * 80);
    if (vtime[0] == '0 || vtime[1] == '0) fail("a stream was never served");

    // Drops: a dead head of stream 0 goes for lack of time. Stream 1's ring is full, so
    // its dead head goes as ring full and its live head waits until the ring drains.
    ring_fill[1] = 17'd64;
    ring_full[1] = 1'b1;
    repeat (4) @(negedge clk);
    add_point(0, 2, DEAD, 0, 1, 0);
    add_point(0, 0, LIVE, 0, 1, 3);
    add_point(1, 3, DEAD, 0, 1, 0);
    add_point(1, 1, LIVE, 0, 1, 4);
    wait_dispatches(25, 200);
    repeat (100) @(negedge clk);
    if (dispatches != 25) fail("dispatch with the ring full");
    ring_fill[1] = '0;
    ring_full[1] = 1'b0;
    wait_dispatches(26, 200);
    repeat (60) @(negedge clk);
    send_eof(0, 1);
    send_eof(1, 1);
    repeat (10) @(negedge clk);

    // New epoch on stream 0: the start of frame 2 at epoch 1 makes a frame 0 head stale,
    // and the output epoch moves because epoch 0 has no point left
    send_sof(0, 2, 1);
    model_epoch[0] = 1;
    repeat (4) @(negedge clk);
    add_point(0, 1, STALE, 1, 0, 5);
    add_point(0, 0, LIVE, 1, 2, 2);
    add_point(0, 3, LIVE, 1, 2, 1);
    repeat (10) @(negedge clk);
    if (out_epoch[0] !== 2'd1 || out_epoch[1] !== 2'd0) begin
      fail($sformatf("output epochs %0d and %0d, expected 1 and 0", out_epoch[0], out_epoch[1]));
    end
    wait_dispatches(28, 300);
    repeat (60) @(negedge clk);
    send_eof(0, 2);
    repeat (20) @(negedge clk);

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

    $display("%0d dispatches, %0d drops, %0d cycles", dispatches, drops[0] + drops[1] + drops[2],
             cycles);
    if (errors == 0) begin
      $display("PASS tb_sched_gate");
    end else begin
      $display("FAIL tb_sched_gate: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #100000;
    $display("FAIL tb_sched_gate: time-out");
    $finish;
  end

endmodule
