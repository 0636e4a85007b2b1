// Self-tests of the transaction-level model: worked examples, and generated frames against
// the floating-point model.
module tb_tlm;
  import bs_tlm_pkg::*;

  import "DPI-C" function string bs_tlm_getenv(input string name);

  localparam int WATCHDOG_CYCLES = 1000000;

  logic clk = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1);
  end

  task automatic check(string what, longint got, longint expected);
    if (got !== expected) begin
      $display("ERROR %s: got %0d, expected %0d", what, got, expected);
      errors++;
    end
  endtask

  function automatic string build_dir(string name);
    string root = bs_tlm_getenv("BS_BUILD");
    if (root == "") root = "build/tests";
    return {root, "/tlm/", name};
  endfunction

  function automatic void read_frame(string path, int width, int height, ref byte unsigned pix[]);
    int fd, value, count;
    pix = new[width * height];
    fd  = $fopen({path, ".hex"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s.hex", path);
      $fatal(1);
    end
    foreach (pix[i]) begin
      count = $fscanf(fd, "%h", value);
      if (count != 1) begin
        $display("TEST FAILED: %s.hex ends at pixel %0d", path, i);
        $fatal(1);
      end
      pix[i] = 8'(value);
    end
    $fclose(fd);
  endfunction

  function automatic void write_records(int fd, bs_tlm_point pts[$]);
    foreach (pts[i]) begin
      string line = "";
      if (pts[i].capped) continue;
      foreach (pts[i].rec[b]) line = {line, $sformatf("%02x", pts[i].rec[b])};
      $fdisplay(fd, "%0d %s", pts[i].stream, line);
    end
  endfunction

  // Worked examples
  task automatic run_examples();
    bs_tlm model = new(0);
    bs_tlm_point p = new();
    longint cx, cy, z;
    byte unsigned pix[];

    // Scaled coordinates (admission, descriptor and package helper)
    check("u of x=100.0 at scale 0", model.to_scaled(1600, 0), 12608);
    check("v of y=50.0 at scale 0", model.to_scaled(800, 0), 6208);
    for (int sc = 0; sc < 4; sc++)
      for (int c = 0; c < 65536; c += 37)
        check($sformatf("bs_to_scaled(%0d, %0d)", c, sc), longint'(bs_pkg::bs_to_scaled(
              16'(c), 2'(sc))), model.to_scaled(c, sc));

    // Lane positions in 1/4096 cell, sixteen times the admission position plus its fraction
    check("lane u of x=100.0 at scale 0", model.to_grid(1600, 0), 201728);
    check("lane v of y=50.0 at scale 0", model.to_grid(800, 0), 99328);
    for (int sc = 0; sc < 4; sc++)
      for (int c = 0; c < 65536; c += 37)
        check($sformatf("to_grid(%0d, %0d) >>> 4", c, sc), model.to_grid(c, sc) >>> 4,
              model.to_scaled(c, sc));

    // First descriptor sample at angle 0: 37.75 cells
    check("descriptor sample (0,0)", (8 * longint'(201728) + 4 - 23 * 16384) >>> 3, 154624);

    // Haar lane: eight fraction bits, rounded half up
    check("Haar fraction bits", HAARI_FRAC_W, bs_pkg::HAARI_W - bs_pkg::HAAR_W);
    check("Haar interpolation of -1.5", interp_haar(-3, 0, 0, 0, 2048, 0), -384);
    check("Haar interpolation of 0.329103", interp_haar(0, 1, 0, 0, 1365, 51), 84);
    check("Haar interpolation exact", interp_haar(100, 200, 300, 400, 0, 0), 25600);
    check("Haar interpolation centre", interp_haar(100, 200, 300, 400, 2048, 2048), 64000);
    check("Haar interpolation low end", interp_haar(-32768, -32768, -32768, -32768, 1237, 3221),
          -8388608);
    check("Haar interpolation high end", interp_haar(32767, 32767, 32767, 32767, 4095, 4095),
          8388352);

    // Rotation of a Haar pair
    begin
      longint rx, ry;
      rotate_haar(-384, 84, 11585, 11585, rx, ry);
      check("rotated x of (-1.5, 0.328125) at pi/4", rx, -212);
      check("rotated y of (-1.5, 0.328125) at pi/4", ry, 331);
      rotate_haar(-384, 84, 16384, 0, rx, ry);
      check("rotated x at angle 0", rx, -384);
      check("rotated y at angle 0", ry, 84);
      rotate_haar(-8388608, -8388608, 11585, 11585, rx, ry);
      check("rotated x of the most negative pair", rx, -11863040);
    end

    // Orientation output at pi/4 for a winner large enough for every CORDIC step
    z = cordic(1000000, 1000000, cx, cy);
    check("angle of (1e6, 1e6)", ((z + 8) >>> 4) & 65535, 8192);
    check("cos of pi/4", (cx + 8) >>> 4, 11585);
    check("sin of pi/4", (cy + 8) >>> 4, 11585);

    // A zero response ends in bin 9
    z = cordic(0, 0, cx, cy);
    check("CORDIC angle of zero", z, 290924);
    check("bin of zero", (36 * z) >> 20, 9);

    // Normalization: a single sum of 1000 saturates to 32767
    foreach (p.sums[n]) p.sums[n] = 0;
    p.sums[5] = 1000;
    model.normalize(p);
    check("norm d[5]", p.desc[5], 32767);
    check("norm d[4]", p.desc[4], 0);
    check("norm d[6]", p.desc[6], 0);
    begin
      longint a5, b5, q, nn, y0, e, yy, g;
      int k;
      a5 = 1000 <<< 7;
      b5 = (a5 + 2) >>> 2;
      q  = b5 * b5;
      k  = (bitlen(q) - 1) / 2;
      nn = q << (30 - 2 * k);
      y0 = model.rsqrt_table(nn >> 23);
      e  = ((longint'(1) << 42) - (nn >> 10) * ((y0 * y0) >> 10)) >>> 21;
      yy = 256 * y0 + ((y0 * e) >>> 14);
      g  = ((yy << 15) - yy) >> 20;
      check("norm example b[5]", b5, 32000);
      check("norm example Q", q, 1024000000);
      check("norm example k", k, 14);
      check("norm example N", nn, 64'd4096000000);
      check("norm example N >> 23", nn >> 23, 488);
      check("norm example y0", y0, 33547);
      check("norm example c", e, 930);
      check("norm example Y", yy, 8589936);
      check("norm example G", g, 268427);
    end

    // Normalization of a generic vector: unit length within an LSB
    begin
      real len = 0.0;
      foreach (p.sums[n]) p.sums[n] = (n * 7919 % 2001) - 1000 + n * n * 31;
      foreach (p.sums[n]) len += real'(p.sums[n]) * real'(p.sums[n]);
      len = $sqrt(len);
      model.normalize(p);
      foreach (p.desc[n]) begin
        real ideal = 32767.0 * real'(p.sums[n]) / len;
        if (ideal - real'(p.desc[n]) > 1.0 || real'(p.desc[n]) - ideal > 1.0) begin
          $display("ERROR norm d[%0d] = %0d, expected %f", n, p.desc[n], ideal);
          errors++;
        end
      end
    end

    // Record header, little endian
    p.x = 16'h1234;
    p.y = 16'h0567;
    p.scale = 3;
    p.lap = 1;
    p.upright = 1;
    p.angle = 16'hbeef;
    p.response = 64'h89ab_cdef;
    p.frame_num = 16'h0102;
    p.sigma = 16'h0a0b;
    foreach (p.desc[n]) p.desc[n] = shortint'(n * 1000 - 30000);
    model.pack(p);
    check("record x", {p.rec[1], p.rec[0]}, 16'h1234);
    check("record y", {p.rec[3], p.rec[2]}, 16'h0567);
    check("record scale code", p.rec[4], 3);
    check("record flags", p.rec[5], 3);
    check("record angle", {p.rec[7], p.rec[6]}, 16'hbeef);
    check("record response", {p.rec[11], p.rec[10], p.rec[9], p.rec[8]}, 32'h89ab_cdef);
    check("record frame number", {p.rec[13], p.rec[12]}, 16'h0102);
    check("record sigma", {p.rec[15], p.rec[14]}, 16'h0a0b);
    check("record d[0]", shortint'({p.rec[17], p.rec[16]}), -30000);
    check("record d[63]", shortint'({p.rec[143], p.rec[142]}), 33000 - 65536);

    // Grid cells: width 100 and three columns give bounds 33 and 66
    check("cell of column 32", model.cell_index(32, 100, 3), 0);
    check("cell of column 33", model.cell_index(33, 100, 3), 1);
    check("cell of column 65", model.cell_index(65, 100, 3), 1);
    check("cell of column 66", model.cell_index(66, 100, 3), 2);

    // Haar margin column at s0 = 2, W = 64: HX(-1, v) = S(0, v+1) - S(0, v-1)
    pix = new[64 * 40];
    foreach (pix[i]) pix[i] = 8'((i * 37 + (i / 64) * 11) % 251);
    begin
      bs_tlm_cfg cfg = new();
      bs_tlm_point pts[$];
      longint hx, hy;
      cfg.width   = 64;
      cfg.height  = 40;
      cfg.max_pts = 100;
      cfg.th_init = 64'hffff_ffff;
      cfg.th_min  = 64'hffff_ffff;
      cfg.th_max  = 64'hffff_ffff;
      model.set_cfg(cfg);
      model.run_frame(pix, 64, 40, pts);
      check("no point above the largest threshold", pts.size(), 0);
      for (int v = 0; v < 5; v++) begin
        model.haar(0, -1, v, hx, hy);
        check($sformatf("HX(-1, %0d)", v), hx, model.sii(0, 0, v + 1) - model.sii(0, 0, v - 1));
      end
      model.haar(0, 32, 3, hx, hy);
      check("HX of column C", hx, 0);
      check("HY of column C", hy, 0);
    end

    // Scaled grid of W = 100 at s0 = 3: 34 columns, the last at pixel 99
    begin
      bs_tlm_cfg cfg = new();
      bs_tlm_point pts[$];
      byte unsigned frame[];
      frame = new[100 * 40];
      foreach (frame[i]) frame[i] = 8'((i * 13) % 241);
      cfg.width   = 100;
      cfg.height  = 40;
      cfg.th_init = 64'hffff_ffff;
      cfg.th_min  = 64'hffff_ffff;
      cfg.th_max  = 64'hffff_ffff;
      model.set_cfg(cfg);
      model.run_frame(frame, 100, 40, pts);
      check("SII column 32 at pixel 98", model.sii(1, 32, 2), model.ii(98, 8));
      check("SII column 33 at pixel 99", model.sii(1, 33, 2), model.ii(99, 8));
      check("SII column 34 clamps", model.sii(1, 34, 2), model.ii(99, 8));
      check("SII row 13 at line 39", model.sii(1, 0, 13), model.ii(2, 39));
      check("SII left of the frame", model.sii(1, -1, 5), 0);
      begin
        longint hx, hy;
        model.haar(1, -2, 5, hx, hy);
        check("Haar column -2", hx | hy, 0);
        model.haar(1, 34, 5, hx, hy);
        check("Haar column C", hx | hy, 0);
      end
    end

    // Threshold loop: clamps and arithmetic shift
    begin
      bs_tlm_cfg cfg = new();
      bs_tlm_point pts[$];
      byte unsigned flat[];
      flat = new[64 * 32];
      foreach (flat[i]) flat[i] = 8'd90;
      cfg.width   = 64;
      cfg.height  = 32;
      cfg.min_pts = 5;
      cfg.max_pts = 10;
      cfg.th_gain = 1;
      cfg.th_init = 100;
      cfg.th_min  = 0;
      cfg.th_max  = 1000;
      model.set_cfg(cfg);
      model.run_frame(flat, 64, 32, pts);
      // No point in a flat frame: th + (-5 >>> 1) = 100 - 3
      check("threshold after a flat frame", model.threshold(), 97);
      model.run_frame(flat, 64, 32, pts);
      check("threshold after two flat frames", model.threshold(), 94);
      cfg.th_init = 1;
      model.set_cfg(cfg);
      model.run_frame(flat, 64, 32, pts);
      check("threshold clamped at th_min", model.threshold(), 0);
    end
  endtask

  // Orientation output examples and the bounds on cos_a and sin_a
  task automatic run_ori_example();
    longint cx, cy, z;
    longint largest_sum = 0;
    real shortest = 1.0e9, longest = 0.0;
    longint unsigned state = 64'd1;

    z = cordic(1000, 1000, cx, cy);
    check("angle of (1000, 1000)", ((z + 8) >>> 4) & 65535, 8189);
    check("cos of (1000, 1000)", (cx + 8) >>> 4, 11589);
    check("sin of (1000, 1000)", (cy + 8) >>> 4, 11582);
    z = cordic(0, -5000000, cx, cy);
    check("angle of (0, -5000000)", ((z + 8) >>> 4) & 65535, 49152);
    check("cos of (0, -5000000)", (cx + 8) >>> 4, 0);
    check("sin of (0, -5000000)", (cy + 8) >>> 4, -16384);

    // Random directions at magnitudes from 2**10 to 2**25
    for (int n = 0; n < 200000; n++) begin
      real turn, radius, len;
      longint c, s;
      state = state * 64'd6364136223846793005 + 64'd1442695040888963407;
      turn = real'(state >> 40) / 16777216.0 * 6.283185307179586;
      radius = 2.0 ** (10.0 + 15.0 * real'((state >> 16) & 64'hffffff) / 16777216.0);
      z = cordic(longint'($rtoi(radius * $cos(turn))), longint'($rtoi(radius * $sin(turn))), cx,
                 cy);
      c = (cx + 8) >>> 4;
      s = (cy + 8) >>> 4;
      if (labs(c) + labs(s) > largest_sum) largest_sum = labs(c) + labs(s);
      len = $sqrt(real'(c * c + s * s));
      if (len < shortest) shortest = len;
      if (len > longest) longest = len;
    end
    $display("abs(cos) + abs(sin) at most %0d, length %f to %f", largest_sum, shortest, longest);
    check("abs(cos) + abs(sin) within 23171", largest_sum <= 23171, 1);
    check("length at least 16382", shortest >= 16382.0, 1);
    check("length at most 16386", longest <= 16386.0, 1);
  endtask

  // Generated pairs against the floating-point model, pooled. Pair k uses seed + k * seed_step
  // and turns rotate_step degrees further than pair k - 1.
  task automatic run_float(string name);
    string kind = "mixed", seed_list;
    int width = 160, height = 120, seed = 1, seed_step = 1, upright = 0, pairs = 1;
    int min_corr = 0, min_matched = 0;
    real rotate = 0.0, rotate_step = 0.0, scale = 1.0, noise = 0.0;
    longint th = 65536;
    string dir, cmd;
    byte unsigned pix[];
    bs_tlm model = new(0);
    bs_tlm_cfg cfg = new();
    bs_tlm_point pts[$];
    int fd, rc, emitted;
    longint trig_sum;

    void'($value$plusargs("kind=%s", kind));
    void'($value$plusargs("width=%d", width));
    void'($value$plusargs("height=%d", height));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("seed_step=%d", seed_step));
    void'($value$plusargs("upright=%d", upright));
    void'($value$plusargs("rotate=%f", rotate));
    void'($value$plusargs("rotate_step=%f", rotate_step));
    void'($value$plusargs("scale=%f", scale));
    void'($value$plusargs("noise=%f", noise));
    void'($value$plusargs("th=%d", th));
    void'($value$plusargs("pairs=%d", pairs));
    void'($value$plusargs("min_corr=%d", min_corr));
    void'($value$plusargs("min_matched=%d", min_matched));
    dir = build_dir(name);

    // Threshold held constant so that the float model can use the same one
    cfg.width   = width;
    cfg.height  = height;
    cfg.upright = upright;
    cfg.min_pts = 0;
    cfg.max_pts = 65535;
    cfg.th_init = th;
    cfg.th_min  = th;
    cfg.th_max  = th;
    model.set_cfg(cfg);

    if (pairs < 1) begin
      $display("TEST FAILED: +pairs=%0d", pairs);
      $fatal(1);
    end
    seed_list = $sformatf("%0d", seed);
    for (int k = 1; k < pairs; k++)
      seed_list = $sformatf("%s,%0d", seed_list, seed + k * seed_step);
    cmd = $sformatf(
        {
          "mkdir -p %s && python3 dv/model/gen_frames.py --kind %s --width %0d --height %0d",
          " --seeds %s --rotate %f --rotate-step %f --scale %f --noise %f --pair --out %s/pair"
        },
        dir,
        kind,
        width,
        height,
        seed_list,
        rotate,
        rotate_step,
        scale,
        noise,
        dir
    );
    rc = $system(cmd);
    if (rc != 0) begin
      $display("TEST FAILED: frame generator returned %0d", rc);
      $fatal(1);
    end
    for (int k = 0; k < pairs; k++) begin
      read_frame($sformatf("%s/pair%0d_ref", dir, k), width, height, pix);
      model.run_frame(pix, width, height, pts);
      read_frame($sformatf("%s/pair%0d", dir, k), width, height, pix);
      model.run_frame(pix, width, height, pts);
    end
    emitted = 0;
    foreach (pts[i]) begin
      if (pts[i].capped) continue;
      emitted++;
      // Bound the descriptor unit's row window relies on
      trig_sum = labs(pts[i].cos_a) + labs(pts[i].sin_a);
      check($sformatf("abs(cos) + abs(sin) of %s", pts[i].key()), trig_sum <= 23173, 1);
    end
    $display("pairs: %0d, model points: %0d", pairs, emitted);
    check("descriptor reads outside the admission window rows", model.window_misses, 0);

    fd = $fopen({dir, "/records.txt"}, "w");
    write_records(fd, pts);
    $fclose(fd);
    fd = $fopen({dir, "/points.txt"}, "w");
    foreach (pts[i])
      if (!pts[i].capped)
        $fdisplay(
            fd,
            "%0d %0d %0d %0d %0d %0d %0d",
            pts[i].frame_num,
            pts[i].scale,
            pts[i].x,
            pts[i].y,
            pts[i].angle,
            pts[i].cos_a,
            pts[i].sin_a
        );
    $fclose(fd);
    fd = $fopen({dir, "/manifest.txt"}, "w");
    for (int k = 0; k < pairs; k++) begin
      $fdisplay(fd, "0 %0d %s/pair%0d_ref", 2 * k, dir, k);
      $fdisplay(fd, "0 %0d %s/pair%0d", 2 * k + 1, dir, k);
    end
    $fclose(fd);
    rc = $system(
        $sformatf(
            {
              "python3 dv/model/compare.py --records %s/records.txt --manifest %s/manifest.txt",
              " --threshold %f --min-matched %0d --min-correspondences %0d"
            },
            dir,
            dir,
            real'(th) / 65536.0,
            min_matched,
            min_corr
        )
    );
    if (rc != 0) begin
      $display("ERROR compare.py returned %0d", rc);
      errors++;
    end
  endtask

  // Caps and threshold loop over a sequence of frames, replayed in candidate order
  task automatic run_caps(string name);
    string dir = build_dir(name);
    byte unsigned pix[];
    bs_tlm model = new(1);
    bs_tlm_cfg cfg = new();
    int rc;
    int by_reason[3] = '{0, 0, 0};
    cfg.width   = 160;
    cfg.height  = 120;
    cfg.min_pts = 20;
    cfg.max_pts = 30;
    cfg.grid_x  = 4;
    cfg.grid_y  = 3;
    cfg.th_gain = 2;
    cfg.th_init = 20000;
    cfg.th_min  = 1000;
    cfg.th_max  = 20005;
    model.set_cfg(cfg);
    for (int frame = 0; frame < 6; frame++) begin
      bs_tlm_point pts[$];
      int count[12];
      int admitted = 0, cap, cell_number;
      longint th = (frame == 0) ? 20000 : model.threshold(), th_next;
      rc = $system(
          $sformatf(
              "mkdir -p %s && python3 dv/model/gen_frames.py --kind texture --width 160 --height 120 --seed %0d --out %s/frame%0d",
              dir,
              40 + frame,
              dir,
              frame
          )
      );
      if (rc != 0) begin
        $display("TEST FAILED: frame generator returned %0d", rc);
        $fatal(1);
      end
      read_frame($sformatf("%s/frame%0d", dir, frame), 160, 120, pix);
      model.run_frame(pix, 160, 120, pts);
      foreach (count[i]) count[i] = 0;
      cap = (30 + 11) / 12;
      foreach (pts[i]) begin
        bs_tlm_point p = pts[i];
        // Bounds floor(i * 160 / 4) and floor(j * 120 / 3)
        cell_number = ((p.y >> 4) / 40) * 4 + (p.x >> 4) / 40;
        check($sformatf("frame %0d point %0d cell_number", frame, i), p.grid_cell, cell_number);
        check($sformatf("frame %0d point %0d above threshold", frame, i), p.response > th, 1);
        check($sformatf("frame %0d point %0d frame number", frame, i), p.frame_num, frame);
        if (count[cell_number] >= cap)
          check($sformatf("frame %0d point %0d cell_number cap", frame, i), p.cap_reason, 1);
        else if (admitted >= 30)
          check($sformatf("frame %0d point %0d frame cap", frame, i), p.cap_reason, 2);
        else begin
          check($sformatf("frame %0d point %0d admitted", frame, i), p.capped, 0);
          count[cell_number]++;
          admitted++;
        end
        by_reason[p.cap_reason]++;
      end
      th_next = th + ((longint'(admitted) - 20) >>> 2);
      if (th_next < 1000) th_next = 1000;
      if (th_next > 20005) th_next = 20005;
      check($sformatf("threshold after frame %0d", frame), model.threshold(), th_next);
      $display("frame %0d: threshold %0d, %0d candidates, %0d admitted", frame, th, pts.size(),
               admitted);
    end
    $display("admitted %0d, cell cap %0d, frame cap %0d", by_reason[0], by_reason[1], by_reason[2]);
    check("cell cap rejections seen", by_reason[1] > 0, 1);
    check("frame cap rejections seen", by_reason[2] > 0, 1);
  endtask

  // The example of the store specification, Full queue, at MAX_WIDTH = 1280: a full-width
  // frame cut at line 60, three frames of two beats and a 64-pixel frame cut at its line 6
  // ending during its replay, then a two-beat frame 2 cycles after that
  task automatic run_store_ends();
    bs_tlm_store_ends ends = new(0);
    bs_tlm_store_frame f[$];
    ends.start(0, 0, 1280, 96, 100);
    ends.finish(60, 1000);
    for (int i = 1; i <= 3; i++) begin
      ends.start(i, i, 64, 32, 1000 + 3 * i);
      ends.finish(0, 1001 + 3 * i);
    end
    ends.start(4, 0, 64, 32, 1020);
    ends.finish(6, 1360);
    ends.start(5, 1, 64, 32, 1361);
    ends.finish(0, 1362);
    ends.run();
    f = ends.frames;
    foreach (f[i])
      for (int sc = 0; sc < 4; sc++)
        $display("frame %0d scale %0d: fbase %0d rf %0d last_seq %0d %s, closed %0d..%0d, visible %0d",
                 i, sc, f[i].fbase[sc], f[i].rf[sc], f[i].last_seq[sc], f[i].kind_name(sc),
                 f[i].close_first[sc], f[i].close_last[sc], f[i].visible[sc]);

    // s0 = 2: the fourth waiting end stops the replay at +4 of its token, and the last end
    // displaces the 64-pixel frame, which closes at +4 of the displacing token
    check("fbase of the 64-pixel frame", f[4].fbase[0], 2 + 30 + 2 + 2 + 2 + 2);
    check("fbase of the last frame", f[5].fbase[0], f[4].fbase[0] + 3 + 2);
    check("replay stopped", f[0].kind[0], CLOSE_STOPPED);
    check("stopped replay closes at x + 11", f[0].close_first[0], 1364 + 11);
    check("cut frame's last live Haar row", f[0].last_haar_row(0), 28);
    check("closure after the same tag started is not visible", f[0].visible[0], 0);
    check("64-pixel frame displaced", f[4].kind[0], CLOSE_DISPLACED);
    check("displaced closure at +4 of the displacing token", f[4].close_first[0], 1366);
    check("displaced closure time is exact", f[4].close_last[0], 1366);
    check("displaced last_seq", f[4].last_seq[0], f[4].fbase[0] + 2);
    check("displaced frame keeps rows 0 and 1", f[4].last_haar_row(0), 1);
    check("displaced closure visible", f[4].visible[0], 1);
    check("first short frame shares its tag with the last", f[1].visible[0], 0);
    check("last frame closes", f[5].kind[0], CLOSE_WHOLE);
    check("last frame visible", f[5].visible[0], 1);
    check("last frame after the other three", f[5].close_first[0] > f[3].close_first[0], 1);

    // s0 = 5: the replay of 256 columns is over before the 64-pixel frame ends
    check("replay at s0 = 5 completes", f[0].kind[3], CLOSE_REPLAYED);
    check("replayed closure at +C+15", f[0].close_first[3], 1000 + 256 + 15);
    check("64-pixel frame replayed at s0 = 5", f[4].kind[3], CLOSE_REPLAYED);
  endtask

  initial begin
    static string test = "examples";
    static string name = "tlm";
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("name=%s", name));
    case (test)
      "examples": run_examples();
      "ori_example": run_ori_example();
      "caps": run_caps(name);
      "float": run_float(name);
      "store_ends": run_store_ends();
      default: begin
        $display("TEST FAILED: unknown test %s", test);
        $fatal(1);
      end
    endcase
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
