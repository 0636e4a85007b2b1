// Register and ring behaviour that firmware relies on, under traffic

// Window bounds

// Records that fit the window before the first one that leaves it, slots from 0 in order
static function automatic int records_in_window(bs_tb_stream_cfg cfg);
  int count = 0;
  for (int slot = 0; slot < cfg.ring_size; slot++) begin
    longint unsigned addr = cfg.slot_addr(slot);
    if (addr < 64'(cfg.win_base) || addr + REC_BYTES > 64'(cfg.win_limit)) break;
    count++;
  end
  return count;
endfunction

// Each stream meets one edge of its window exactly. Stream 0 ends on the limit, stream 1
// 16 bytes short of it, stream 2 crosses a 4 GB boundary with an unaligned limit above
// it, and stream 3 sits above a 4 GB boundary with its base 8 bytes below it. A window
// check on the low word alone or on a burst's last beat gives other counts.
static task automatic test_window_bounds(bs_tb_env env);
  int expected[4];
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 128, 64, env.build.num_streams);
    cfg.ring_size = 16;
    case (k)
      0: begin
        cfg.fit_window();
        cfg.win_limit = cfg.ring_base + 40'(5 * REC_BYTES);
      end
      1: begin
        cfg.fit_window();
        cfg.win_limit = cfg.ring_base + 40'(5 * REC_BYTES - 16);
      end
      2: begin
        cfg.ring_base = 40'h81_0000_0000 - 40'(3 * REC_BYTES);
        cfg.win_base  = cfg.ring_base;
        cfg.win_limit = 40'h81_0000_0000 + 40'(4 * REC_BYTES + 8);
      end
      default: begin
        cfg.ring_base = 40'h82_0000_0000;
        cfg.win_base  = 40'h81_FFFF_FFF8;
        cfg.win_limit = cfg.ring_base + 40'(3 * REC_BYTES);
      end
    endcase
    expected[k] = records_in_window(cfg);
    env.allow_drop[k][DROP_WINDOW]    = 1'b1;
    env.allow_drop[k][DROP_DEADLINE]  = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.configure(k, cfg);
    bs_tb_log::info($sformatf("stream %0d window %h..%h, ring %h: %0d records expected", k,
                              cfg.win_base, cfg.win_limit, cfg.ring_base, expected[k]));
  end
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 1100 + k, 2);
  env.finish_checks();

  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stats stats = env.last_stats[k];
    logic [31:0] prod;
    env.regs.sread(k, SREG_RING_PROD, prod);
    if (stats.admitted <= expected[k])
      bs_tb_log::error($sformatf("stream %0d admitted %0d points, too few to pass its window",
                                 k, stats.admitted));
    if (stats.emitted != expected[k])
      bs_tb_log::error($sformatf("stream %0d emitted %0d records, its window holds %0d", k,
                                 stats.emitted, expected[k]));
    if (int'(prod[15:0]) != expected[k])
      bs_tb_log::error($sformatf("stream %0d RING_PROD %h, expected index %0d", k, prod,
                                 expected[k]));
    if (stats.drop[DROP_WINDOW] == 0) bs_tb_log::error($sformatf("stream %0d no WINDOW drop", k));
    if (env.irq_monitor.errors_seen[k][ERR_WINDOW] != 1'b1)
      bs_tb_log::error($sformatf("stream %0d no window error interrupt", k));
  end
  env.end_test();
endtask

// Ring threshold with a slow consumer

// Take the oldest records of a ring until `keep` are left, then write the consumer index
static task automatic pop_leaving(bs_tb_env env, int stream, inout int consumer, input int keep);
  bs_tb_stream_cfg cfg = env.cfg[stream];
  int modulus = 2 * int'(cfg.ring_size);
  logic [31:0] prod;
  int fill;
  int last;
  env.regs.sread(stream, SREG_RING_PROD, prod);
  fill = (int'(prod[15:0]) - consumer + modulus) % modulus;
  if (fill <= keep) return;
  last = (consumer + fill - keep) % modulus;
  env.ring_monitor.pop_range(stream, cfg, consumer, last);
  consumer = last;
  env.regs.swrite(stream, SREG_RING_CONS, {14'h0, prod[17:16], 16'(consumer)});

  // The fill level follows the indices two cycles later
  env.wait_cycles(8);
endtask

static task automatic ring_level(bs_tb_env env, int stream, output int fill, output bit full);
  logic [31:0] status;
  env.regs.sread(stream, SREG_RING_STATUS, status);
  fill = int'(status[16:0]);
  full = status[24];
endtask

static task automatic thresh_bit(bs_tb_env env, int stream, output bit value);
  logic [31:0] status;
  env.regs.sread(stream, SREG_IRQ_STATUS, status);
  value = status[IRQ_RING_THRESH];
endtask

// Clear the bit, then read it back once the level has had time to set it again
static task automatic clear_thresh(bs_tb_env env, int stream, output bit value);
  env.regs.swrite(stream, SREG_IRQ_STATUS, 32'h7);
  env.wait_cycles(8);
  thresh_bit(env, stream, value);
endtask

static task automatic wait_stream_quiet(bs_tb_env env, int stream, int frames, longint unsigned timeout);
  longint unsigned deadline = env.sys.cycle + timeout;
  env.cameras[stream].wait_idle();
  forever begin
    bs_tb_stats stats;
    env.regs.bs_stream_stats(stream, stats);
    if (stats.frames >= frames && stats.in_flight() == 0) return;
    if (env.sys.cycle > deadline) begin
      bs_tb_log::error($sformatf("stream %0d not done with %0d frames: %s", stream, frames,
                                 stats.sprint()));
      return;
    end
    env.wait_cycles(1000);
  end
endtask

// Stream 0 has a ring of 6 with a threshold of 4 and is read only by this test. Its first
// frame is capped at 6 points, because points that find the ring full wait in their queues
// for as long as their rows are kept, and with the camera stopped that is indefinitely.
// Stream 1 has RING_THRESH 0 and is never read, so its bit must stay clear while its ring
// is full.
static task automatic test_ring_thresh(bs_tb_env env);
  localparam int Size = 6;
  localparam int Thresh = 4;
  bs_tb_stream_cfg cfg;
  int consumer = 0;
  int fill;
  int popped_before;
  int handled = 0;
  int quiet_polls = 0;
  bit full;
  bit value;
  bit above = 1'b0;
  env.reset_dut();
  for (int k = 0; k < 2; k++) begin
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.allow_drop[k][DROP_DEADLINE]  = 1'b1;
  end
  env.irq_monitor.manual[0] = 1'b1;
  env.ring_monitor.drain[0] = 1'b0;
  env.ring_monitor.drain[1] = 1'b0;
  cfg = std_cfg(env, 0, 128, 64, 2);
  cfg.ring_size = Size;
  cfg.ring_thresh = Thresh;
  cfg.max_pts = Size;
  cfg.fit_window();
  env.configure(0, cfg);
  cfg = std_cfg(env, 1, 128, 64, 2);
  cfg.ring_size = 4;
  cfg.ring_thresh = 0;
  cfg.fit_window();
  env.configure(1, cfg);
  env.regs.swrite(0, SREG_IRQ_ENABLE, 32'h0);

  // Masked: the bit follows the level, irq stays low
  send_generated(env, 0, "texture", 1200);
  send_generated(env, 1, "texture", 1210);
  while (env.cameras[0].pending > 0) begin
    env.wait_cycles(200);
    thresh_bit(env, 0, value);
    if (above && !value) bs_tb_log::error("RING_THRESH clear after the fill reached the threshold");
    env.wait_cycles(16);
    ring_level(env, 0, fill, full);
    if (value && fill < Thresh)
      bs_tb_log::error($sformatf("RING_THRESH set at fill %0d, threshold %0d", fill, Thresh));
    if (fill >= Thresh) above = 1'b1;
    if (env.sys.irq[0] !== 1'b0) bs_tb_log::error("irq[0] high with IRQ_ENABLE 0");
  end
  wait_stream_quiet(env, 0, 1, 400_000);
  ring_level(env, 0, fill, full);
  thresh_bit(env, 0, value);
  bs_tb_log::info($sformatf("ring of stream 0 left at fill %0d, full %0d, RING_THRESH %0d", fill,
                            full, value));
  if (fill != Size || !full)
    bs_tb_log::error($sformatf("stream 0 ring at fill %0d full %0d, expected full at %0d", fill,
                               full, Size));
  if (!value) bs_tb_log::error("RING_THRESH clear with the ring full");
  if (env.sys.irq[0] !== 1'b0) bs_tb_log::error("irq[0] high with IRQ_ENABLE 0");
  begin
    bs_tb_stats stats;
    env.regs.bs_stream_stats(0, stats);
    if (stats.ring_full != 1)
      bs_tb_log::error($sformatf("STAT_RING_FULL %0d after the ring filled once", stats.ring_full));
  end

  // Unmasked: the level holds the bit through W1C until the ring drops below the threshold
  env.regs.swrite(0, SREG_IRQ_ENABLE, 32'(1 << IRQ_RING_THRESH));
  env.wait_cycles(4);
  if (env.sys.irq[0] !== 1'b1) bs_tb_log::error("irq[0] low with RING_THRESH set and enabled");
  clear_thresh(env, 0, value);
  if (!value) bs_tb_log::error("RING_THRESH cleared at fill 6");
  pop_leaving(env, 0, consumer, Thresh);
  ring_level(env, 0, fill, full);
  if (fill != Thresh || full)
    bs_tb_log::error($sformatf("fill %0d full %0d after popping to %0d", fill, full, Thresh));
  clear_thresh(env, 0, value);
  if (!value) bs_tb_log::error($sformatf("RING_THRESH cleared at fill %0d", Thresh));
  if (env.sys.irq[0] !== 1'b1) bs_tb_log::error("irq[0] low at the threshold");
  pop_leaving(env, 0, consumer, Thresh - 1);
  clear_thresh(env, 0, value);
  if (value) bs_tb_log::error($sformatf("RING_THRESH still set at fill %0d", Thresh - 1));
  env.wait_cycles(4);
  if (env.sys.irq[0] !== 1'b0) bs_tb_log::error("irq[0] high below the threshold");
  env.wait_cycles(2000);
  thresh_bit(env, 0, value);
  if (value) bs_tb_log::error("RING_THRESH set again with no new record");

  // Stream 1 never reaches a threshold of 0
  thresh_bit(env, 1, value);
  ring_level(env, 1, fill, full);
  bs_tb_log::info($sformatf("ring of stream 1 at fill %0d, full %0d", fill, full));
  if (!full) bs_tb_log::error("stream 1 ring never filled");
  if (value || env.irq_monitor.thresh_irqs[1] != 0)
    bs_tb_log::error("RING_THRESH of stream 1 set with RING_THRESH 0");

  // Interrupt-driven consumer over several wraps, leaving three records each time. The
  // re-arm keeps the ring, so the indices run on.
  popped_before = env.scoreboard.popped[0];
  cfg = env.cfg[0].copy();
  cfg.max_pts = 1000;
  env.configure(0, cfg);
  env.regs.swrite(0, SREG_IRQ_ENABLE, 32'(1 << IRQ_RING_THRESH));
  send_generated(env, 0, "texture", 1220, 3);
  forever begin
    env.wait_cycles(20);
    if (env.sys.irq[0] !== 1'b1) begin
      bs_tb_stats stats;
      quiet_polls++;
      if (env.cameras[0].pending > 0 || quiet_polls % 100 != 0) continue;
      env.regs.bs_stream_stats(0, stats);
      if (stats.frames >= 4 && stats.in_flight() == 0 && env.sys.irq[0] !== 1'b1) break;
      if (env.sys.cycle > 4_000_000) begin
        bs_tb_log::error($sformatf("stream 0 not done under the slow consumer: %s", stats.sprint()));
        break;
      end
      continue;
    end
    handled++;
    ring_level(env, 0, fill, full);
    if (fill < Thresh)
      bs_tb_log::error($sformatf("irq[0] with fill %0d below the threshold", fill));
    thresh_bit(env, 0, value);
    if (!value) bs_tb_log::error("irq[0] high without RING_THRESH");
    pop_leaving(env, 0, consumer, Thresh - 1);
    clear_thresh(env, 0, value);
    env.wait_cycles(16);
    ring_level(env, 0, fill, full);
    if (value && fill < Thresh)
      bs_tb_log::error($sformatf("RING_THRESH set again while the fill stayed at %0d", fill));
  end
  ring_level(env, 0, fill, full);
  thresh_bit(env, 0, value);
  if (value != (fill >= Thresh))
    bs_tb_log::error($sformatf("RING_THRESH %0d at fill %0d after the last frame", value, fill));
  bs_tb_log::info($sformatf("%0d threshold interrupts handled, %0d records taken over %0d wraps",
                            handled, env.scoreboard.popped[0] - popped_before,
                            (env.scoreboard.popped[0] - popped_before) / Size));
  if (env.scoreboard.popped[0] - popped_before < 4 * Size)
    bs_tb_log::error("the interrupt-driven consumer took fewer than four ring lengths");

  // Hand both rings back to the ring reader for the end of the test
  pop_leaving(env, 0, consumer, 0);
  env.irq_monitor.manual[0] = 1'b0;
  env.irq_monitor.set_enable(0, 3'b111);
  env.ring_monitor.drain[0] = 1'b1;
  env.ring_monitor.drain[1] = 1'b1;
  env.finish();
endtask

// Statistics clear and snapshots

static task automatic read_snapshot(bs_tb_env env, int stream, output logic [31:0] value[16]);
  for (int i = 0; i < 16; i++) env.regs.sread(stream, SREG_STAT_CANDIDATES + 4 + 4 * i, value[i]);
endtask

// Stream 0 clears its statistics between frames while the others are in mid-frame. The
// totals that firmware keeps across the clear must still match the model at the end.
static task automatic test_stat_clear(bs_tb_env env);
  bs_tb_stats earlier;
  bs_tb_stats later;
  logic [31:0] held[16];
  logic [31:0] again[16];
  logic [31:0] value;
  logic [31:0] live;
  logic [31:0] cycles[2];
  logic [31:0] busy[2][4];
  longint unsigned busy_total = 0;
  env.reset_dut();
  configure_all(env, 128, 64);
  for (int k = 1; k < env.build.num_streams; k++) send_generated(env, k, "texture", 1300 + k, 3);
  send_generated(env, 0, "texture", 1300);
  wait_stream_quiet(env, 0, 1, 400_000);
  if (env.cameras[1].pending == 0) bs_tb_log::error("stream 1 idle at the clear");

  // Clear one stream, the others keep counting
  env.regs.bs_stream_stats(1, earlier);
  env.regs.bs_stream_stats_clear(0);
  bs_tb_log::info($sformatf("stream 0 cleared at cycle %0d, totals %s", env.sys.cycle,
                            env.regs.cleared[0].sprint()));
  if (env.regs.cleared[0].candidates == 0) bs_tb_log::error("stream 0 counted nothing before the clear");
  read_snapshot(env, 0, held);
  foreach (held[i])
    if (held[i] !== 32'h0)
      bs_tb_log::error($sformatf("stream 0 snapshot %h reads %0d after STAT_CLEAR",
                                 SREG_STAT_CANDIDATES + 4 + 4 * i, held[i]));
  env.regs.sread(0, SREG_STAT_CANDIDATES, value);
  if (value !== 32'h0) bs_tb_log::error($sformatf("stream 0 STAT_CANDIDATES %0d after STAT_CLEAR", value));
  read_snapshot(env, 0, held);
  foreach (held[i])
    if (held[i] !== 32'h0)
      bs_tb_log::error($sformatf("stream 0 counter %h reads %0d after STAT_CLEAR while idle",
                                 SREG_STAT_CANDIDATES + 4 + 4 * i, held[i]));
  env.regs.bs_stream_stats(1, later);
  if (later.candidates < earlier.candidates || later.admitted < earlier.admitted ||
      later.emitted < earlier.emitted || later.frames < earlier.frames)
    bs_tb_log::error($sformatf("stream 1 counters went back at the clear of stream 0: %s, then %s",
                               earlier.sprint(), later.sprint()));

  // A snapshot holds until the next STAT_CANDIDATES read, however much is counted meanwhile
  env.regs.sread(2, SREG_STAT_CANDIDATES, live);
  read_snapshot(env, 2, held);
  env.wait_cycles(20000);
  read_snapshot(env, 2, again);
  foreach (held[i])
    if (again[i] !== held[i])
      bs_tb_log::error($sformatf("stream 2 snapshot %h moved from %0d to %0d without a new snapshot",
                                 SREG_STAT_CANDIDATES + 4 + 4 * i, held[i], again[i]));
  env.regs.sread(2, SREG_STAT_CANDIDATES, value);
  read_snapshot(env, 2, again);
  if (value == live) bs_tb_log::error("stream 2 found no candidate while its snapshot was held");
  if (again[0] < held[0] || again[15] < held[15])
    bs_tb_log::error("stream 2 counters went back between snapshots");

  // ENG_BUSY holds the values of the last CYCLES read
  env.regs.read(REG_CYCLES, cycles[0]);
  for (int e = 0; e < env.build.num_engines; e++) env.regs.read(REG_ENG_BUSY + 4 * e, busy[0][e]);
  env.wait_cycles(20000);
  for (int e = 0; e < env.build.num_engines; e++) begin
    env.regs.read(REG_ENG_BUSY + 4 * e, value);
    if (value !== busy[0][e])
      bs_tb_log::error($sformatf("ENG_BUSY[%0d] moved from %0d to %0d without a CYCLES read", e,
                                 busy[0][e], value));
  end
  env.regs.read(REG_CYCLES, cycles[1]);
  for (int e = 0; e < env.build.num_engines; e++) begin
    env.regs.read(REG_ENG_BUSY + 4 * e, busy[1][e]);
    if (busy[1][e] < busy[0][e] || busy[1][e] - busy[0][e] > cycles[1] - cycles[0])
      bs_tb_log::error($sformatf("ENG_BUSY[%0d] from %0d to %0d over %0d cycles", e, busy[0][e],
                                 busy[1][e], cycles[1] - cycles[0]));
    busy_total += longint'(busy[1][e] - busy[0][e]);
  end
  if (busy_total == 0) bs_tb_log::error("no engine busy during traffic");

  // Stream 0 goes on from zero
  send_generated(env, 0, "texture", 1310, 2);
  env.finish();
endtask

// Action registers and read-only writes with live values

static task automatic expect_write(bs_tb_env env, int stream, int offset, logic [31:0] data,
                                   logic [3:0] strobe, bit slverr_expected);
  bit slverr;
  env.regs.write_raw(stream_reg(stream, offset), data, strobe, slverr);
  if (slverr != slverr_expected)
    bs_tb_log::error($sformatf("write of %h to stream %0d register %h with strobes %b: pslverr %0d",
                               data, stream, offset, strobe, slverr));
endtask

static task automatic expect_sreg(bs_tb_env env, int stream, int offset, logic [31:0] expected,
                                  string what);
  logic [31:0] value;
  env.regs.sread(stream, offset, value);
  if (value !== expected)
    bs_tb_log::error($sformatf("stream %0d register %h reads %h %s, expected %h", stream, offset,
                               value, what, expected));
endtask

// Stream 0 runs a frame into a window of three records, so that FRAME_DONE, ERROR and the
// window error bit are set and the counters hold values. With the stream quiet, action
// writes whose byte 0 strobe is low must act as writes of zero, and writes to read-only
// registers must change nothing. The matcher takes every frame done, so MATCH_DONE is set
// too although the stream does not match.
static task automatic test_apb_actions(bs_tb_env env);
  localparam logic [3:0] IrqSet = 4'b1101;
  bs_tb_stream_cfg cfg;
  bs_tb_stats first;
  bs_tb_stats second;
  logic [31:0] prod;
  logic [31:0] epoch;
  int read_only[5] = '{SREG_EPOCH, SREG_RING_PROD, SREG_RING_STATUS, SREG_RING_FINAL, SREG_THRESHOLD};
  env.reset_dut();
  env.allow_drop[0][DROP_WINDOW] = 1'b1;
  env.irq_monitor.manual[0] = 1'b1;
  cfg = std_cfg(env, 0, 128, 64, 1);
  cfg.fit_window();
  cfg.win_limit = cfg.ring_base + 40'(3 * REC_BYTES);
  env.configure(0, cfg);
  env.regs.swrite(0, SREG_IRQ_ENABLE, 32'h0);
  send_generated(env, 0, "texture", 1400);
  wait_stream_quiet(env, 0, 1, 400_000);
  expect_sreg(env, 0, SREG_IRQ_STATUS, 32'(IrqSet), "after a frame with window drops");
  expect_sreg(env, 0, SREG_ERR_STATUS, 32'(1 << ERR_WINDOW), "after a frame with window drops");

  // W1C: a byte whose strobe is low clears nothing
  expect_write(env, 0, SREG_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1110, 1'b0);
  expect_write(env, 0, SREG_ERR_STATUS, 32'hFFFF_FFFF, 4'b1110, 1'b0);
  expect_sreg(env, 0, SREG_IRQ_STATUS, 32'(IrqSet), "after W1C with byte 0 not strobed");
  expect_sreg(env, 0, SREG_ERR_STATUS, 32'(1 << ERR_WINDOW), "after W1C with byte 0 not strobed");

  // W1C of one bit leaves the others
  expect_write(env, 0, SREG_IRQ_STATUS, 32'(1 << IRQ_FRAME_DONE), 4'b0001, 1'b0);
  expect_sreg(env, 0, SREG_IRQ_STATUS, 32'(IrqSet & ~(1 << IRQ_FRAME_DONE)),
              "after W1C of FRAME_DONE");
  expect_write(env, 0, SREG_ERR_STATUS, 32'(1 << ERR_WINDOW), 4'b0001, 1'b0);
  expect_sreg(env, 0, SREG_ERR_STATUS, 32'h0, "after W1C of the window bit");
  expect_sreg(env, 0, SREG_IRQ_STATUS, 32'(IrqSet & ~(1 << IRQ_FRAME_DONE)),
              "after W1C of ERR_STATUS");
  expect_write(env, 0, SREG_IRQ_STATUS, 32'(1 << IRQ_ERROR), 4'b0001, 1'b0);
  expect_sreg(env, 0, SREG_IRQ_STATUS, 32'(1 << IRQ_MATCH_DONE), "after W1C of ERROR");
  expect_write(env, 0, SREG_IRQ_STATUS, 32'(1 << IRQ_MATCH_DONE), 4'b0001, 1'b0);
  expect_sreg(env, 0, SREG_IRQ_STATUS, 32'h0, "after W1C of MATCH_DONE");
  if (env.sys.irq[0] !== 1'b0) bs_tb_log::error("irq[0] high with IRQ_ENABLE 0");

  // STAT_CLEAR without byte 0, and writes to read-only registers, change nothing
  env.regs.bs_stream_stats(0, first);
  env.regs.sread(0, SREG_RING_PROD, prod);
  env.regs.sread(0, SREG_EPOCH, epoch);
  expect_write(env, 0, SREG_STAT_CLEAR, 32'hFFFF_FFFF, 4'b1110, 1'b0);
  for (int offset = SREG_STAT_CANDIDATES; offset <= SREG_STAT_LAST; offset += 4)
    expect_write(env, 0, offset, 32'h0, 4'hF, 1'b1);
  foreach (read_only[i]) expect_write(env, 0, read_only[i], 32'h0, 4'hF, 1'b1);
  env.regs.bs_stream_stats(0, second);
  if (second.sprint() != first.sprint())
    bs_tb_log::error($sformatf("statistics changed by STAT_CLEAR without byte 0 or read-only writes: %s, then %s",
                               first.sprint(), second.sprint()));
  if (first.emitted != 3 || first.frames != 1)
    bs_tb_log::error($sformatf("stream 0 after one frame: %s", first.sprint()));
  expect_sreg(env, 0, SREG_RING_PROD, prod, "after a write to RING_PROD");
  expect_sreg(env, 0, SREG_EPOCH, epoch, "after a write to EPOCH");

  // ARM without byte 0 arms nothing, so the next frame keeps the epoch
  expect_write(env, 0, SREG_ARM, 32'hFFFF_FFFF, 4'b1110, 1'b0);
  expect_sreg(env, 0, SREG_ARM, 32'h0, "after ARM with byte 0 not strobed");
  send_generated(env, 0, "texture", 1401);
  wait_stream_quiet(env, 0, 2, 400_000);
  expect_sreg(env, 0, SREG_EPOCH, epoch, "after a frame with no arm");
  expect_sreg(env, 0, SREG_RING_PROD, prod, "after a second frame past the window");

  env.irq_monitor.manual[0] = 1'b0;
  env.irq_monitor.set_enable(0, 3'b111);
  env.finish();
endtask

// Ring size changed on the same base

static task automatic expect_ring(bs_tb_env env, int stream, int offset, int epoch, int index,
                                  string what);
  expect_sreg(env, stream, offset, {14'h0, 2'(epoch), 16'(index)}, what);
endtask

// Four arms of stream 0, one frame each: a ring of 12, the same base at size 8, the same
// ring again, and size 8 at a new base. A change of size alone must restart the indices
// like a move and step the ring epoch, and an arm that keeps base and size must keep both.
static task automatic test_ring_resize(bs_tb_env env);
  int sizes[4] = '{12, 8, 8, 8};
  int ring_epochs[4] = '{1, 2, 2, 3};
  int emitted = 0;
  int produced[4];
  int out_epoch[4];
  logic [31:0] value;
  logic [31:0] consumer;
  env.reset_dut();
  for (int arm = 0; arm < 4; arm++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, 0, 128, 64, 1);
    bs_tb_stats stats;
    cfg.ring_size = sizes[arm];
    if (arm == 3) cfg.ring_base = cfg.ring_base + 40'h1000;
    cfg.fit_window();
    env.configure(0, cfg);
    send_generated(env, 0, "texture", 1500 + arm);
    wait_stream_quiet(env, 0, arm + 1, 400_000);
    env.wait_cycles(2000);
    env.regs.bs_stream_stats(0, stats);
    produced[arm] = int'(stats.emitted) - emitted;
    emitted = int'(stats.emitted);
    env.regs.sread(0, SREG_EPOCH, value);
    out_epoch[arm] = int'(value[9:8]);
    bs_tb_log::info($sformatf("arm %0d: ring of %0d at %h, %0d records, output epoch %0d", arm,
                              sizes[arm], cfg.ring_base, produced[arm], out_epoch[arm]));
    if (produced[arm] <= sizes[arm])
      bs_tb_log::error($sformatf("arm %0d wrote %0d records, too few to wrap its ring", arm,
                                 produced[arm]));
    case (arm)
      0: begin
        expect_ring(env, 0, SREG_RING_PROD, ring_epochs[0], produced[0] % 24,
                    "after the first ring");
        expect_ring(env, 0, SREG_RING_FINAL, 0, 0, "after the first ring");
      end
      1: begin
        expect_ring(env, 0, SREG_RING_PROD, ring_epochs[1], produced[1] % 16,
                    "after the size change");
        expect_ring(env, 0, SREG_RING_FINAL, ring_epochs[0], produced[0] % 24,
                    "after the size change");

        // A consumer write of the old ring epoch is ignored
        env.regs.sread(0, SREG_RING_CONS, consumer);
        env.regs.swrite(0, SREG_RING_CONS, {14'h0, 2'(ring_epochs[0]), 16'(consumer[15:0] ^ 16'h1)});
        env.wait_cycles(4);
        expect_sreg(env, 0, SREG_RING_CONS, consumer, "after a write of the old ring epoch");
      end
      2: begin
        expect_ring(env, 0, SREG_RING_PROD, ring_epochs[2], (produced[1] + produced[2]) % 16,
                    "after an arm that keeps the ring");
        expect_ring(env, 0, SREG_RING_FINAL, ring_epochs[0], produced[0] % 24,
                    "after an arm that keeps the ring");
      end
      default: begin
        expect_ring(env, 0, SREG_RING_PROD, ring_epochs[3], produced[3] % 16, "after the move");
        expect_ring(env, 0, SREG_RING_FINAL, ring_epochs[2], (produced[1] + produced[2]) % 16,
                    "after the move");
      end
    endcase
  end
  env.finish();
endtask

// HALT with a ring that software has stalled

// Software moves the consumer index of stream 1 back by a whole ring while the stream has
// points in the engines, so that its finished records find no room in the writer. It then
// recovers as the interface describes: HALT, wait for IDLE, reset the block alone. Under
// HALT the writer must drop the waiting records as RING_FULL, or IDLE never rises.
static task automatic test_halt_stalled(bs_tb_env env);
  logic [31:0] prod;
  longint unsigned deadline;
  longint unsigned halted;
  int modulus;
  int stalled;
  bit idle;
  bs_tb_stats stats;
  env.reset_dut();
  foreach (env.allow_drop[k]) begin
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
  end
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 128, 64, env.build.num_streams);
    if (k == 1) begin
      cfg.weight = 4;
      cfg.ring_size = 16;
      cfg.ring_thresh = 0;
      cfg.fit_window();
    end
    env.configure(k, cfg);
  end
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 1600 + k, 2);

  // Stall stream 1 once it has written a few records
  deadline = env.sys.cycle + 400_000;
  while (env.scoreboard.acked[1] < 6 && env.sys.cycle < deadline) env.wait_cycles(100);
  if (env.scoreboard.acked[1] < 6) bs_tb_log::error("stream 1 wrote too few records to stall");
  env.ring_monitor.drain[1] = 1'b0;
  env.wait_cycles(2 * env.ring_monitor.interval + 200);
  env.regs.sread(1, SREG_RING_PROD, prod);
  modulus = 2 * int'(env.cfg[1].ring_size);
  stalled = (int'(prod[15:0]) - int'(env.cfg[1].ring_size) + modulus) % modulus;
  env.regs.swrite(1, SREG_RING_CONS, {14'h0, prod[17:16], 16'(stalled)});
  bs_tb_log::info($sformatf("stream 1 consumer moved back to %0d at producer %0d, cycle %0d",
                            stalled, prod[15:0], env.sys.cycle));
  env.wait_cycles(4000);

  // Recovery: HALT, IDLE, reset of the block alone
  env.regs.set_halt(1'b1);
  halted = env.sys.cycle;
  deadline = env.sys.cycle + 200_000;
  do begin
    env.wait_cycles(50);
    env.regs.read_idle(idle);
  end while (!idle && env.sys.cycle < deadline);
  if (!idle) bs_tb_log::fatal("IDLE never rose under HALT with a stalled ring");
  bs_tb_log::info($sformatf("IDLE %0d cycles after HALT, %0d bursts outstanding",
                            env.sys.cycle - halted, env.mem.outstanding));
  env.regs.bs_stream_stats(1, stats);
  bs_tb_log::info($sformatf("stream 1 before the reset: %s", stats.sprint()));
  env.regs.sread(1, SREG_RING_PROD, prod);
  bs_tb_log::info($sformatf("stream 1 producer index %0d at IDLE", prod[15:0]));
  env.reset_dut(6, 1'b0);
  env.wait_cameras();
  foreach (env.cameras[k]) env.cameras[k].reset_count();
  env.scoreboard.reset();
  env.model.reset();
  foreach (env.frames_expected[k]) env.frames_expected[k] = 0;
  env.ring_monitor.drain[1] = 1'b1;
  expect_reg(env, REG_CTRL, 32'h0, "CTRL after reset");

  // Clean frames after the reset
  configure_all(env, 128, 64);
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "mixed", 1650 + k);
  env.finish();
endtask

// Ring sizes at the ends of their range

// Rings of 2, 32768, 3 and 32767 records, each with RING_THRESH at 1 or N. At N = 32768 the
// indices count modulo 65536, the whole 16-bit range.
static task automatic test_ring_sizes(bs_tb_env env);
  int sizes[4] = '{2, 32768, 3, 32767};
  int thresholds[4] = '{1, 32768, 3, 1};
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 128, 64, env.build.num_streams);
    cfg.ring_size = sizes[k];
    cfg.ring_thresh = thresholds[k];
    cfg.fit_window();
    env.configure(k, cfg);
  end
  env.ring_monitor.interval = 150;
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 1700 + k, 2);
  env.finish_checks();
  for (int k = 0; k < env.build.num_streams; k++) begin
    int modulus = 2 * sizes[k];
    logic [31:0] value;
    env.regs.sread(k, SREG_RING_PROD, value);
    if (int'(value[15:0]) != int'(env.last_stats[k].emitted) % modulus)
      bs_tb_log::error($sformatf("stream %0d RING_PROD %0d after %0d records on a ring of %0d", k,
                                 value[15:0], env.last_stats[k].emitted, sizes[k]));
    env.regs.sread(k, SREG_RING_STATUS, value);
    if (value[16:0] != 0 || value[24])
      bs_tb_log::error($sformatf("stream %0d RING_STATUS %h with every record read", k, value));
  end
  if (env.scoreboard.popped[0] <= 2 * sizes[0] || env.scoreboard.popped[2] <= 2 * sizes[2])
    bs_tb_log::error("a small ring did not wrap its indices");
  env.end_test();
endtask

// Weight 0, which the scheduler and the writer read as 1
static task automatic test_weight_zero(bs_tb_env env);
  int weights[4] = '{0, 0, 1, 2};
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, stream_width(env, k), 64, env.build.num_streams);
    cfg.weight = weights[k];
    env.configure(k, cfg);
  end
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 1800 + k, 2);
  env.finish();
endtask

// Cameras that stream before the block is configured

// Every camera starts right after reset, before any arm, as an ISP may at boot. Streams 0
// and 1 are armed in the middle of their second frame and streams 2 and 3 once their
// cameras have stopped. The frames before the arm must leave no count, status bit or
// burst, and the frames after it must run as usual.
static task automatic test_boot_streams(bs_tb_env env);
  bs_tb_stats zero = new();
  env.reset_dut();
  for (int k = 0; k < env.build.num_streams; k++) begin
    env.cfg[k] = std_cfg(env, k, 128, 64, env.build.num_streams);
    env.cfg[k].enable = 1'b0;
    env.irq_monitor.set_enable(k, 3'b111);
  end
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "texture", 1900 + k, 2);

  // Halfway through the second frame nothing has been counted or written
  while (!(env.cameras[0].pending == 1 && env.cameras[0].sof_sent)) env.wait_cycles(100);
  env.wait_cycles(32 * env.cfg[0].line_period);
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stats stats;
    env.regs.bs_stream_stats(k, stats);
    if (stats.sprint() != zero.sprint())
      bs_tb_log::error($sformatf("stream %0d counted frames that were never armed: %s", k,
                                 stats.sprint()));
    expect_sreg(env, k, SREG_IRQ_STATUS, 32'h0, "before any arm");
    expect_sreg(env, k, SREG_ERR_STATUS, 32'h0, "before any arm");
    expect_sreg(env, k, SREG_EPOCH, 32'h0, "before any arm");
    expect_sreg(env, k, SREG_RING_PROD, 32'h0, "before any arm");
  end
  if (env.mem.bursts != 0) bs_tb_log::error("bursts written before any arm");

  // Streams 0 and 1 armed in mid-frame, 2 and 3 once their cameras are idle
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 128, 64, env.build.num_streams);
    if (k >= 2) env.cameras[k].wait_idle();
    else if (!(env.cameras[k].busy && env.cameras[k].sof_sent))
      bs_tb_log::error($sformatf("stream %0d camera not in mid-frame at the arm", k));
    env.configure(k, cfg);
  end
  for (int k = 0; k < env.build.num_streams; k++) send_generated(env, k, "mixed", 1950 + k, 2);
  env.finish_checks();
  for (int k = 0; k < env.build.num_streams; k++) begin
    bs_tb_stats stats = env.last_stats[k];
    if (stats.ingress_err != 0 || stats.timing_err != 0 || env.irq_monitor.errors_seen[k] != 0)
      bs_tb_log::error($sformatf("stream %0d errors from frames before its arm: %s, error bits %b",
                                 k, stats.sprint(), env.irq_monitor.errors_seen[k]));
  end
  env.end_test();
endtask
