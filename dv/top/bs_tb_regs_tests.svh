// Ring epochs, strobes, the threshold after a one-beat frame and the halt bit of an entry

// Moving the rings after arms that kept them

// Wait until the stream has settled and software has read both of its rings
static task automatic wait_rings_read(bs_tb_env env, int stream, longint unsigned timeout);
  longint unsigned deadline = env.sys.cycle + timeout;
  forever begin
    bs_tb_stats stats;
    logic [31:0] prod;
    logic [31:0] cons;
    logic [31:0] match_prod;
    logic [31:0] match_cons;
    env.wait_cycles(500);
    env.regs.bs_stream_stats(stream, stats);
    env.regs.sread(stream, SREG_RING_PROD, prod);
    env.regs.sread(stream, SREG_RING_CONS, cons);
    env.regs.sread(stream, SREG_MATCH_PROD, match_prod);
    env.regs.sread(stream, SREG_MATCH_CONS, match_cons);
    if (stats.in_flight() == 0 && env.match.settled(stream, stats) && prod == cons &&
        match_prod == match_cons)
      return;
    if (env.sys.cycle > deadline) begin
      bs_tb_log::error($sformatf("stream %0d rings not read within %0d cycles: %h/%h, match %h/%h",
                                 stream, timeout, prod, cons, match_prod, match_cons));
      return;
    end
  end
endtask

// Arm 1 places ring A with its match ring, arms 2 to 4 keep both, and arm 5 moves both to
// B, one frame each. Five arms bring the 2-bit output epoch back to the value of arm 1, and
// ring B must still get a ring epoch of its own. After the move, consumer writes that carry
// A's index and A's ring epoch must be dropped.
static task automatic test_ring_epoch_move(bs_tb_env env);
  bs_tb_stream_cfg ring_a;
  bs_tb_stream_cfg ring_b;
  bs_tb_stats stats;
  logic [31:0] value;
  logic [31:0] prod;
  logic [31:0] match_prod;
  logic [31:0] cons;
  logic [31:0] match_cons;
  int a_epoch;
  int a_index;
  int a_match_epoch;
  int a_match_index;
  longint unsigned deadline;
  int emitted = 0;
  int entries = 0;
  env.reset_dut();
  ring_a = match_cfg(env, 0, 128, 64, 1);
  ring_b = ring_a.copy();
  ring_b.place(0, 1);
  bs_tb_match_scoreboard::place(ring_b);

  for (int arm = 1; arm <= 4; arm++) begin
    env.configure(0, ring_a);
    send_moving(env, 0, "texture", 7000, 1, 2.0, arm - 1);
    wait_stream_quiet(env, 0, arm, 400_000);
    wait_rings_read(env, 0, 200_000);
    env.regs.sread(0, SREG_RING_PROD, prod);
    env.regs.sread(0, SREG_MATCH_PROD, match_prod);
    env.regs.bs_stream_stats(0, stats);
    bs_tb_log::info($sformatf("arm %0d on ring A: RING_PROD %h, MATCH_PROD %h, %0d records, %0d entries",
                              arm, prod, match_prod, stats.emitted, stats.match_entries));
    if (arm == 1) begin
      a_epoch = int'(prod[17:16]);
      a_match_epoch = int'(match_prod[17:16]);
    end else if (int'(prod[17:16]) != a_epoch || int'(match_prod[17:16]) != a_match_epoch) begin
      bs_tb_log::error($sformatf("arm %0d kept both rings, but the ring epochs moved to %0d and %0d from %0d and %0d",
                                 arm, prod[17:16], match_prod[17:16], a_epoch, a_match_epoch));
    end
    if (int'(prod[15:0]) != int'(stats.emitted) % (2 * int'(ring_a.ring_size)))
      bs_tb_log::error($sformatf("RING_PROD %h after %0d records on ring A", prod, stats.emitted));
    if (int'(match_prod[15:0]) != int'(stats.match_entries) % (2 * int'(ring_a.match_size)))
      bs_tb_log::error($sformatf("MATCH_PROD %h after %0d entries on ring A", match_prod,
                                 stats.match_entries));
    emitted = int'(stats.emitted);
    entries = int'(stats.match_entries);
  end
  env.regs.sread(0, SREG_RING_CONS, cons);
  env.regs.sread(0, SREG_MATCH_CONS, match_cons);
  a_index = int'(cons[15:0]);
  a_match_index = int'(match_cons[15:0]);
  if (a_index == 0 || a_match_index == 0)
    bs_tb_log::error($sformatf("stimulus: ring A ends with consumer indices %0d and %0d", a_index,
                               a_match_index));

  // Arm 5 moves both rings. Software reads neither ring until the checks are done, so
  // that its own reader, which tells the rings apart by their epochs, cannot hide them.
  env.ring_monitor.drain[0] = 1'b0;
  env.match.drain[0] = 1'b0;
  env.wait_cycles(2 * env.match.interval + 200);
  env.configure(0, ring_b);
  send_moving(env, 0, "texture", 7000, 1, 2.0, 4);
  wait_stream_quiet(env, 0, 5, 400_000);
  deadline = env.sys.cycle + 200_000;
  do begin
    env.wait_cycles(500);
    env.regs.bs_stream_stats(0, stats);
  end while (!env.match.settled(0, stats) && env.sys.cycle < deadline);
  if (!env.match.settled(0, stats)) bs_tb_log::error("entries of ring B not all written or dropped");
  env.regs.sread(0, SREG_RING_PROD, prod);
  env.regs.sread(0, SREG_MATCH_PROD, match_prod);
  env.regs.sread(0, SREG_EPOCH, value);
  bs_tb_log::info($sformatf("arm 5 on ring B: EPOCH %h, RING_PROD %h, MATCH_PROD %h, ring A had epochs %0d and %0d",
                            value, prod, match_prod, a_epoch, a_match_epoch));
  if (int'(prod[17:16]) == a_epoch)
    bs_tb_log::error($sformatf("ring B has ring epoch %0d, the same as ring A", a_epoch));
  if (int'(match_prod[17:16]) == a_match_epoch)
    bs_tb_log::error($sformatf("match ring B has ring epoch %0d, the same as match ring A",
                               a_match_epoch));
  if (int'(stats.emitted) == emitted || int'(stats.match_entries) == entries)
    bs_tb_log::error("stimulus: no record or no entry went to ring B");
  if (int'(prod[15:0]) != (int'(stats.emitted) - emitted) % (2 * int'(ring_b.ring_size)))
    bs_tb_log::error($sformatf("RING_PROD %h after %0d records on ring B", prod,
                               int'(stats.emitted) - emitted));
  if (int'(match_prod[15:0]) != (int'(stats.match_entries) - entries) % (2 * int'(ring_b.match_size)))
    bs_tb_log::error($sformatf("MATCH_PROD %h after %0d entries on ring B", match_prod,
                               int'(stats.match_entries) - entries));
  expect_ring(env, 0, SREG_RING_FINAL, a_epoch, a_index, "after the move");

  // Consumer writes of ring A
  env.regs.sread(0, SREG_RING_CONS, cons);
  env.regs.sread(0, SREG_MATCH_CONS, match_cons);
  env.regs.swrite(0, SREG_RING_CONS, {14'h0, 2'(a_epoch), 16'(a_index)});
  env.regs.swrite(0, SREG_MATCH_CONS, {14'h0, 2'(a_match_epoch), 16'(a_match_index)});
  env.wait_cycles(4);
  expect_sreg(env, 0, SREG_RING_CONS, cons, "after a write of ring A's index and epoch");
  expect_sreg(env, 0, SREG_MATCH_CONS, match_cons,
              "after a write of match ring A's index and epoch");
  env.ring_monitor.drain[0] = 1'b1;
  env.match.drain[0] = 1'b1;

  // Ring B goes on
  send_moving(env, 0, "texture", 7000, 1, 2.0, 5);
  env.finish();
endtask

// Threshold after a frame of one beat

// Stream 0 is armed with a new threshold loop, and the next frame is one beat that carries
// tuser and tlast. It opens the new epoch at TH_INIT and admits nothing, so the whole frame
// after it continues the epoch at the loop's next threshold.
static task automatic test_sof_short_line(bs_tb_env env);
  bs_tb_stream_cfg first;
  bs_tb_stream_cfg second;
  bs_tb_stats earlier;
  bs_tb_stats later;
  bs_tb_camera_job job;
  logic [31:0] value;
  longint threshold;
  env.reset_dut();
  first = std_cfg(env, 0, 128, 64, 1);
  env.configure(0, first);
  send_generated(env, 0, "texture", 7200);
  wait_stream_quiet(env, 0, 1, 400_000);
  env.regs.bs_stream_stats(0, earlier);

  second = std_cfg(env, 0, 128, 64, 1);
  second.th_init = 32'h0002_4000;
  second.min_pts = 40;
  second.th_gain = 2;
  second.th_min = 32'h0;
  second.th_max = 32'hFFFF_FFFF;
  env.configure(0, second);

  // Loop of the admission specification, Threshold loop, for a frame with no admitted point
  threshold = longint'(second.th_init) + ((longint'(0) - longint'(second.min_pts)) >>> second.th_gain);
  if (threshold < longint'(second.th_min)) threshold = longint'(second.th_min);
  if (threshold > longint'(second.th_max)) threshold = longint'(second.th_max);

  // A frame 2 pixels wide whose first line is cut in half is one beat
  job = env.make_job(0, bs_tb_frame::flat(2, 1), second.line_period);
  job.gap_before = frame_gap(second);
  job.short_line_row = 0;
  job.last_row = 0;
  env.frames_expected[0]++;
  env.model.run_empty(0);
  env.cameras[0].send(job);
  send_generated(env, 0, "texture", 7201);

  // Halfway through the whole frame
  while (!(env.cameras[0].pending == 1 && env.cameras[0].busy && env.cameras[0].sof_sent))
    env.wait_cycles(10);
  env.wait_cycles(second.height / 2 * second.line_period);
  env.regs.sread(0, SREG_THRESHOLD, value);
  bs_tb_log::info($sformatf("THRESHOLD %h in the frame after the one-beat frame, expected %h",
                            value, 32'(threshold)));
  if (value !== 32'(threshold))
    bs_tb_log::error($sformatf("THRESHOLD %h in the frame after the one-beat frame, expected %h",
                               value, 32'(threshold)));

  wait_stream_quiet(env, 0, 3, 400_000);
  env.regs.bs_stream_stats(0, later);
  if (later.ingress_err - earlier.ingress_err != 1 || later.timing_err != earlier.timing_err)
    bs_tb_log::error($sformatf("%0d ingress and %0d timing errors from the one-beat frame, expected 1 and 0",
                               later.ingress_err - earlier.ingress_err,
                               later.timing_err - earlier.timing_err));
  if (later.frames - earlier.frames != 2)
    bs_tb_log::error($sformatf("%0d frames done after the arm, expected 2",
                               later.frames - earlier.frames));
  env.finish();
endtask

// Byte strobes on the registers outside the shadow set

// Write a starting value with every strobe, then a value with some strobes
static task automatic expect_strobed(bs_tb_env env, int addr, logic [31:0] start,
                                     logic [31:0] data, logic [3:0] strobe,
                                     logic [31:0] expected, string name);
  env.regs.write(addr, start);
  env.regs.write(addr, data, strobe);
  expect_reg(env, addr, expected, $sformatf("%s after %h then %h with pstrb %b", name, start,
                                            data, strobe));
endtask

// A consumer write as the register file takes it: an unstrobed byte is zero, and the
// write counts only with the ring epoch in effect
static task automatic expect_consumer(bs_tb_env env, int stream, int offset, int epoch,
                                      logic [31:0] data, logic [3:0] strobe,
                                      inout logic [31:0] current, input string name);
  logic [31:0] taken = 32'h0;
  for (int b = 0; b < 4; b++) if (strobe[b]) taken[8*b+:8] = data[8*b+:8];
  if (int'(taken[17:16]) == epoch) current = {14'h0, 2'(epoch), taken[15:0]};
  env.regs.write(stream_reg(stream, offset), data, strobe);
  env.wait_cycles(4);
  expect_sreg(env, stream, offset, current, $sformatf("%s after %h with pstrb %b", name, data,
                                                     strobe));
endtask

// CTRL and IRQ_ENABLE keep the bytes whose strobe is low. ARM, RING_CONS and MATCH_CONS
// are written for an action and take such bytes as zero, which the register file
// specification states in APB timing. Rings of 32768 use all 16 bits of both indices.
static task automatic test_irq_enable_strobe(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  logic [31:0] prod;
  logic [31:0] match_prod;
  logic [31:0] current;
  env.reset_dut();

  // Read-write registers
  expect_strobed(env, REG_CTRL, 32'h1, 32'h0, 4'b1110, 32'h1, "CTRL");
  expect_strobed(env, REG_CTRL, 32'h0, 32'h1, 4'b1110, 32'h0, "CTRL");
  expect_strobed(env, REG_CTRL, 32'h1, 32'h0, 4'b0000, 32'h1, "CTRL");
  expect_strobed(env, REG_CTRL, 32'h1, 32'h0, 4'b0001, 32'h0, "CTRL");
  for (int k = 0; k < env.build.num_streams; k++) begin
    int addr = stream_reg(k, SREG_IRQ_ENABLE);
    string name = $sformatf("stream %0d IRQ_ENABLE", k);
    expect_strobed(env, addr, 32'hF, 32'h0, 4'b1110, 32'hF, name);
    expect_strobed(env, addr, 32'h0, 32'hF, 4'b1110, 32'h0, name);
    expect_strobed(env, addr, 32'hF, 32'h0, 4'b0000, 32'hF, name);
    expect_strobed(env, addr, 32'hA, 32'h5, 4'b0001, 32'h5, name);
    env.regs.write(addr, 32'(env.irq_monitor.enable[k]));
  end

  // ARM without byte 0 arms nothing
  for (int k = 0; k < env.build.num_streams; k++) begin
    env.regs.write(stream_reg(k, SREG_ARM), 32'h1, 4'b1110);
    expect_reg(env, stream_reg(k, SREG_ARM), 32'h0,
               $sformatf("stream %0d ARM after a write without byte 0", k));
  end

  // Consumer indices on placed rings, with no record to read
  cfg = match_cfg(env, 0, 64, 32, 1);
  cfg.ring_size = 32768;
  cfg.match_size = 32768;
  cfg.fit_window();
  bs_tb_match_scoreboard::place(cfg);
  env.configure(0, cfg);
  env.send_frame(0, bs_tb_frame::flat(64, 32), frame_gap(cfg));
  wait_stream_quiet(env, 0, 1, 200_000);
  env.ring_monitor.drain[0] = 1'b0;
  env.match.drain[0] = 1'b0;
  env.wait_cycles(2 * env.match.interval + 200);
  env.regs.sread(0, SREG_RING_PROD, prod);
  env.regs.sread(0, SREG_MATCH_PROD, match_prod);
  if (prod[15:0] != 0 || match_prod[15:0] != 0)
    bs_tb_log::error($sformatf("stimulus: RING_PROD %h and MATCH_PROD %h after a flat frame", prod,
                               match_prod));
  env.regs.sread(0, SREG_RING_CONS, current);
  expect_consumer(env, 0, SREG_RING_CONS, prod[17:16], {14'h0, prod[17:16], 16'h9234}, 4'b1111,
                  current, "RING_CONS");
  expect_consumer(env, 0, SREG_RING_CONS, prod[17:16], {14'h0, prod[17:16], 16'hD678}, 4'b0101,
                  current, "RING_CONS");
  expect_consumer(env, 0, SREG_RING_CONS, prod[17:16], {14'h0, prod[17:16], 16'h0011}, 4'b0011,
                  current, "RING_CONS");
  expect_consumer(env, 0, SREG_RING_CONS, prod[17:16], {14'h0, prod[17:16], 16'hBEEF}, 4'b0000,
                  current, "RING_CONS");
  expect_consumer(env, 0, SREG_RING_CONS, prod[17:16], {14'h0, prod[17:16], 16'h0000}, 4'b1111,
                  current, "RING_CONS");
  env.regs.sread(0, SREG_MATCH_CONS, current);
  expect_consumer(env, 0, SREG_MATCH_CONS, match_prod[17:16], {14'h0, match_prod[17:16], 16'h9234},
                  4'b1111, current, "MATCH_CONS");
  expect_consumer(env, 0, SREG_MATCH_CONS, match_prod[17:16], {14'h0, match_prod[17:16], 16'hD678},
                  4'b0101, current, "MATCH_CONS");
  expect_consumer(env, 0, SREG_MATCH_CONS, match_prod[17:16], {14'h0, match_prod[17:16], 16'h0011},
                  4'b0011, current, "MATCH_CONS");
  expect_consumer(env, 0, SREG_MATCH_CONS, match_prod[17:16], {14'h0, match_prod[17:16], 16'hBEEF},
                  4'b0000, current, "MATCH_CONS");
  expect_consumer(env, 0, SREG_MATCH_CONS, match_prod[17:16], {14'h0, match_prod[17:16], 16'h0000},
                  4'b1111, current, "MATCH_CONS");
  env.ring_monitor.drain[0] = 1'b1;
  env.match.drain[0] = 1'b1;
  env.finish();
endtask

// Halt by an error response to a match entry

// One point a frame on a matching stream. The entry of frame 1's record is the second burst
// into the match ring and gets SLVERR, and no record follows until the stream is armed
// again. The test reads the error registers itself, so the interrupt handler leaves them.
static task automatic test_entry_error_halt(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  bs_tb_stats stats;
  logic [31:0] status;
  longint unsigned deadline;
  env.reset_dut();
  env.irq_monitor.manual[0] = 1'b1;
  cfg = match_cfg(env, 0, 128, 64, 1);
  cfg.max_pts = 1;
  env.configure(0, cfg);
  env.mem.error_from[0] = 64'(cfg.match_base) + 64'(MATCH_BYTES);
  env.mem.inject_errors(0, 0, 1);
  send_moving(env, 0, "texture", 7300, 2);

  deadline = env.sys.cycle + 400_000;
  while (env.match.failed_entries[0] == 0 && env.sys.cycle < deadline) env.wait_cycles(1);
  if (env.match.failed_entries[0] == 0) bs_tb_log::fatal("no error response to the second entry");
  bs_tb_log::info($sformatf("entry error response at cycle %0d after %0d records", env.sys.cycle,
                            env.scoreboard.completed[0]));
  env.wait_cycles(8);
  env.regs.sread(0, SREG_RING_STATUS, status);
  if (env.scoreboard.completed[0] != 2)
    bs_tb_log::error($sformatf("stimulus: %0d records written by the time RING_STATUS was read",
                               env.scoreboard.completed[0]));
  if (status[25] !== 1'b1)
    bs_tb_log::error($sformatf("RING_STATUS %h right after the entry's error response, bit 25 clear",
                               status));
  expect_sreg(env, 0, SREG_ERR_STATUS, 32'(1 << ERR_BUS), "after the entry's error response");
  env.regs.sread(0, SREG_IRQ_STATUS, status);
  if (status[IRQ_ERROR] !== 1'b1)
    bs_tb_log::error($sformatf("IRQ_STATUS %h without ERROR after the entry's error response",
                               status));
  env.regs.bs_stream_stats(0, stats);
  if (stats.match_drop_bus != 1 || stats.drop[DROP_BUS_ERROR] != 0)
    bs_tb_log::error($sformatf("STAT_MATCH_DROP_BUS %0d and STAT_DROP_BUS_ERROR %0d, expected 1 and 0",
                               stats.match_drop_bus, stats.drop[DROP_BUS_ERROR]));

  // The halt lasts until the output epoch changes
  wait_stream_quiet(env, 0, 2, 400_000);
  env.wait_cycles(5000);
  env.regs.sread(0, SREG_RING_STATUS, status);
  if (status[25] !== 1'b1)
    bs_tb_log::error($sformatf("RING_STATUS %h with the stream halted and quiet, bit 25 clear",
                               status));
  env.regs.swrite(0, SREG_ERR_STATUS, 32'h1F);
  env.regs.swrite(0, SREG_IRQ_STATUS, 32'((1 << IRQ_FRAME_DONE) | (1 << IRQ_ERROR)));
  env.irq_monitor.manual[0] = 1'b0;
  env.configure(0, env.cfg[0].copy());
  send_moving(env, 0, "texture", 7300, 1, 2.0, 2);
  wait_stream_quiet(env, 0, 3, 400_000);
  env.regs.sread(0, SREG_RING_STATUS, status);
  if (status[25] !== 1'b0)
    bs_tb_log::error($sformatf("RING_STATUS %h after the re-arm, bit 25 still set", status));
  if (env.scoreboard.acked[0] != 3)
    bs_tb_log::error($sformatf("%0d records acknowledged, expected one per frame",
                               env.scoreboard.acked[0]));
  env.finish();
endtask
