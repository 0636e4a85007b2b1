// Tests, chosen with +test=NAME

// Settings shared by the tests

// Line period with the detector at about 80% load, and never below three times the width so
// that narrow frames keep a realistic deadline slack
static function automatic int line_period_for(bs_tb_env env, int width, int streams);
  int lanes = env.build.det_lanes;
  int row_cycles = (width + lanes - 1) / lanes + 26 / lanes + 3;
  int period = streams * row_cycles * 5 / 4 + 16;
  if (period < 3 * width) period = 3 * width;
  return period;
endfunction

// Points per frame that the pool can serve with half its capacity, shared by the streams
static function automatic int max_pts_for(bs_tb_env env, bs_tb_stream_cfg cfg, int streams);
  int frame_cycles = cfg.line_period * cfg.height;
  int points = frame_cycles * env.build.num_engines / 640 / streams / 2;
  return points < 4 ? 4 : points;
endfunction

static function automatic bs_tb_stream_cfg std_cfg(bs_tb_env env, int stream, int width, int height,
                                            int streams);
  bs_tb_stream_cfg cfg = new(stream);
  int threshold;
  if (!$value$plusargs("th=%d", threshold)) threshold = 'h2_0000;
  cfg.width = width;
  cfg.height = height;
  cfg.line_period = line_period_for(env, width, streams);
  cfg.weight = 1;
  cfg.min_pts = 100;
  cfg.max_pts = max_pts_for(env, cfg, streams);
  cfg.grid_x = 1;
  cfg.grid_y = 1;
  cfg.th_init = threshold;
  cfg.th_min = threshold;
  cfg.th_max = threshold;
  cfg.th_gain = 31;
  cfg.ring_size = 64;
  cfg.ring_thresh = 16;
  cfg.place(stream);
  return cfg;
endfunction

// Vertical blanking of 16 line periods covers the fast rows of every scale
static function automatic int frame_gap(bs_tb_stream_cfg cfg);
  return 16 * cfg.line_period;
endfunction

static function automatic int stream_width(bs_tb_env env, int stream);
  int widths[4] = '{128, 64, 192, 320};
  int width = widths[stream];
  if (width > env.build.max_width) width = env.build.max_width;
  return width;
endfunction

static task automatic send_generated(bs_tb_env env, int stream, string kind, int seed, int frames = 1);
  for (int f = 0; f < frames; f++) begin
    bs_tb_frame frame = bs_tb_frame::generate_frame(
        env.build_dir, kind, env.cfg[stream].width, env.cfg[stream].height, seed + f
    );
    env.send_frame(stream, frame, frame_gap(env.cfg[stream]));
  end
endtask

static task automatic configure_all(bs_tb_env env, int width, int height);
  for (int k = 0; k < env.build.num_streams; k++) begin
    env.configure(k, std_cfg(env, k, width, height, env.build.num_streams));
  end
endtask

// Register reset values and access rules

static task automatic expect_reg(bs_tb_env env, int addr, logic [31:0] expected, string name);
  logic [31:0] value;
  bit slverr;
  env.regs.read_raw(addr, value, slverr);
  if (slverr) bs_tb_log::error($sformatf("%s (%h) answered pslverr", name, addr));
  if (value !== expected)
    bs_tb_log::error($sformatf("%s (%h) reads %h, expected %h", name, addr, value, expected));
endtask

static task automatic expect_unmapped(bs_tb_env env, int addr);
  logic [31:0] value;
  bit slverr;
  env.regs.read_raw(addr, value, slverr);
  if (!slverr || value !== 32'h0)
    bs_tb_log::error($sformatf("unmapped %h read %h slverr %0d", addr, value, slverr));
  env.regs.write_raw(addr, 32'hFFFF_FFFF, 4'hF, slverr);
  if (!slverr) bs_tb_log::error($sformatf("unmapped %h write without pslverr", addr));
endtask

static task automatic expect_read_only(bs_tb_env env, int addr, string name);
  logic [31:0] old_value;
  logic [31:0] new_value;
  bit slverr;
  env.regs.read_raw(addr, old_value, slverr);
  env.regs.write_raw(addr, ~old_value, 4'hF, slverr);
  if (!slverr) bs_tb_log::error($sformatf("write to read-only %s without pslverr", name));
  env.regs.read_raw(addr, new_value, slverr);
  if (addr != REG_CYCLES && new_value !== old_value)
    bs_tb_log::error($sformatf(
                     "write to read-only %s changed it: %h to %h", name, old_value, new_value));
endtask

// Shadow register: reset value, writable bits, strobes
static task automatic expect_rw(bs_tb_env env, int addr, logic [31:0] reset_value, logic [31:0] mask,
                         string name);
  logic [31:0] value;
  bit slverr;
  expect_reg(env, addr, reset_value, name);
  env.regs.write_raw(addr, 32'hFFFF_FFFF, 4'hF, slverr);
  if (slverr) bs_tb_log::error($sformatf("%s write answered pslverr", name));
  expect_reg(env, addr, mask, {name, " all ones"});
  env.regs.write_raw(addr, 32'h0, 4'b0101, slverr);
  expect_reg(env, addr, mask & 32'hFF00_FF00, {name, " after strobed write"});
  env.regs.write_raw(addr, 32'hA5A5_A5A5, 4'hF, slverr);
  expect_reg(env, addr, mask & 32'hA5A5_A5A5, {name, " pattern"});
  env.regs.write_raw(addr, reset_value, 4'hF, slverr);
endtask

static task automatic check_reset_values(bs_tb_env env);
  logic [31:0] param0;
  logic [31:0] value;
  param0 = 32'(env.build.num_streams) | (32'(env.build.num_engines) << 4) |
      (32'(env.build.orient_en) << 8) | (32'(env.build.octave2_en) << 9) |
      (32'(env.build.det_lanes) << 10) | (32'(env.build.queue_depth) << 16);
  expect_reg(env, REG_ID, ID_VALUE, "ID");
  expect_reg(env, REG_VERSION, VERSION_VALUE, "VERSION");
  expect_reg(env, REG_PARAM0, param0, "PARAM0");
  expect_reg(env, REG_PARAM1, 32'(env.build.max_width) | (32'(env.build.max_height) << 16),
             "PARAM1");
  expect_reg(env, REG_CTRL, 32'h0, "CTRL");
  for (int e = 0; e < env.build.num_engines; e++)
    expect_reg(env, REG_ENG_BUSY + 4 * e, 0, "ENG_BUSY");
  for (int k = 0; k < env.build.num_streams; k++) begin
    for (int offset = 0; offset <= SREG_STAT_LAST; offset += 4) begin
      logic [31:0] expected = 32'h0;
      if (offset == 'h70 || offset == 'h74 || offset == 'h78 || offset == SREG_STAT_CLEAR) continue;
      if (offset == SREG_WEIGHT) expected = 32'h1;
      if (offset == SREG_GRID) expected = 32'h0101;
      expect_reg(env, stream_reg(k, offset), expected, $sformatf("stream %0d reg %h", k, offset));
    end
  end
endtask

static task automatic test_reg_reset(bs_tb_env env);
  logic [31:0] value;
  logic [31:0] cycles;
  bit slverr;
  env.reset_dut();
  check_reset_values(env);
  expect_reg(env, REG_STATUS, 32'h1, "STATUS after reset");

  // Read-only registers
  expect_read_only(env, REG_ID, "ID");
  expect_read_only(env, REG_VERSION, "VERSION");
  expect_read_only(env, REG_PARAM0, "PARAM0");
  expect_read_only(env, REG_PARAM1, "PARAM1");
  expect_read_only(env, REG_STATUS, "STATUS");
  expect_read_only(env, REG_CYCLES, "CYCLES");
  expect_read_only(env, REG_ENG_BUSY, "ENG_BUSY");
  for (int k = 0; k < env.build.num_streams; k++) begin
    int offsets[6] = '{
        SREG_EPOCH,
        SREG_RING_PROD,
        SREG_RING_STATUS,
        SREG_RING_FINAL,
        SREG_THRESHOLD,
        SREG_STAT_CANDIDATES
    };
    foreach (offsets[i])
    expect_read_only(env, stream_reg(k, offsets[i]), $sformatf("stream reg %h", offsets[i]));
    for (int offset = SREG_STAT_CANDIDATES + 4; offset <= SREG_STAT_LAST; offset += 4)
    expect_read_only(env, stream_reg(k, offset), "STAT");
  end

  // Cycle counter runs
  env.regs.read(REG_CYCLES, cycles);
  env.wait_cycles(100);
  env.regs.read(REG_CYCLES, value);
  if (value - cycles < 100 || value - cycles > 140)
    bs_tb_log::error($sformatf("CYCLES advanced by %0d over about 100 cycles", value - cycles));

  // Writable registers, strobes and unused bits
  expect_rw(env, REG_CTRL, 32'h0, 32'h1, "CTRL");
  for (int k = 0; k < env.build.num_streams; k++) begin
    expect_rw(env, stream_reg(k, SREG_CFG), 0, 32'h3, "CFG");
    expect_rw(env, stream_reg(k, SREG_SIZE), 0, 32'h0FFF_0FFF, "SIZE");
    expect_rw(env, stream_reg(k, SREG_LINE_PERIOD), 0, 32'hFFFF, "LINE_PERIOD");
    expect_rw(env, stream_reg(k, SREG_WEIGHT), 1, 32'hFF, "WEIGHT");
    expect_rw(env, stream_reg(k, SREG_PTS), 0, 32'hFFFF_FFFF, "PTS");
    expect_rw(env, stream_reg(k, SREG_GRID), 32'h0101, 32'h1F1F, "GRID");
    expect_rw(env, stream_reg(k, SREG_TH_INIT), 0, 32'hFFFF_FFFF, "TH_INIT");
    expect_rw(env, stream_reg(k, SREG_TH_MIN), 0, 32'hFFFF_FFFF, "TH_MIN");
    expect_rw(env, stream_reg(k, SREG_TH_MAX), 0, 32'hFFFF_FFFF, "TH_MAX");
    expect_rw(env, stream_reg(k, SREG_TH_GAIN), 0, 32'h1F, "TH_GAIN");
    expect_rw(env, stream_reg(k, SREG_RING_BASE_LO), 0, 32'hFFFF_FFF0, "RING_BASE_LO");
    expect_rw(env, stream_reg(k, SREG_RING_BASE_HI), 0, 32'hFF, "RING_BASE_HI");
    expect_rw(env, stream_reg(k, SREG_RING_SIZE), 0, 32'hFFFF, "RING_SIZE");
    expect_rw(env, stream_reg(k, SREG_RING_THRESH), 0, 32'hFFFF, "RING_THRESH");
    expect_rw(env, stream_reg(k, SREG_WIN_BASE_HI), 0, 32'hFF, "WIN_BASE_HI");
    expect_rw(env, stream_reg(k, SREG_WIN_LIMIT_HI), 0, 32'hFF, "WIN_LIMIT_HI");
    expect_rw(env, stream_reg(k, SREG_IRQ_ENABLE), 0, 32'hF, "IRQ_ENABLE");

    // Window low words hold at least bits 31:4
    env.regs.swrite(k, SREG_WIN_BASE_LO, 32'h1234_5670);
    expect_reg(env, stream_reg(k, SREG_WIN_BASE_LO), 32'h1234_5670, "WIN_BASE_LO");
    env.regs.swrite(k, SREG_WIN_LIMIT_LO, 32'hFEDC_BA90);
    expect_reg(env, stream_reg(k, SREG_WIN_LIMIT_LO), 32'hFEDC_BA90, "WIN_LIMIT_LO");

    // Action registers: ARM reads back pending, W1C bits stay clear, STAT_CLEAR is write-only
    env.regs.swrite(k, SREG_ARM, 32'h1);
    expect_reg(env, stream_reg(k, SREG_ARM), 32'h1, "ARM pending");
    env.regs.swrite(k, SREG_IRQ_STATUS, 32'h7);
    expect_reg(env, stream_reg(k, SREG_IRQ_STATUS), 32'h0, "IRQ_STATUS after W1C");
    env.regs.swrite(k, SREG_ERR_STATUS, 32'h1F);
    expect_reg(env, stream_reg(k, SREG_ERR_STATUS), 32'h0, "ERR_STATUS after W1C");
    env.regs.swrite(k, SREG_STAT_CLEAR, 32'h1);
    // A consumer write of a ring epoch not in effect is ignored
    env.regs.swrite(k, SREG_RING_CONS, 32'h0003_0005);
    expect_reg(env, stream_reg(k, SREG_RING_CONS), 32'h0, "RING_CONS after a write of epoch 3");
  end

  // Unmapped addresses
  expect_reg(env, REG_PARAM2, 32'(env.build.match_pts), "PARAM2");
  expect_unmapped(env, 'h030);
  expect_unmapped(env, 'h0FC);
  for (int e = env.build.num_engines; e < 4; e++) expect_unmapped(env, REG_ENG_BUSY + 4 * e);
  for (int k = 0; k < env.build.num_streams; k++) begin
    expect_unmapped(env, stream_reg(k, 'h70));
    expect_unmapped(env, stream_reg(k, 'h78));
    expect_unmapped(env, stream_reg(k, 'hE0));
    expect_unmapped(env, stream_reg(k, 'hFC));
  end
  for (int k = env.build.num_streams; k < 15; k++) begin
    expect_unmapped(env, stream_reg(k, SREG_CFG));
    expect_unmapped(env, stream_reg(k, SREG_STAT_CANDIDATES));
  end

  // A second reset brings every register back
  for (int k = 0; k < env.build.num_streams; k++) env.regs.swrite(k, SREG_SIZE, 32'h0123_0456);
  env.regs.write(REG_CTRL, 32'h1);
  env.reset_dut(3);
  check_reset_values(env);
  env.end_test();
endtask

// Accesses in the first cycle new_value reset
static task automatic test_first_cycle(bs_tb_env env);
  logic [31:0] value;
  bit slverr;
  env.reset_dut();
  env.wait_cycles(20);

  // pready stays low in reset, even with a transfer waiting in its access phase
  @(negedge env.sys.clk);
  env.sys.rst_n = 1'b0;
  env.apb_vif.psel = 1'b1;
  env.apb_vif.penable = 1'b0;
  env.apb_vif.paddr = REG_ID;
  env.apb_vif.pwrite = 1'b0;
  @(negedge env.sys.clk);
  env.apb_vif.penable = 1'b1;
  repeat (4) begin
    #4;
    if (env.apb_vif.pready !== 1'b0) bs_tb_log::error("pready high in reset");
    @(negedge env.sys.clk);
  end
  env.apb.idle();
  @(negedge env.sys.clk);

  // Setup phase in the first cycle with rst_n high, and a pixel beat in the same cycle
  fork
    begin
      @(negedge env.sys.clk);
      env.sys.rst_n = 1'b1;
      env.apb.transfer(1'b0, REG_ID, 32'h0, 4'h0, value, slverr, 1'b1);
    end
    begin
      @(negedge env.sys.clk);
      for (int k = 0; k < env.build.num_streams; k++) begin
        env.cameras[k].vif.tvalid = 1'b1;
        env.cameras[k].vif.tuser  = 1'b1;
        env.cameras[k].vif.tlast  = 1'b0;
        env.cameras[k].vif.tdata  = 8'h10;
      end
      #4;
      for (int k = 0; k < env.build.num_streams; k++) begin
        if (env.cameras[k].vif.tready !== 1'b1)
          bs_tb_log::error($sformatf("stream %0d tready low in the first cycle after reset", k));
      end
      @(negedge env.sys.clk);
      for (int k = 0; k < env.build.num_streams; k++) env.cameras[k].idle();
    end
  join
  if (slverr || value !== ID_VALUE)
    bs_tb_log::error($sformatf("first-cycle read of ID gave %h slverr %0d", value, slverr));
  env.scoreboard.reset();
  env.ring_monitor.reset();
  env.model.reset();
  foreach (env.cameras[k]) env.cameras[k].reset_count();

  // Write in the first cycle new_value a second reset
  @(negedge env.sys.clk);
  env.sys.rst_n = 1'b0;
  repeat (5) @(negedge env.sys.clk);
  env.sys.rst_n = 1'b1;
  env.apb.transfer(1'b1, stream_reg(0, SREG_TH_INIT), 32'hCAFE_0001, 4'hF, value, slverr, 1'b1);
  expect_reg(env, stream_reg(0, SREG_TH_INIT), 32'hCAFE_0001, "TH_INIT written in the first cycle");

  // The block then runs a frame normally
  env.configure(0, std_cfg(env, 0, 128, 64, 1));
  send_generated(env, 0, "mixed", 11);
  env.finish();
endtask

// Shadow registers do not act old_value ARM, and ARM acts at the next start of frame
static task automatic test_shadow_active(bs_tb_env env);
  bs_tb_stream_cfg first;
  bs_tb_stream_cfg second;
  logic [31:0] value;
  logic [31:0] epoch;
  env.reset_dut();
  first = std_cfg(env, 0, 96, 48, 1);
  env.configure(0, first);
  send_generated(env, 0, "mixed", 21);
  env.wait_cameras();
  env.wait_cycles(2000);
  env.regs.sread(0, SREG_EPOCH, epoch);

  // New shadow values without ARM: frames keep the active width
  second = first.copy();
  second.width = 64;
  second.line_period = line_period_for(env, 64, 1);
  env.configure(0, second, 1'b0);
  expect_reg(env, stream_reg(0, SREG_SIZE), {4'h0, 12'(second.height), 4'h0, 12'(second.width)},
             "SIZE shadow read back");
  env.cfg[0] = first.copy();
  begin
    bs_tb_frame frame = bs_tb_frame::generate_frame(
        env.build_dir, "mixed", first.width, first.height, 22
    );
    env.send_frame(0, frame, frame_gap(first));
  end
  env.wait_cameras();
  env.wait_cycles(2000);
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch, "EPOCH without ARM");

  // ARM: pending until the next start of frame, then the new width applies
  env.configure(0, second);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h1, "ARM before the start of frame");
  env.wait_cycles(3000);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h1, "ARM with no frame");
  send_generated(env, 0, "mixed", 23);
  env.wait_cameras();
  env.wait_cycles(2000);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h0, "ARM after the start of frame");
  env.regs.sread(0, SREG_EPOCH, value);
  if (value[1:0] != 2'(epoch[1:0] + 1))
    bs_tb_log::error($sformatf("EPOCH %h after ARM, was %h", value, epoch));
  env.finish_checks();
  if (env.last_stats[0] != null && env.last_stats[0].ingress_err != 0)
    bs_tb_log::error("ingress errors: a frame ran under the wrong width");
  env.end_test();
endtask

// ARM written in the middle of a frame takes effect at the next start of frame only
static task automatic test_arm_sof(bs_tb_env env);
  bs_tb_stream_cfg first;
  bs_tb_stream_cfg second;
  bs_tb_stats stats;
  logic [31:0] epoch;
  logic [31:0] value;
  env.reset_dut();
  first = std_cfg(env, 0, 128, 64, 1);
  second = std_cfg(env, 0, 64, 48, 1);
  second.line_period = first.line_period;
  env.configure(0, first);
  send_generated(env, 0, "mixed", 31);
  env.wait_cameras();
  env.wait_cycles(1000);
  env.regs.sread(0, SREG_EPOCH, epoch);
  env.cfg[0] = first.copy();
  send_generated(env, 0, "mixed", 32);

  // Halfway through the frame
  env.wait_cycles(first.line_period * first.height / 2 + frame_gap(first));
  if (!env.cameras[0].busy) bs_tb_log::error("frame over before the mid-frame ARM");
  regs_write_size_and_arm(env, second);
  env.wait_cycles(100);
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch, "EPOCH right after a mid-frame ARM");
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h1, "ARM pending during the frame");
  env.wait_cameras();
  env.wait_cycles(500);
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch, "EPOCH at the end of that frame");
  env.cfg[0] = second.copy();
  send_generated(env, 0, "mixed", 33);
  env.wait_cameras();
  env.wait_cycles(500);
  env.regs.sread(0, SREG_EPOCH, value);
  if (value[1:0] != 2'(epoch[1:0] + 1))
    bs_tb_log::error($sformatf("EPOCH %h after the next frame", value));
  env.finish_checks();
  if (env.last_stats[0] != null && env.last_stats[0].ingress_err != 0)
    bs_tb_log::error("ingress errors: the mid-frame ARM changed the running frame");
  env.end_test();
endtask

// Shadow write and ARM without waiting for the camera, for the mid-frame case
static task automatic regs_write_size_and_arm(bs_tb_env env, bs_tb_stream_cfg setting);
  env.regs.bs_stream_config(0, setting);
  env.scoreboard.add_ring(0, setting);
  env.note_epoch(0);
  env.regs.bs_stream_arm(0);
  env.model.set_cfg(0, setting);
  fork
    automatic bs_tb_stream_cfg armed = setting.copy();
    automatic int arm = env.arm_start[0].size() - 1;
    env.wait_arm_taken(0, armed, arm);
  join_none
endtask

// Traffic

static task automatic test_smoke(bs_tb_env env);
  env.reset_dut();
  env.configure(0, std_cfg(env, 0, 128, 64, 1));
  send_generated(env, 0, "mixed", 1, 2);
  env.finish();
endtask

// Every stream of the build, widths 64 to 320, the last stream upright
static task automatic test_streams(bs_tb_env env);
  int frames = 2;
  void'($value$plusargs("frames=%d", frames));
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, stream_width(env, k), 64, env.build.num_streams);
    cfg.weight = k + 1;
    if (k == 3) cfg.upright = 1'b1;
    env.configure(k, cfg);
  end
  for (int k = 0; k < env.build.num_streams; k++) begin
    string kinds[4] = '{"mixed", "grating", "texture", "mixed"};
    send_generated(env, k, kinds[k], 100 + 10 * k, frames);
  end
  env.finish();
endtask

// Small rings that wrap many times, records split at 4 KB boundaries, threshold interrupts
static task automatic test_rings(bs_tb_env env);
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 96, 64, env.build.num_streams);
    cfg.ring_size   = 3 + 2 * k;
    cfg.ring_thresh = 2;
    cfg.ring_base   = 40'h80_0000_0F00 + 40'(k) * 40'h10_0000 - 40'(k * 144);
    cfg.fit_window();
    env.configure(k, cfg);
  end
  env.ring_monitor.interval = 150;
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 200 + k, 2);
  env.finish_checks();
  for (int k = 0; k < env.build.num_streams; k++) begin
    if (env.scoreboard.popped[k] <= env.cfg[k].ring_size)
      bs_tb_log::error($sformatf(
                       "stream %0d ring never wrapped (%0d records)", k, env.scoreboard.popped[k]));
  end
  env.end_test();
endtask

// Points whose windows cross each border, on frame sizes that are not multiples of the cells
static task automatic test_border(bs_tb_env env);
  int sizes[3] [2] = '{'{64, 48}, '{98, 67}, '{130, 81}};
  int near [4];
  env.reset_dut();
  for (int i = 0; i < 3; i++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, 0, sizes[i][0], sizes[i][1], 1);
    cfg.ring_base = cfg.ring_base + 40'(i) * 40'h1_0000;
    cfg.fit_window();
    env.configure(0, cfg);
    for (int s = 0; s < 2; s++) begin
      bs_tb_frame frame = bs_tb_frame::border_blobs(sizes[i][0], sizes[i][1], 1.6 + 1.2 * s);
      env.send_frame(0, frame, frame_gap(cfg));
    end
  end
  env.finish_checks();
  foreach (env.scoreboard.records[i]) begin
    bs_tb_record record = env.scoreboard.records[i];
    int margin = 24 * 16;
    if (record.x() < margin) near[0]++;
    if (record.y() < margin) near[1]++;
    if (record.x() >= (sizes[2][0] - 24) * 16 || record.x() >= (sizes[0][0] - 24) * 16) near[2]++;
    if (record.y() >= (sizes[0][1] - 24) * 16) near[3]++;
  end
  bs_tb_log::info($sformatf(
                  "records within 24 pixels of left %0d, top %0d, right %0d, bottom %0d",
                  near[0],
                  near[1],
                  near[2],
                  near[3]
                  ));
  env.end_test();
endtask

// Orientations at multiples of pi/4 with sub-pixel rows, every engine loaded
static task automatic test_diag(bs_tb_env env);
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 128, 96, env.build.num_streams);
    env.configure(k, cfg);
  end
  for (int k = 0; k < env.build.num_streams; k++) begin
    for (int f = 0; f < 2; f++) begin
      bs_tb_frame frame = bs_tb_frame::oriented(128, 96, 1.5 + 0.6 * (k + f));
      env.send_frame(k, frame, frame_gap(env.cfg[k]));
    end
  end
  env.finish();
endtask

// Points in the last rows: frame done only new_value every one of them ended
static task automatic test_eof_queued(bs_tb_env env);
  env.reset_dut();
  env.irq_monitor.check_on_frame_done = 1'b0;
  for (int k = 0; k < env.build.num_streams; k++)
    env.configure(k, std_cfg(env, k, 128, 64, env.build.num_streams));
  for (int f = 0; f < 2; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      bs_tb_frame frame = bs_tb_frame::bottom_blobs(128, 64, 1.5 + 0.5 * k);
      env.send_frame(k, frame, frame_gap(env.cfg[k]));
    end
    // Nothing else is live when the frame-done interrupt comes
    for (int k = 0; k < env.build.num_streams; k++) begin
      wait_frames_done(env, k, f + 1, 4_000_000);
      check_frame_exact(env, k);
    end
  end
  env.finish();
endtask

static task automatic wait_frames_done(bs_tb_env env, int stream, int count, longint unsigned timeout);
  longint unsigned deadline = env.sys.cycle + timeout;
  while (env.irq_monitor.frame_done_irqs[stream] < count) begin
    env.wait_cycles(50);
    if (env.sys.cycle > deadline) begin
      bs_tb_log::error($sformatf("stream %0d frame done %0d never came", stream, count));
      return;
    end
  end
endtask

// With one frame live, frame done means every admitted point ended and every record is counted
static task automatic check_frame_exact(bs_tb_env env, int stream);
  bs_tb_stats stats;
  logic [31:0] prod;
  env.regs.bs_stream_stats(stream, stats);
  if (stats.in_flight() != 0)
    bs_tb_log::error($sformatf(
                     "stream %0d frame done with %0d points unresolved: %s",
                     stream,
                     stats.in_flight(),
                     stats.sprint()
                     ));
  env.regs.sread(stream, SREG_RING_PROD, prod);
  if (int'(prod[15:0]) != stats.emitted % (2 * env.cfg[stream].ring_size))
    bs_tb_log::error($sformatf(
                     "stream %0d frame done with producer index %0d, %0d emitted",
                     stream,
                     prod[15:0],
                     stats.emitted
                     ));
endtask

// Width change at a frame boundary while the old frame's last points drain
static task automatic test_width_change(bs_tb_env env);
  bs_tb_stream_cfg wide;
  bs_tb_stream_cfg narrow;
  int width = env.build.max_width < 320 ? env.build.max_width : 320;
  env.reset_dut();
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_DEADLINE] = 1'b1;
  wide = std_cfg(env, 0, width, 64, 2);
  narrow = std_cfg(env, 0, 128, 64, 2);
  narrow.line_period = wide.line_period;
  env.configure(0, wide);
  env.configure(1, std_cfg(env, 1, 128, 64, 2));
  for (int f = 0; f < 3; f++) begin
    bs_tb_frame frame = bs_tb_frame::bottom_blobs(width, 64, 1.4 + 0.4 * f);
    bs_tb_camera_job job;
    env.cfg[0] = wide.copy();
    job = env.make_job(0, frame);
    job.gap_before = frame_gap(wide);
    env.send(0, job);
    send_generated(env, 1, "texture", 300 + f);
    // Narrow frame right behind the wide one
    env.configure(0, narrow);
    frame = bs_tb_frame::bottom_blobs(128, 64, 1.6);
    job = env.make_job(0, frame);
    job.gap_before = frame_gap(narrow);
    env.send(0, job);
    env.configure(0, wide);
  end
  env.finish_checks();
  begin
    int wide_records = 0;
    foreach (env.scoreboard.records[i]) begin
      if (env.scoreboard.records[i].stream == 0 && env.scoreboard.records[i].x() >= 128 * 16)
        wide_records++;
    end
    if (wide_records == 0) bs_tb_log::error("no record from the wide frames beyond column 128");
  end
  env.end_test();
endtask

// One stream keeps every engine busy while the other's points near their deadline
static task automatic test_busy_deadline(bs_tb_env env);
  bs_tb_stream_cfg busy;
  bs_tb_stream_cfg light;
  int width = env.build.max_width < 320 ? env.build.max_width : 320;
  env.reset_dut();
  env.allow_drop[0][DROP_DEADLINE] = 1'b1;
  busy = std_cfg(env, 0, width, 96, 2);
  busy.weight = 1;
  busy.max_pts = 2000;
  busy.line_period = line_period_for(env, width, 2);
  light = std_cfg(env, 1, 64, 96, 2);
  light.weight = 1;
  light.line_period = 64 + 16;
  env.configure(0, busy);
  env.configure(1, light);
  for (int f = 0; f < 2; f++) begin
    env.send_frame(0, bs_tb_frame::texture(width, 96), 0);
    env.send_frame(1, bs_tb_frame::bottom_blobs(64, 96, 1.5), busy.line_period * 40);
  end
  env.finish_checks();
  if (env.last_stats[0] != null && env.last_stats[0].drop[DROP_DEADLINE] == 0)
    bs_tb_log::info("note: the busy stream dropped nothing, so the engines were not saturated");
  if (env.last_stats[1] != null && env.last_stats[1].emitted != env.last_stats[1].admitted)
    bs_tb_log::error($sformatf(
                     "light stream emitted %0d of %0d admitted points",
                     env.last_stats[1].emitted,
                     env.last_stats[1].admitted
                     ));
  env.end_test();
endtask

// Threshold loop against the rule, frame by frame
static task automatic test_threshold_loop(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  longint threshold;
  int admitted_before = 0;
  env.reset_dut();
  cfg = std_cfg(env, 0, 128, 64, 1);
  cfg.th_init = 32'h0002_0000;
  cfg.th_min = 32'h0000_4000;
  cfg.th_max = 32'h0100_0000;
  cfg.th_gain = 4;
  cfg.min_pts = 40;
  cfg.max_pts = 300;
  cfg.grid_x = 4;
  cfg.grid_y = 2;
  env.configure(0, cfg);
  threshold = cfg.th_init;
  for (int f = 0; f < 5; f++) begin
    bs_tb_stats stats;
    logic [31:0] value;
    longint d;
    longint u;
    bs_tb_frame frame = (f % 2 == 0) ? bs_tb_frame::corner_texture(
        128, 64
    ) : bs_tb_frame::texture(
        128, 64
    );
    env.send_frame(0, frame, frame_gap(cfg));
    wait_frames_done(env, 0, f + 1, 4_000_000);
    env.wait_cycles(100);
    env.regs.bs_stream_stats(0, stats);
    d = longint'(stats.admitted - admitted_before);
    admitted_before = stats.admitted;
    d = d - cfg.min_pts;
    u = threshold + (d >>> cfg.th_gain);
    if (u < longint'(cfg.th_min)) u = cfg.th_min;
    if (u > longint'(cfg.th_max)) u = cfg.th_max;
    threshold = u;
    env.regs.sread(0, SREG_THRESHOLD, value);
    bs_tb_log::info(
        $sformatf(
        "frame %0d: admitted %0d, threshold %0d, expected %0d", f, d + cfg.min_pts, value, threshold
        ));
    if (longint'(value) != threshold)
      bs_tb_log::error($sformatf("THRESHOLD %0d after frame %0d, expected %0d", value, f, threshold
                       ));
  end
  env.finish();
endtask

// Re-arm between frames: same ring, moved ring, changed size, weights and thresholds
static task automatic test_reconfig(bs_tb_env env);
  env.reset_dut();
  for (int f = 0; f < 4; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      bs_tb_stream_cfg cfg = std_cfg(
          env, k, 64 + 32 * ((f + k) % 3), 48 + 16 * (f % 2), env.build.num_streams
      );
      cfg.weight  = 1 + ((f * 7 + k) % 5);
      cfg.th_init = 32'h0001_0000 << (f % 3);
      cfg.th_min  = cfg.th_init;
      cfg.th_max  = cfg.th_init;
      if (f % 2 == 1) begin
        cfg.place(k, f);
        cfg.ring_size = 40 + f;
        cfg.fit_window();
      end
      cfg.upright = (f == 2);
      env.configure(k, cfg);
      send_generated(env, k, "mixed", 400 + 10 * f + k);
    end
  end
  env.finish();
endtask

// Rotated and scaled pairs; the dumped records go to the float model comparison
static task automatic test_accuracy(bs_tb_env env);
  int width = env.build.max_width < 160 ? env.build.max_width : 160;
  int status;
  real angles[4] = '{30.0, 45.0, 90.0, 15.0};
  real scales[4] = '{1.0, 1.0, 1.0, 1.2};
  string kinds[4] = '{"blobs", "texture", "mixed", "blobs"};
  env.reset_dut();
  foreach (env.allow_drop[k]) env.allow_drop[k][DROP_DEADLINE] = 1'b1;
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, width, 120, env.build.num_streams);
    cfg.max_pts   = 1000;
    cfg.ring_size = 256;
    cfg.fit_window();
    env.configure(k, cfg);
  end
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_frame ref_frame;
    bs_tb_frame warped;
    bs_tb_frame::generate_pair(env.build_dir, kinds[k], width, 120, 3000 + k, angles[k], scales[k],
                               2.0, ref_frame, warped);
    env.send_frame(k, ref_frame, frame_gap(env.cfg[k]));
    env.send_frame(k, warped, frame_gap(env.cfg[k]));
  end
  env.drain();
  env.scoreboard.close_dump();
  status = $system(
      $sformatf(
          "python3 dv/model/compare.py --records %s_records.txt --manifest %s_manifest.txt --threshold %f",
          env.base,
          env.base,
          real'(env.cfg[0].th_init) / 65536.0
      )
  );
  if (status != 0)
    bs_tb_log::error($sformatf("accuracy or recall targets not met (compare.py %0d)", status));
  env.finish();
endtask

// Drops of several reasons at once, with the ledger checked at every frame done
static task automatic test_accounting(bs_tb_env env);
  env.reset_dut();
  env.allow_drop[0][DROP_RING_FULL] = 1'b1;
  env.allow_drop[0][DROP_DEADLINE] = 1'b1;
  env.allow_drop[1][DROP_DEADLINE] = 1'b1;
  env.allow_drop[1][DROP_RING_FULL] = 1'b1;
  env.allow_drop[2][DROP_WINDOW] = 1'b1;
  env.allow_drop[2][DROP_DEADLINE] = 1'b1;
  env.allow_drop[2][DROP_RING_FULL] = 1'b1;
  env.allow_drop[3][DROP_BUS_ERROR] = 1'b1;
  env.allow_drop[3][DROP_DEADLINE] = 1'b1;
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 128, 64, env.build.num_streams);
    cfg.max_pts = 1000;
    if (k == 0) begin
      cfg.ring_size = 5;
      cfg.fit_window();
    end
    if (k == 1) cfg.line_period = line_period_for(env, 128, env.build.num_streams) / 2;
    if (k == 2) cfg.win_limit = cfg.ring_base + 40'(20 * REC_BYTES);
    env.configure(k, cfg);
  end
  if (env.build.num_streams > 3) env.mem.inject_errors(3, 30, 1);
  env.ring_monitor.drain[0] = 1'b0;
  for (int f = 0; f < 3; f++) begin
    for (int k = 0; k < env.build.num_streams; k++)
    send_generated(env, k, "texture", 3100 + 10 * f + k);
    // The cameras only queue the frames, so wait for them before reading ring 0 again
    if (f == 1) begin
      env.wait_cameras();
      env.wait_cycles(30000);
      env.ring_monitor.drain[0] = 1'b1;
      env.irq_monitor.set_enable(0, 3'b111);
    end
  end
  env.finish_checks();

  // Each provoked reason must have happened
  if (env.last_stats[0].drop[DROP_RING_FULL] == 0)
    bs_tb_log::error("stream 0 dropped nothing as RING_FULL");
  if (env.build.num_streams > 2 && env.last_stats[2].drop[DROP_WINDOW] == 0)
    bs_tb_log::error("stream 2 dropped nothing as WINDOW");
  if (env.build.num_streams > 3 && env.last_stats[3].drop[DROP_BUS_ERROR] == 0)
    bs_tb_log::error("stream 3 dropped nothing as BUS_ERROR");
  env.end_test();
endtask

// Errors and resets

static task automatic test_ingress_errors(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  bs_tb_camera_job job;
  int width = 96;
  env.reset_dut();
  env.irq_monitor.check_on_frame_done = 1'b1;
  // The early line start breaks the ingress contract
  env.allow_drop[0][DROP_ROW_LOST] = 1'b1;
  cfg = std_cfg(env, 0, width, 48, 2);
  env.configure(0, cfg);
  env.configure(1, std_cfg(env, 1, 64, 48, 2));

  // Short line, long line, early start of frame, a line that starts early, extra lines
  job = env.make_job(0, bs_tb_frame::blobs(width, 48, 6));
  job.short_line_row = 20;
  job.gap_before = frame_gap(cfg);
  env.send(0, job);
  job = env.make_job(0, bs_tb_frame::blobs(width, 48, 6));
  job.long_line_row = 12;
  job.gap_before = frame_gap(cfg);
  env.send(0, job);
  job = env.make_job(0, bs_tb_frame::blobs(width, 48, 6));
  job.early_tuser_row = 30;
  job.gap_before = frame_gap(cfg);
  env.send(0, job);
  job = env.make_job(0, bs_tb_frame::blobs(width, 48, 6));
  job.early_line_row = 25;
  job.gap_before = frame_gap(cfg);
  env.send(0, job);
  job = env.make_job(0, bs_tb_frame::blobs(width, 52, 6));
  job.gap_before = frame_gap(cfg);
  env.send(0, job);
  for (int f = 0; f < 3; f++) send_generated(env, 1, "mixed", 500 + f);
  env.finish_checks();
  begin
    bs_tb_stats stats = env.last_stats[0];
    if (stats.ingress_err != 4)
      bs_tb_log::error($sformatf(
                       "stream 0 counted %0d ingress errors, expected 4", stats.ingress_err));
    if (stats.timing_err != 1)
      bs_tb_log::error($sformatf("stream 0 counted %0d timing errors, expected 1", stats.timing_err
                       ));
    if (env.irq_monitor.errors_seen[0][ERR_INGRESS] != 1'b1 ||
        env.irq_monitor.errors_seen[0][ERR_TIMING] != 1'b1)
      bs_tb_log::error($sformatf(
                       "stream 0 error interrupts saw status %b", env.irq_monitor.errors_seen[0]));
    stats = env.last_stats[1];
    if (stats.ingress_err != 0 || stats.timing_err != 0 || env.irq_monitor.errors_seen[1] != 0)
      bs_tb_log::error("stream 1 saw errors of stream 0");
  end
  env.end_test();
endtask

// Window narrower than the ring: records past it are dropped and never written
static task automatic test_window(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  env.reset_dut();
  env.allow_drop[0][DROP_WINDOW] = 1'b1;
  env.allow_drop[0][DROP_DEADLINE] = 1'b1;
  env.allow_drop[0][DROP_RING_FULL] = 1'b1;
  cfg = std_cfg(env, 0, 128, 64, 2);
  cfg.ring_size = 16;
  cfg.fit_window();
  cfg.win_limit = cfg.ring_base + 40'(5 * REC_BYTES + 100);
  env.configure(0, cfg);
  env.configure(1, std_cfg(env, 1, 128, 64, 2));
  send_generated(env, 0, "texture", 600);
  send_generated(env, 1, "texture", 601);
  env.finish_checks();
  begin
    bs_tb_stats stats = env.last_stats[0];
    if (stats.emitted != 5)
      bs_tb_log::error($sformatf("stream 0 emitted %0d records, the window holds 5", stats.emitted
                       ));
    if (stats.drop[DROP_WINDOW] == 0) bs_tb_log::error("no WINDOW drop counted");
    if (env.irq_monitor.errors_seen[0][ERR_WINDOW] != 1'b1)
      bs_tb_log::error("no window error interrupt");
  end
  env.end_test();
endtask

// Error response: the stream halts until re-armed, the others go on
static task automatic test_bus_error(bs_tb_env env);
  logic [31:0] status;
  env.reset_dut();
  env.allow_drop[1][DROP_BUS_ERROR] = 1'b1;
  env.allow_drop[1][DROP_DEADLINE]  = 1'b1;
  configure_all(env, 128, 64);
  env.mem.inject_errors(1, 3, 1);
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 700 + k);
  env.wait_cameras();
  env.wait_cycles(20000);
  env.regs.sread(1, SREG_RING_STATUS, status);
  if (status[25] != 1'b1) bs_tb_log::error("RING_STATUS does not show the bus error halt");
  if (env.irq_monitor.errors_seen[1][ERR_BUS] != 1'b1) bs_tb_log::error("no bus error interrupt");

  // Re-arm lifts the halt
  begin
    bs_tb_stream_cfg cfg = env.cfg[1].copy();
    env.configure(1, cfg);
  end
  send_generated(env, 1, "texture", 710);
  env.wait_cameras();
  env.wait_cycles(20000);
  env.regs.sread(1, SREG_RING_STATUS, status);
  if (status[25] != 1'b0) bs_tb_log::error("bus error halt not lifted by the re-arm");
  env.finish_checks();
  for (int k = 0; k < env.build.num_streams; k++) begin
    if (k != 1 && env.irq_monitor.errors_seen[k] != 0)
      bs_tb_log::error($sformatf("stream %0d saw an error", k));
  end
  if (env.last_stats[1].drop[DROP_BUS_ERROR] == 0) bs_tb_log::error("no BUS_ERROR drop counted");
  env.end_test();
endtask

// Software stops reading one ring: only that stream drops, and counts it
static task automatic test_ring_full(bs_tb_env env);
  env.reset_dut();
  env.allow_drop[1][DROP_RING_FULL] = 1'b1;
  env.allow_drop[1][DROP_DEADLINE]  = 1'b1;
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 128, 64, env.build.num_streams);
    if (k == 1) begin
      cfg.ring_size = 4;
      cfg.fit_window();
    end
    env.configure(k, cfg);
  end
  env.ring_monitor.drain[1] = 1'b0;
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 800 + k, 2);
  env.wait_cameras();
  env.wait_cycles(30000);
  begin
    bs_tb_stats stats;
    env.regs.bs_stream_stats(1, stats);
    if (stats.ring_full == 0) bs_tb_log::error("no ring-full event counted");
    if (stats.drop[DROP_RING_FULL] == 0) bs_tb_log::error("no RING_FULL drop counted");
  end

  // Draining again lets the stream go on
  env.ring_monitor.drain[1] = 1'b1;
  env.irq_monitor.set_enable(1, 3'b111);
  send_generated(env, 1, "mixed", 810);
  env.finish();
endtask

// Reset in mid-frame with the interconnect reset alongside
static task automatic test_reset_mid_frame(bs_tb_env env);
  env.reset_dut();
  configure_all(env, 128, 64);
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 900 + k, 2);
  env.wait_cycles(env.cfg[0].line_period * 64 + 2 * frame_gap(env.cfg[0]) + 5000);
  bs_tb_log::info("reset with the interconnect");
  env.reset_dut(6, 1'b1);
  env.wait_cameras();
  foreach (env.cameras[k]) env.cameras[k].reset_count();
  env.scoreboard.reset();
  env.model.reset();
  foreach (env.frames_expected[k]) env.frames_expected[k] = 0;
  configure_all(env, 128, 64);
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "mixed", 950 + k);
  env.finish();
endtask

// HALT, wait for IDLE, then reset the block alone
static task automatic test_halt_reset(bs_tb_env env);
  bit idle;
  longint unsigned deadline;
  env.reset_dut();
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
  end
  configure_all(env, 128, 64);
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 1000 + k);
  env.wait_cycles(env.cfg[0].line_period * 48 + frame_gap(env.cfg[0]));
  env.regs.set_halt(1'b1);
  deadline = env.sys.cycle + 200000;
  do begin
    env.wait_cycles(50);
    env.regs.read_idle(idle);
    if (env.sys.cycle > deadline) bs_tb_log::fatal("IDLE never rose under HALT");
  end while (!idle);
  bs_tb_log::info($sformatf("IDLE after HALT, %0d bursts outstanding", env.mem.outstanding));
  if (env.mem.outstanding != 0) bs_tb_log::error("IDLE with bursts outstanding");
  env.reset_dut(6, 1'b0);
  env.wait_cameras();
  foreach (env.cameras[k]) env.cameras[k].reset_count();
  env.scoreboard.reset();
  env.model.reset();
  foreach (env.frames_expected[k]) env.frames_expected[k] = 0;
  expect_reg(env, REG_CTRL, 32'h0, "CTRL after reset");
  configure_all(env, 128, 64);
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "mixed", 1050 + k);
  env.finish();
endtask

// Random runs: settings, backpressure, ring sizes, re-arms at frame boundaries, resets

static task automatic test_random(bs_tb_env env);
  int frames = 3;
  bit with_reset = $test$plusargs("reset");
  string kinds[4] = '{"blobs", "mixed", "texture", "grating"};
  int lanes_load;
  env.reset_dut();
  env.mem.aw_ready_pct = 40 + $urandom_range(60);
  env.mem.w_ready_pct = 40 + $urandom_range(60);
  env.mem.b_lat_min = $urandom_range(20, 1);
  env.mem.b_lat_max = $urandom_range(300, env.mem.b_lat_min);
  env.ring_monitor.interval = $urandom_range(2000, 100);
  bs_tb_log::info($sformatf(
                  "AXI awready %0d%% wready %0d%% latency %0d..%0d, ring reads every %0d cycles",
                  env.mem.aw_ready_pct,
                  env.mem.w_ready_pct,
                  env.mem.b_lat_min,
                  env.mem.b_lat_max,
                  env.ring_monitor.interval
                  ));
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
  end
  void'($value$plusargs("frames=%d", frames));
  for (int f = 0; f < frames; f++) begin
    for (int k = 0; k < env.build.num_streams; k++) begin
      int change = (f == 0) ? 0 : $urandom_range(5);
      if (change <= 1) begin
        bs_tb_stream_cfg cfg = new(k);
        cfg.max_width = env.build.max_width < 256 ? env.build.max_width : 256;
        cfg.period_factor = 2 * env.build.num_streams / env.build.det_lanes + 1;
        if (!cfg.randomize()) bs_tb_log::fatal("randomize() failed");
        cfg.width  = cfg.width & ~1;
        cfg.enable = 1'b1;
        if (!env.build.orient_en) cfg.upright = 1'b1;
        if (cfg.line_period < line_period_for(env, cfg.width, env.build.num_streams))
          cfg.line_period = line_period_for(env, cfg.width, env.build.num_streams);
        cfg.place(k, $urandom_range(3));
        cfg.fit_window();
        bs_tb_log::info($sformatf("frame %0d stream %0d: %s", f, k, cfg.sprint()));
        env.configure(k, cfg);
      end else if (change == 2) begin
        bs_tb_stream_cfg cfg = env.cfg[k].copy();
        cfg.period_factor = 2 * env.build.num_streams / env.build.det_lanes + 1;
        cfg.draw_geometry();
        if (cfg.line_period < line_period_for(env, cfg.width, env.build.num_streams))
          cfg.line_period = line_period_for(env, cfg.width, env.build.num_streams);
        bs_tb_log::info($sformatf("frame %0d stream %0d, new geometry: %s", f, k, cfg.sprint()));
        env.configure(k, cfg);
      end
      send_generated(env, k, kinds[$urandom_range(3)], 2000 + 100 * f + k);
    end
    if (with_reset && f == frames / 2) begin
      env.wait_cycles($urandom_range(60000, 5000));
      bs_tb_log::info("random reset with the interconnect");
      env.reset_dut(4, 1'b1);
      env.wait_cameras();
      foreach (env.cameras[k]) env.cameras[k].reset_count();
      env.scoreboard.reset();
      env.model.reset();
      foreach (env.frames_expected[k]) env.frames_expected[k] = 0;
      f = -1;
      frames = frames - frames / 2 - 1;
      with_reset = 1'b0;
    end
  end
  env.finish();
endtask

// Performance

// Steady-state interval between records: the best average over any run of records long
// enough to span many descriptors of every engine
static function automatic real record_interval(bs_tb_env env, int span);
  int  count = env.scoreboard.records.size();
  real best = -1.0;
  for (int i = 0; i + span < count; i++) begin
    real interval = real'(env.scoreboard.records[i+span].cycle - env.scoreboard.records[i].cycle) /
        real'(span);
    if (best < 0.0 || interval < best) best = interval;
  end
  return best;
endfunction

// Average interval over the whole run, for the report
static function automatic real mean_interval(bs_tb_env env);
  int count = env.scoreboard.records.size();
  if (count < 2) return -1.0;
  return real'(env.scoreboard.records[count-1].cycle - env.scoreboard.records[0].cycle) /
      real'(count - 1);
endfunction

static task automatic read_busy(bs_tb_env env, output longint cycles, output longint busy[4]);
  logic [31:0] value;
  env.regs.read(REG_CYCLES, value);
  cycles = value;
  for (int e = 0; e < env.build.num_engines; e++) begin
    env.regs.read(REG_ENG_BUSY + 4 * e, value);
    busy[e] = value;
  end
endtask

// Saturated run with AXI write latency of 300 cycles: interval per engine and across the pool
static task automatic test_perf(bs_tb_env env);
  int width = env.build.max_width < 320 ? env.build.max_width : 320;
  longint cycles0;
  longint cycles1;
  longint busy0[4];
  longint busy1[4];
  real interval;
  real target;
  real utilization = 0.0;
  env.reset_dut();
  env.mem.b_lat_min = 300;
  env.mem.b_lat_max = 300;
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE]  = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
  end
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, width, 96, env.build.num_streams);
    cfg.max_pts   = 2000;
    cfg.ring_size = 512;
    cfg.fit_window();
    env.configure(k, cfg);
  end
  for (int k = 0; k < env.build.num_streams; k++) begin
    for (int f = 0; f < 2; f++)
    env.send_frame(k, bs_tb_frame::texture(width, 96), frame_gap(env.cfg[k]));
  end
  env.wait_cycles(env.cfg[0].line_period * 40);
  read_busy(env, cycles0, busy0);
  env.wait_cycles(env.cfg[0].line_period * 100);
  read_busy(env, cycles1, busy1);
  for (int e = 0; e < env.build.num_engines; e++)
    utilization += real'(busy1[e] - busy0[e]) / real'(cycles1 - cycles0);
  utilization /= real'(env.build.num_engines);
  env.finish_checks();
  interval = record_interval(env, 20 * env.build.num_engines);
  target   = (env.build.num_engines == 1) ? 640.0 : 214.0 * 3.0 / real'(env.build.num_engines);
  bs_tb_log::info($sformatf(
                  "PERF %0d engines: %0d records, %0.1f cycles per record across the pool (%0.1f per engine), target %0.1f; engine utilization %0.3f",
                  env.build.num_engines,
                  env.scoreboard.records.size(),
                  interval,
                  interval * env.build.num_engines,
                  target,
                  utilization
                  ));
  if (interval < 0.0) bs_tb_log::error("too few records to measure the interval");
  else if (interval > target)
    bs_tb_log::error($sformatf("%0.1f cycles per record, target %0.1f", interval, target));
  env.end_test();
endtask
