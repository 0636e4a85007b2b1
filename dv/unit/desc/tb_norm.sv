// Testbench of bs_norm alone: edge-case and random sum vectors, compared with the
// normalization model of desc_tb_pkg, and the fixed latency.
module tb_norm;
  import bs_pkg::*;
  import desc_tb_pkg::*;

  localparam int NORM_LAT = 155;
  localparam int NORM_GAP = 164;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  bs_vec_if vec_if ();
  bs_rec_if rec_if ();
  logic busy;

  bs_norm #(
      .ENGINE_ID(0)
  ) u_norm (
      .clk  (clk),
      .rst_n(rst_n),
      .vec  (vec_if),
      .rec  (rec_if),
      .busy (busy)
  );

  int cycle;
  int vectors;
  longint sums_q[$][64];
  desc_point point_q[$];
  int end_cycle_q[$];
  int rec_beat;
  logic [AXI_DATA_W-1:0] expect_beats[REC_BEATS];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, msg);
  endtask

  // Record checks
  always @(posedge clk) begin
    if (rst_n && rec_if.valid) begin
      desc_point p;
      longint out[64];
      if (point_q.size() == 0) fail("record with no vector");
      p = point_q[0];
      if (rec_beat == 0) begin
        normalize(sums_q[0], out);
        pack_record(p, out, expect_beats);
        if (cycle - end_cycle_q[0] != NORM_LAT)
          fail($sformatf("latency %0d, expected %0d", cycle - end_cycle_q[0], NORM_LAT));
      end
      if (rec_if.beat !== BEAT_W'(rec_beat)) fail("beat out of order");
      if (rec_if.data !== expect_beats[rec_beat])
        fail($sformatf(
             "vector %0d beat %0d is %h, expected %h",
             p.id,
             rec_beat,
             rec_if.data,
             expect_beats[rec_beat]
             ));
      if (rec_if.slot !== p.slot || rec_if.stream !== p.point.stream) fail("slot or stream wrong");
      rec_beat++;
      if (rec_beat == REC_BEATS) begin
        rec_beat = 0;
        void'(point_q.pop_front());
        void'(sums_q.pop_front());
        void'(end_cycle_q.pop_front());
      end
    end else if (rst_n && rec_beat != 0) fail("beats not consecutive");
  end

  task automatic send(longint sums[64], int gap);
    desc_point p;
    p = new();
    p.id = vectors++;
    p.point.stream = STREAM_W'($urandom);
    p.point.x = COORD_W'($urandom);
    p.point.y = COORD_W'($urandom);
    p.point.scale = SCALE_W'($urandom);
    p.point.response = $urandom;
    p.point.frame_num = FRAME_NUM_W'($urandom);
    p.point.sigma = SIGMA_W'($urandom);
    p.point.lap_sign = 1'($urandom);
    p.slot = SLOT_W'($urandom);
    p.upright = 1'($urandom);
    p.angle = p.upright ? '0 : ANGLE_W'($urandom);
    point_q.push_back(p);
    sums_q.push_back(sums);
    for (int b = 0; b < 16; b++) begin
      vec_if.valid <= 1'b1;
      vec_if.beat  <= 4'(b);
      for (int k = 0; k < 4; k++) vec_if.sums[k] <= DESC_SUM_W'(sums[4*b+k]);
      vec_if.point <= p.point;
      vec_if.slot <= p.slot;
      vec_if.upright <= p.upright;
      vec_if.angle <= p.angle;
      @(posedge clk);
    end
    vec_if.valid <= 1'b0;
    vec_if.sums  <= 'x;
    end_cycle_q.push_back(cycle);
    repeat (gap) @(posedge clk);
  endtask

  initial begin
    longint v[64];
    int mag;
    int seed;
    cycle = 0;
    vectors = 0;
    rec_beat = 0;
    vec_if.valid = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 21;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Zero, the specification's example, all -1, the extremes of 32 bits
    foreach (v[i]) v[i] = 0;
    send(v, NORM_GAP);
    v[5] = 1000;
    send(v, NORM_GAP);
    foreach (v[i]) v[i] = -1;
    send(v, NORM_GAP);
    foreach (v[i]) v[i] = 0;
    v[0]  = 2147483647;
    v[63] = -(longint'(1) <<< 31);
    send(v, NORM_GAP);
    foreach (v[i]) v[i] = (i % 2) ? -(longint'(1) <<< 31) : 2147483647;
    send(v, NORM_GAP);
    foreach (v[i]) v[i] = (i % 3) ? 0 : 1;
    send(v, NORM_GAP);
    foreach (v[i]) v[i] = 65535 + i;
    send(v, NORM_GAP);

    // Random vectors of every contrast, some back to back at the shortest spacing
    for (int n = 0; n < 300; n++) begin
      mag = $urandom_range(0, 31);
      foreach (v[i]) begin
        longint span;
        span = longint'(1) <<< $urandom_range(0, mag);
        v[i] = longint'($urandom_range(0, 32'hffff_ffff)) % (2 * span) - span;
        if (v[i] > 2147483647) v[i] = 2147483647;
      end
      send(v, (n % 3 == 0) ? NORM_GAP : NORM_GAP + $urandom_range(0, 50));
    end

    repeat (200) @(posedge clk);
    if (point_q.size() != 0) fail("records missing");
    if (busy) fail("busy at the end");
    $display("seed %0d, vectors %0d, latency %0d cycles", seed, vectors, NORM_LAT);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #10000000;
    fail("watchdog");
  end
endmodule
