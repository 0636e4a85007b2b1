// Testbench of the final orientation CORDIC: the worked examples of the orientation
// specification, then random sector sums against the reference model.
module tb_ori_cordic;
  import bs_ori_pkg::*;
  import tb_ori_pkg::*;

  localparam int RANDOM_VECTORS = 20000;
  localparam int WATCHDOG = RANDOM_VECTORS + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                          in_valid;
  logic signed [      SUM_W-1:0] in_x;
  logic signed [      SUM_W-1:0] in_y;
  logic                          out_valid;
  logic        [   ZANGLE_W-1:0] out_angle;
  logic signed [COMPANION_W-1:0] out_cos;
  logic signed [COMPANION_W-1:0] out_sin;
  logic                          out_payload;

  bs_ori_cordic #(
      .IN_W     (SUM_W),
      .CW       (FINAL_CORDIC_W),
      .COMPANION(1'b1),
      .PAYLOAD_W(1)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_x       (in_x),
      .in_y       (in_y),
      .in_payload (1'b0),
      .out_valid  (out_valid),
      .out_angle  (out_angle),
      .out_cos    (out_cos),
      .out_sin    (out_sin),
      .out_payload(out_payload)
  );

  // Expected outputs, rounded as the unit rounds them
  typedef struct {
    longint x;
    longint y;
    longint angle;
    longint cos_a;
    longint sin_a;
  } case_t;

  case_t    expect_q    [$];
  ori_model model;
  int       checked;
  int       cycle;
  longint   largest_sum;

  task automatic fail(string msg);
    $display("TEST FAILED: %s (cycle %0d)", msg, cycle);
    $fatal(1, msg);
  endtask

  function automatic case_t reference(longint x, longint y);
    case_t  c;
    longint z;
    longint cx;
    longint cy;
    model.cordic(x, y, z, cx, cy);
    c.x = x;
    c.y = y;
    c.angle = ((z + 8) >>> 4) & 65535;
    c.cos_a = (cx + 8) >>> 4;
    c.sin_a = (cy + 8) >>> 4;
    return c;
  endfunction

  task automatic drive(longint x, longint y);
    in_valid <= 1'b1;
    in_x <= SUM_W'(x);
    in_y <= SUM_W'(y);
    expect_q.push_back(reference(x, y));
    @(posedge clk);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
    if (rst_n && out_valid) begin
      case_t  c;
      longint angle;
      longint cos_a;
      longint sin_a;
      if (expect_q.size() == 0) fail("result without input");
      c = expect_q.pop_front();
      angle = (longint'(out_angle) + 8) >>> 4 & 65535;
      cos_a = (longint'(out_cos) + 8) >>> 4;
      sin_a = (longint'(out_sin) + 8) >>> 4;
      if (angle != c.angle || cos_a != c.cos_a || sin_a != c.sin_a)
        fail($sformatf(
             "(%0d, %0d) gives %0d %0d %0d, expected %0d %0d %0d",
             c.x,
             c.y,
             angle,
             cos_a,
             sin_a,
             c.angle,
             c.cos_a,
             c.sin_a
             ));
      if ((cos_a < 0 ? -cos_a : cos_a) + (sin_a < 0 ? -sin_a : sin_a) > largest_sum)
        largest_sum = (cos_a < 0 ? -cos_a : cos_a) + (sin_a < 0 ? -sin_a : sin_a);
      checked++;
    end
  end

  initial begin
    case_t examples[3];
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    checked = 0;
    largest_sum = 0;
    in_valid = 1'b0;
    in_x = '0;
    in_y = '0;
    model = new();

    // Worked examples of the specification
    examples[0] = '{1000000, 1000000, 8192, 11585, 11585};
    examples[1] = '{0, -5000000, 49152, 0, -16384};
    examples[2] = '{1000, 1000, 8189, 11589, 11582};
    foreach (examples[i]) begin
      case_t c;
      c = reference(examples[i].x, examples[i].y);
      if (c.angle != examples[i].angle || c.cos_a != examples[i].cos_a ||
          c.sin_a != examples[i].sin_a)
        fail($sformatf("model gives %0d %0d %0d for example %0d", c.angle, c.cos_a, c.sin_a, i));
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    foreach (examples[i]) drive(examples[i].x, examples[i].y);

    // Random directions at magnitudes up to the sector sum range
    for (int n = 0; n < RANDOM_VECTORS; n++) begin
      longint x;
      longint y;
      int bits;
      bits = $urandom_range(1, SUM_W - 2);
      x = longint'($signed($urandom)) >>> (32 - bits);
      y = longint'($signed($urandom)) >>> (32 - bits);
      if (x == 0 && y == 0) x = 1;
      drive(x, y);
    end

    in_valid <= 1'b0;
    wait (expect_q.size() == 0);
    repeat (2) @(posedge clk);
    $display("seed %0d, %0d vectors, largest abs(cos_a) + abs(sin_a) %0d", seed, checked,
             largest_sum);
    if (largest_sum > 23173) fail("abs(cos_a) + abs(sin_a) above 23173");
    $display("TEST PASSED");
    $finish;
  end
endmodule
