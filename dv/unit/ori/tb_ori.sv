// Orientation testbench: two engines' bs_ori behind bs_sri, against behavioural stores
// and the reference model. Plusarg +test= picks random, border, pi4 or control.
module tb_ori;
  import bs_pkg::*;
  import bs_sri_pkg::*;
  import tb_ori_pkg::*;

  localparam int ENGINES = 2;
  localparam int STORES = TB_STREAMS * NUM_SCALES;
  localparam int ORI_LAT = 319;
  localparam longint WATCHDOG = 400000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Design
  bs_claim_if claim_if ();
  bs_smp_if #(.DATA_W(SII_IW)) ori_lane_if[ENGINES] ();
  bs_smp_if #(.DATA_W(2 * HAARI_W)) desc_lane_if[ENGINES] ();
  bs_srd_if #(.DATA_W(SII_W)) sii_rd_if[STORES] ();
  bs_srd_if #(.DATA_W(2 * HAAR_W)) haar_rd_if[STORES] ();
  bs_ori_if ori_if[ENGINES] ();

  bs_sri #(
      .NUM_STREAMS(TB_STREAMS),
      .NUM_ENGINES(ENGINES),
      .OCTAVE2_EN (1'b1)
  ) u_sri (
      .clk      (clk),
      .rst_n    (rst_n),
      .claim    (claim_if),
      .ori_lane (ori_lane_if),
      .desc_lane(desc_lane_if),
      .sii_rd   (sii_rd_if),
      .haar_rd  (haar_rd_if)
  );

  logic                       start_valid  [ENGINES];
  bs_point_t                  start_point  [ENGINES];
  logic                       start_upright[ENGINES];
  logic        [  SLOT_W-1:0] start_slot   [ENGINES];
  logic                       start_ready  [ENGINES];
  logic                       sii_done     [ENGINES];
  logic        [STREAM_W-1:0] sii_stream   [ENGINES];
  logic        [ SCALE_W-1:0] sii_scale    [ENGINES];
  logic                       busy         [ENGINES];
  logic                       out_ready    [ENGINES];
  logic                       o_valid      [ENGINES];
  bs_point_t                  o_point      [ENGINES];
  logic        [  SLOT_W-1:0] o_slot       [ENGINES];
  logic                       o_upright    [ENGINES];
  logic                       o_lost       [ENGINES];
  logic        [ ANGLE_W-1:0] o_angle      [ENGINES];
  logic signed [  TRIG_W-1:0] o_cos        [ENGINES];
  logic signed [  TRIG_W-1:0] o_sin        [ENGINES];

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    bs_ori #(
        .ENGINE_ID(e)
    ) u_ori (
        .clk          (clk),
        .rst_n        (rst_n),
        .start_valid  (start_valid[e]),
        .start_point  (start_point[e]),
        .start_upright(start_upright[e]),
        .start_slot   (start_slot[e]),
        .start_ready  (start_ready[e]),
        .lane         (ori_lane_if[e]),
        .ori_o        (ori_if[e]),
        .sii_done     (sii_done[e]),
        .sii_stream   (sii_stream[e]),
        .sii_scale    (sii_scale[e]),
        .busy         (busy[e])
    );
    assign ori_if[e].ready = out_ready[e];
    assign o_valid[e] = ori_if[e].valid;
    assign o_point[e] = ori_if[e].point;
    assign o_slot[e] = ori_if[e].slot;
    assign o_upright[e] = ori_if[e].upright;
    assign o_lost[e] = ori_if[e].lost;
    assign o_angle[e] = ori_if[e].angle;
    assign o_cos[e] = ori_if[e].cos_a;
    assign o_sin[e] = ori_if[e].sin_a;
  end

  for (genvar p = 0; p < STORES; p++) begin : g_store
    tb_ori_store #(
        .STREAM(p / NUM_SCALES),
        .SCALE (p % NUM_SCALES)
    ) u_store (
        .clk (clk),
        .sii (sii_rd_if[p]),
        .haar(haar_rd_if[p])
    );
  end

  // Claims: engine e owns every scale of stream owner_stream[e]
  int owner_stream[ENGINES];

  always_comb begin
    claim_if.valid = '0;
    claim_if.owner = '0;
    for (int e = 0; e < ENGINES; e++) begin
      for (int s = 0; s < NUM_SCALES; s++) begin
        claim_if.valid[owner_stream[e]][s] = 1'b1;
        claim_if.owner[owner_stream[e]][s] = ENGINE_W'(e);
      end
    end
  end

  // Checks
  int errors = 0;
  int checked_points = 0;
  int checked_samples = 0;
  int checked_haar = 0;
  int max_error = 0;
  int float_diff[2][$];

  function automatic void fail(string text);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, text);
    if (errors > 20) begin
      $display("TEST FAILED: too many errors");
      $fatal(1);
    end
  endfunction

  // Lane monitors: each answer exactly SRI_LAT cycles after its request, with the
  // reference value
  typedef struct {
    longint                      due;
    logic [SII_IW+2*HAARI_W-1:0] value;
    logic                        ok;
    logic                        last;
  } expect_t;

  expect_t ori_expect [ENGINES] [$];
  expect_t desc_expect[ENGINES] [$];
  int      lane_stream[ENGINES];

  for (genvar e = 0; e < ENGINES; e++) begin : g_monitor
    always @(posedge clk) begin
      if (rst_n) begin
        if (ori_lane_if[e].req_valid) begin
          expect_t item;
          int u;
          int v;
          int st;
          int sc;
          int row;
          u = int'(ori_lane_if[e].req_u);
          v = int'(ori_lane_if[e].req_v);
          st = int'(ori_lane_if[e].req_stream);
          sc = int'(ori_lane_if[e].req_scale);
          row = v >>> 12;
          item.due = cycle + SRI_LAT;
          item.value = (SII_IW + 2 * HAARI_W)'(sii_interp(st, sc, u, v));
          item.ok = (row <= -2) || (u >>> 12) <= -2 ||
              ((row != lost_row[st][sc]) && (row + 1 != lost_row[st][sc]));
          item.last = ori_lane_if[e].req_last;
          if ($test$plusargs("debug") && ori_expect[e].size() < 3)
            $display(
                "cycle %0d engine %0d req st %0d sc %0d u %0d v %0d exp %h",
                cycle,
                e,
                st,
                sc,
                u,
                v,
                item.value
            );
          ori_expect[e].push_back(item);
        end
        if (ori_lane_if[e].rsp_valid) begin
          expect_t item;
          if (ori_expect[e].size() == 0) begin
            fail($sformatf("engine %0d orientation answer without request", e));
          end else begin
            item = ori_expect[e].pop_front();
            checked_samples++;
            if (item.due != cycle)
              fail($sformatf("engine %0d SII answer at %0d, due %0d", e, cycle, item.due));
            if (item.ok != ori_lane_if[e].rsp_ok)
              fail($sformatf("engine %0d SII ok %0b", e, ori_lane_if[e].rsp_ok));
            if (item.last != ori_lane_if[e].rsp_last) fail($sformatf("engine %0d SII last", e));
            if (item.ok && item.value[SII_IW-1:0] != ori_lane_if[e].rsp_data) begin
              if ($test$plusargs("debug")) $display("req due %0d", item.due);
              fail($sformatf(
                   "engine %0d SII value %h, expected %h", e, ori_lane_if[e].rsp_data, item.value));
            end
          end
        end
        if (desc_lane_if[e].req_valid) begin
          expect_t item;
          item.due = cycle + SRI_LAT;
          item.value = (SII_IW + 2 * HAARI_W)'(haar_interp(
            int'(desc_lane_if[e].req_stream),
            int'(desc_lane_if[e].req_scale),
            int'(desc_lane_if[e].req_u),
            int'(desc_lane_if[e].req_v)
          ));
          item.ok = 1'b1;
          item.last = desc_lane_if[e].req_last;
          desc_expect[e].push_back(item);
        end
        if (desc_lane_if[e].rsp_valid) begin
          expect_t item;
          if (desc_expect[e].size() == 0) begin
            fail($sformatf("engine %0d Haar answer without request", e));
          end else begin
            item = desc_expect[e].pop_front();
            checked_haar++;
            if (item.due != cycle)
              fail($sformatf("engine %0d Haar answer at %0d, due %0d", e, cycle, item.due));
            if (!desc_lane_if[e].rsp_ok) fail($sformatf("engine %0d Haar not ok", e));
            if (item.value[2*HAARI_W-1:0] != desc_lane_if[e].rsp_data) begin
              fail($sformatf(
                   "engine %0d Haar value %h, expected %h",
                   e,
                   desc_lane_if[e].rsp_data,
                   item.value[2*HAARI_W-1:0]
                   ));
            end
          end
        end
      end
    end
  end

  // Acceptance and first result cycle of each point, sampled like the design sees them
  longint accept_cycle[ENGINES];
  longint result_cycle[ENGINES];

  for (genvar e = 0; e < ENGINES; e++) begin : g_latency
    logic valid_seen = 1'b0;
    always @(posedge clk) begin
      if (start_valid[e] && start_ready[e]) accept_cycle[e] <= cycle;
      if (o_valid[e] && !valid_seen) result_cycle[e] <= cycle;
      valid_seen <= o_valid[e];
    end
  end

  // Descriptor lane traffic: random reads of the engine's own stream
  logic desc_traffic = 1'b0;

  for (genvar e = 0; e < ENGINES; e++) begin : g_desc_driver
    always @(posedge clk) begin
      if (rst_n && desc_traffic && ($urandom_range(0, 3) != 0)) begin
        int sc;
        int ws;
        int hs;
        sc = $urandom_range(0, NUM_SCALES - 1);
        ws = width[owner_stream[e]] / (sc + 2);
        hs = height[owner_stream[e]] / (sc + 2);
        desc_lane_if[e].req_valid <= 1'b1;
        desc_lane_if[e].req_stream <= STREAM_W'(owner_stream[e]);
        desc_lane_if[e].req_scale <= SCALE_W'(sc);
        desc_lane_if[e].req_frame <= '0;
        desc_lane_if[e].req_u <= SMP_COORD_W'($urandom_range(0, (ws + 8) * 4096) - 5 * 4096);
        desc_lane_if[e].req_v <= SMP_COORD_W'($urandom_range(0, (hs + 8) * 4096) - 5 * 4096);
        desc_lane_if[e].req_last <= ($urandom_range(0, 15) == 0);
      end else begin
        desc_lane_if[e].req_valid <= 1'b0;
        desc_lane_if[e].req_last  <= 1'b0;
      end
    end
  end

  // Point runs
  ori_model model;

  task automatic dispatch(int e, bs_point_t point, bit upright, int angle_expect, int angle_tol,
                          bit lost_expect);
    ori_result_t expected;
    longint accepted;
    int done_count;
    logic [SLOT_W-1:0] slot = SLOT_W'($urandom);

    while (!start_ready[e]) @(posedge clk);
    start_valid[e] <= 1'b1;
    start_point[e] <= point;
    start_upright[e] <= upright;
    start_slot[e] <= slot;
    @(posedge clk);
    accepted = cycle - 1;
    start_valid[e] <= 1'b0;
    if (!upright) expected = model.run(int'(point.stream), point);
    done_count = 0;
    while (!o_valid[e]) begin
      @(posedge clk);
      if (sii_done[e]) begin
        done_count++;
        if (sii_stream[e] != point.stream || sii_scale[e] != point.scale)
          fail("sii_done names another store");
      end
      if (cycle - accepted > ENG_ORI_CYCLES_MAX + 10) begin
        fail($sformatf("engine %0d no result after %0d cycles", e, cycle - accepted));
        return;
      end
    end
    if (done_count != (upright ? 0 : 1))
      fail($sformatf("engine %0d sii_done pulsed %0d times", e, done_count));
    @(posedge clk);
    if (!upright && (result_cycle[e] - accept_cycle[e] != ORI_LAT)) begin
      fail($sformatf(
           "engine %0d latency %0d, specified %0d", e, result_cycle[e] - accept_cycle[e], ORI_LAT));
    end
    if (upright && (result_cycle[e] - accept_cycle[e] != 1)) fail("upright latency");
    if (result_cycle[e] - accept_cycle[e] > ENG_ORI_CYCLES_MAX)
      fail("latency over ENG_ORI_CYCLES_MAX");
    if (o_point[e] != point || o_slot[e] != slot || o_upright[e] != upright) begin
      fail("point, slot or upright not passed on");
    end
    if (o_lost[e] != lost_expect) fail($sformatf("engine %0d lost %0b", e, o_lost[e]));
    if (upright) begin
      if (o_angle[e] != 0 || o_cos[e] != 16384 || o_sin[e] != 0) fail("upright result");
    end else if (!lost_expect) begin
      int diff;
      if (int'(o_angle[e]) != expected.angle || int'(o_cos[e]) != expected.cos_a ||
          int'(o_sin[e]) != expected.sin_a) begin
        fail($sformatf(
             "engine %0d point (%0d,%0d) scale %0d: angle %0d cos %0d sin %0d, model %0d %0d %0d",
             e,
             point.x,
             point.y,
             point.scale,
             o_angle[e],
             o_cos[e],
             o_sin[e],
             expected.angle,
             expected.cos_a,
             expected.sin_a
             ));
      end
      for (int quantized = 0; quantized < 2; quantized++) begin
        real diff_float = real'(o_angle[e]) - float_orientation(
            int'(point.stream), point, quantized[0]
        );
        if (diff_float > 32768.0) diff_float -= 65536.0;
        if (diff_float < -32768.0) diff_float += 65536.0;
        diff_float = (diff_float < 0.0) ? -diff_float : diff_float;
        float_diff[quantized].push_back(int'($floor(diff_float + 0.5)));
      end
      if (angle_tol >= 0) begin
        diff = (int'(o_angle[e]) - angle_expect) & 65535;
        if (diff > 32768) diff = 65536 - diff;
        if (diff > max_error) max_error = diff;
        if (diff > angle_tol) begin
          fail($sformatf("engine %0d angle %0d, edge direction %0d", e, o_angle[e], angle_expect));
        end
      end
    end
    checked_points++;

    // Hold the result a while, as a busy descriptor unit would
    repeat ($urandom_range(
        0, 40
    )) begin
      @(posedge clk);
      if (!o_valid[e] || start_ready[e]) fail("result dropped or unit ready while holding");
    end
    out_ready[e] <= 1'b1;
    @(posedge clk);
    out_ready[e] <= 1'b0;
  endtask

  function automatic bs_point_t make_point(int stream, int scale, int x16, int y16);
    bs_point_t point = '0;
    point.stream = STREAM_W'(stream);
    point.scale = SCALE_W'(scale);
    point.frame = FTAG_W'($urandom);
    point.x = COORD_W'(x16);
    point.y = COORD_W'(y16);
    point.response = RESP_W'($urandom);
    return point;
  endfunction

  // Frames
  function automatic void texture_frame(int stream, int w, int h);
    real field[MAX_H][MAX_W];
    width[stream]  = w;
    height[stream] = h;
    for (int y = 0; y < h; y++) for (int x = 0; x < w; x++) field[y][x] = 0.0;
    for (int b = 0; b < 40; b++) begin
      real cx = real'($urandom_range(0, w - 1));
      real cy = real'($urandom_range(0, h - 1));
      real radius = 2.0 + real'($urandom_range(0, 80)) / 10.0;
      real amplitude = real'($urandom_range(0, 200)) - 100.0;
      for (int y = 0; y < h; y++) begin
        for (int x = 0; x < w; x++) begin
          real d2 = ((real'(x) - cx) ** 2 + (real'(y) - cy) ** 2) / (radius * radius);
          if (d2 < 20.0) field[y][x] += amplitude * $exp(-d2);
        end
      end
    end
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        real value = 128.0 + field[y][x] + real'($urandom_range(0, 8)) - 4.0;
        if (value < 0.0) value = 0.0;
        if (value > 255.0) value = 255.0;
        pixel[stream][y][x] = int'(value);
      end
    end
    build_integral(stream);
  endfunction

  // Step edge through (cx, cy) whose brightness grows along angle theta
  function automatic void edge_frame(int stream, int w, int h, real cx, real cy, real theta);
    width[stream]  = w;
    height[stream] = h;
    for (int y = 0; y < h; y++) begin
      for (int x = 0; x < w; x++) begin
        real d = (real'(x) - cx) * $cos(theta) + (real'(y) - cy) * $sin(theta);
        pixel[stream][y][x] = int'($floor(128.0 + 100.0 * $tanh(d / 3.0) + 0.5));
      end
    end
    build_integral(stream);
  endfunction

  task automatic reset_for(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Test bodies
  task automatic random_point(int e);
    int st = owner_stream[e];
    int sc = $urandom_range(0, NUM_SCALES - 1);
    int x16 = $urandom_range(0, width[st] * 16 - 1);
    int y16 = $urandom_range(0, height[st] * 16 - 1);
    dispatch(e, make_point(st, sc, x16, y16), 1'b0, 0, -1, 1'b0);
  endtask

  task automatic run_random(int points);
    for (int round = 0; round < points; round++) begin
      desc_traffic = 1'b0;
      repeat (SRI_LAT + 3) @(posedge clk);
      owner_stream[0] = round % 2;
      owner_stream[1] = 1 - (round % 2);
      if (round % 25 == 24) begin
        texture_frame(round % 2, $urandom_range(64, MAX_W), $urandom_range(48, MAX_H));
      end
      @(posedge clk);
      desc_traffic = 1'b1;
      fork
        random_point(0);
        random_point(1);
      join
    end
  endtask

  task automatic run_border();
    int st = 0;
    owner_stream[0] = 0;
    owner_stream[1] = 1;
    for (int sc = 0; sc < NUM_SCALES; sc++) begin
      int s0 = sc + 2;
      int reach = 8 * s0 * 16;
      for (int n = 0; n < 12; n++) begin
        int w16 = width[st] * 16;
        int h16 = height[st] * 16;
        int x16;
        int y16;
        case (n % 6)
          0: begin
            x16 = $urandom_range(0, reach);
            y16 = $urandom_range(0, h16 - 1);
          end
          1: begin
            x16 = w16 - 1 - $urandom_range(0, reach);
            y16 = $urandom_range(0, h16 - 1);
          end
          2: begin
            x16 = $urandom_range(0, w16 - 1);
            y16 = $urandom_range(0, reach);
          end
          3: begin
            x16 = $urandom_range(0, w16 - 1);
            y16 = h16 - 1 - $urandom_range(0, reach);
          end
          4: begin
            x16 = $urandom_range(0, reach);
            y16 = h16 - 1 - $urandom_range(0, reach);
          end
          default: begin
            x16 = w16 - 1 - $urandom_range(0, reach);
            y16 = $urandom_range(0, reach);
          end
        endcase
        if (n == 6) begin
          x16 = 0;
          y16 = 0;
        end
        if (n == 7) begin
          x16 = w16 - 1;
          y16 = h16 - 1;
        end
        fork
          dispatch(0, make_point(0, sc, x16, y16), 1'b0, 0, -1, 1'b0);
          dispatch(1, make_point(
                   1,
                   NUM_SCALES - 1 - sc,
                   width[1] * 16 - 1 - x16 % (width[1] * 16),
                   y16 % (height[1] * 16)
                   ), 1'b0, 0, -1, 1'b0);
        join
      end
    end
  endtask

  task automatic run_pi4();
    owner_stream[0] = 0;
    owner_stream[1] = 1;
    for (int k = 0; k < 8; k++) begin
      real theta = real'(k) * 3.14159265358979 / 4.0;
      int  expect_angle = k * 8192;
      edge_frame(0, 160, 128, 80.3, 64.6, theta);
      edge_frame(1, 160, 128, 79.5, 63.5, theta);
      for (int sc = 0; sc < NUM_SCALES; sc++) begin
        for (int n = 0; n < 3; n++) begin
          int x16 = 80 * 16 + $urandom_range(0, 15) + (n - 1) * 16;
          int y16 = 64 * 16 + $urandom_range(0, 15) - (n - 1) * 16;
          fork
            dispatch(0, make_point(0, sc, x16, y16), 1'b0, expect_angle, 364, 1'b0);
            dispatch(1, make_point(1, sc, 79 * 16 + 8, 63 * 16 + 8), 1'b0, expect_angle, 364, 1'b0);
          join
        end
      end
    end
  endtask

  task automatic run_control();
    bs_point_t point;
    owner_stream[0] = 0;
    owner_stream[1] = 1;

    // Upright points
    for (int n = 0; n < 4; n++) begin
      fork
        dispatch(0, make_point(0, n % 4, 500, 600), 1'b1, 0, -1, 1'b0);
        dispatch(1, make_point(1, 3 - n % 4, 700, 400), n % 2 == 0, 0, -1, 1'b0);
      join
    end

    // A row gone in the middle of the lattice
    point = make_point(0, 1, 60 * 16, 50 * 16);
    lost_row[0][1] = (grid_position(int'(point.y), 1) >>> 12) + 3;
    dispatch(0, point, 1'b0, 0, -1, 1'b1);
    lost_row[0][1] = -1000;
    dispatch(0, point, 1'b0, 0, -1, 1'b0);

    // Reset in the middle of a point, then a point in the first cycle after reset
    fork
      begin
        while (!start_ready[0]) @(posedge clk);
        start_valid[0]   <= 1'b1;
        start_point[0]   <= make_point(0, 2, 70 * 16, 40 * 16);
        start_upright[0] <= 1'b0;
        @(posedge clk);
        start_valid[0] <= 1'b0;
        repeat (150) @(posedge clk);
      end
    join
    rst_n <= 1'b0;
    @(posedge clk);
    if (start_ready[0]) fail("start_ready high in reset");
    @(posedge clk);
    if (ori_lane_if[0].req_valid || ori_if[0].valid) fail("lane or output active in reset");
    ori_expect[0].delete();
    ori_expect[1].delete();
    desc_expect[0].delete();
    desc_expect[1].delete();
    rst_n <= 1'b1;
    dispatch(0, make_point(0, 3, 30 * 16 + 5, 90 * 16 + 11), 1'b0, 0, -1, 1'b0);
    repeat (20) @(posedge clk);
    if (ori_lane_if[0].req_valid || busy[0]) fail("unit busy after its point");
  endtask

  initial begin
    string test;
    int seed;
    model = new();
    if (!$value$plusargs("test=%s", test)) test = "random";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int st = 0; st < TB_STREAMS; st++) begin
      for (int sc = 0; sc < NUM_SCALES; sc++) lost_row[st][sc] = -1000;
    end
    for (int e = 0; e < ENGINES; e++) begin
      start_valid[e] = 1'b0;
      start_point[e] = '0;
      start_upright[e] = 1'b0;
      start_slot[e] = '0;
      out_ready[e] = 1'b0;
      owner_stream[e] = e;
    end
    texture_frame(0, 160, 120);
    texture_frame(1, 96, 72);

    // Start from a random state, then reset
    repeat (3) @(posedge clk);
    if (start_ready[0] !== 1'b0 || start_ready[1] !== 1'b0) fail("ready in reset");
    reset_for(4);
    @(posedge clk);
    if (!start_ready[0] || !start_ready[1]) fail("not ready after reset");
    desc_traffic = 1'b1;

    case (test)
      "random": run_random(150);
      "border": run_border();
      "pi4": run_pi4();
      "control": run_control();
      default: fail({"unknown test ", test});
    endcase

    desc_traffic = 1'b0;
    repeat (SRI_LAT + 4) @(posedge clk);
    if (ori_expect[0].size() != 0 || ori_expect[1].size() != 0) fail("orientation answers missing");
    if (desc_expect[0].size() != 0 || desc_expect[1].size() != 0) fail("Haar answers missing");
    $display(
        "%s: %0d points, %0d SII answers, %0d Haar answers checked, largest edge angle error %0d",
        test, checked_points, checked_samples, checked_haar, max_error);
    for (int quantized = 0; quantized < 2; quantized++) begin
      int diffs[$];
      int close_count[3];
      diffs = float_diff[quantized];
      close_count = '{0, 0, 0};
      if (diffs.size() == 0) continue;
      diffs.sort();
      foreach (diffs[n]) begin
        if (diffs[n] <= 2) close_count[0]++;
        if (diffs[n] <= 16) close_count[1]++;
        if (diffs[n] <= 182) close_count[2]++;
      end
      $display("angle against the float model at the %s position over %0d points:",
               quantized ? "quantized" : "exact", diffs.size());
      $display("  median %0d, 99th percentile %0d, largest %0d LSB", diffs[diffs.size()/2],
               diffs[(diffs.size()*99)/100], diffs[diffs.size()-1]);
      $display("  within 2 LSB %0d, within 16 LSB %0d, within 1 degree %0d", close_count[0],
               close_count[1], close_count[2]);
      // Orientation alone has no target, but a gross error still fails here
      if (close_count[2] * 10 < diffs.size() * 9) begin
        fail("fewer than 90% of angles within 1 degree of the float model");
      end
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
