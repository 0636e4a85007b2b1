// HALT against dispatch in the same cycle, and long write stalls with matching on

// Set once STATUS.IDLE has read 1 under HALT, until firmware clears HALT
static bit halted_idle;
static longint unsigned halted_idle_cycle;

// Smallest line period of the ingress contract for streams of one width
static function automatic int smallest_line_period(bs_tb_env env, int width, int streams);
  int lanes = env.build.det_lanes;
  int row_cycles = (width + lanes - 1) / lanes + (lanes == 2 ? 16 : 29);
  int period = width;
  if (streams * row_cycles > period) period = streams * row_cycles;
  if ((width + 2 * row_cycles + 24 + 5) / 6 > period) period = (width + 2 * row_cycles + 24 + 5) / 6;
  return period;
endfunction

// Nothing may start on AW or W once IDLE has read 1 with HALT set
static task automatic watch_halted_axi(bs_tb_env env);
  forever begin
    @(negedge env.sys.clk);
    if (!halted_idle) continue;
    if (env.axi_vif.awvalid === 1'b1 || env.axi_vif.wvalid === 1'b1) begin
      bs_tb_log::error($sformatf(
                       "AXI %s at cycle %0d with HALT set, after IDLE read 1 at cycle %0d",
                       env.axi_vif.awvalid === 1'b1 ? "awvalid" : "wvalid",
                       env.sys.cycle,
                       halted_idle_cycle
                       ));
      halted_idle = 1'b0;
    end
  end
endtask

// One round: CTRL = 0, then HALT 0 to 2 cycles later, then STATUS back to back from the
// cycle after the HALT write's access phase until IDLE, and for 80 cycles more
static task automatic halt_round(bs_tb_env env, output bit raced);
  logic [31:0] value;
  bit slverr;
  bit reported = 1'b0;
  longint unsigned halt_access;
  longint unsigned deadline;
  env.apb.lock.get(1);
  halted_idle = 1'b0;
  env.apb.transfer_held(1'b1, REG_CTRL, 32'h0, 1, value, slverr);
  env.apb.transfer_held(1'b1, REG_CTRL, 32'h1, $urandom_range(2, 0), value, slverr);
  halt_access = env.apb.access_cycle;
  deadline = env.sys.cycle + 20_000;

  do begin
    env.apb.transfer_held(1'b0, REG_STATUS, 32'h0, 0, value, slverr);
    if (env.sys.cycle > deadline) bs_tb_log::fatal("IDLE never rose under HALT");
  end while (value[0] !== 1'b1);
  halted_idle_cycle = env.apb.access_cycle;
  halted_idle = 1'b1;
  if (env.mem.outstanding != 0 || !env.mem.quiet())
    bs_tb_log::error($sformatf("IDLE read 1 at cycle %0d with %0d bursts outstanding",
                               halted_idle_cycle, env.mem.outstanding));

  // The dispatch pulse follows its decision by one cycle
  raced = admission.last_dispatch == halt_access + 1;

  while (env.sys.cycle < halted_idle_cycle + 80) begin
    env.apb.transfer_held(1'b0, REG_STATUS, 32'h0, 0, value, slverr);
    if (value[0] !== 1'b1 && !reported) begin
      bs_tb_log::error($sformatf(
                       "STATUS.IDLE read 0 at cycle %0d with HALT set, after 1 at cycle %0d (HALT write access phase at cycle %0d)",
                       env.apb.access_cycle,
                       halted_idle_cycle,
                       halt_access
                       ));
      reported = 1'b1;
    end
  end
  env.apb.lock.put(1);
endtask

// Two streams at twice their smallest line period, with HALT set and cleared all along.
// +match turns matching on.
static task automatic test_halt_idle_race(bs_tb_env env);
  int rounds = 0;
  int races = 0;
  int frames = 10;
  env.reset_dut();
  void'($value$plusargs("frames=%d", frames));
  for (int k = 0; k < 2; k++) begin
    bs_tb_stream_cfg cfg = std_cfg(env, k, 64, 48, 2);
    cfg.line_period = 2 * smallest_line_period(env, 64, 2);
    cfg.max_pts = 12;
    env.allow_drop[k][DROP_DEADLINE] = 1'b1;
    env.allow_drop[k][DROP_RING_FULL] = 1'b1;
    env.allow_drop[k][DROP_STALE] = 1'b1;
    env.configure(k, cfg);
  end
  for (int f = 0; f < frames; f++) begin
    for (int k = 0; k < 2; k++)
      env.send_frame(k, dotted_frame(env, 64, 48, 4000 + k, 1.0 * real'(f), 8),
                     frame_gap(env.cfg[k]));
  end
  fork
    watch_halted_axi(env);
  join_none

  // Rounds until both cameras are done
  while (env.cameras[0].frames_started == 0) env.wait_cycles(10);
  while (env.cameras[0].pending > 0 || env.cameras[1].pending > 0) begin
    bit raced;
    halt_round(env, raced);
    rounds++;
    races += raced;
    env.wait_cycles($urandom_range(200, 20));
  end
  halted_idle = 1'b0;
  env.regs.set_halt(1'b0);
  bs_tb_log::info($sformatf("RACE %0d HALT writes, %0d with a dispatch decided in their access phase",
                            rounds, races));
  if (races == 0) bs_tb_log::error("no HALT write met a dispatch decided in its access phase");
  env.finish();
endtask

// Records and entries of one matching stream against a write stall of five frame times,
// then new output settings. +stall_b holds only BVALID low, for +stall_cycles.
static task automatic test_match_write_stall(bs_tb_env env);
  bs_tb_stream_cfg first;
  bs_tb_stream_cfg second;
  bs_tb_stats stats;
  logic [31:0] value;
  bit b_only = $test$plusargs("stall_b");
  string held = "awready and wready";
  int line_period = 206;
  int frame_cycles = 34 * line_period;
  int stall_cycles = 5 * frame_cycles;
  int old_epoch;
  int new_epoch;
  int waiting = 0;
  int new_records = 0;
  int new_entries = 0;
  int dones_after = 0;
  longint unsigned deadline;
  longint unsigned released;
  longint unsigned switched = 0;
  longint unsigned last_commit = 0;
  longint unsigned last_entry = 0;
  longint unsigned start;
  int clear_cycles;
  bit waiting_frames[int];
  longint unsigned write_cycles = 0;
  longint unsigned bound;
  void'($value$plusargs("stall_cycles=%d", stall_cycles));
  if (b_only) held = "bvalid";
  env.reset_dut();
  env.allow_drop[0][DROP_DEADLINE] = 1'b1;
  env.allow_drop[0][DROP_STALE] = 1'b1;
  first = match_cfg(env, 0, 64, 32, 1);
  first.upright = 1'b1;
  first.line_period = line_period;
  first.max_pts = 1;
  first.match_radius = 32;
  env.configure(0, first);
  for (int f = 0; f < 7; f++)
    env.send_frame(0, dotted_frame(env, 64, 32, 4100, 1.0 * real'(f), 6), 2 * line_period);

  // Stall once the second frame's record is acknowledged
  deadline = env.sys.cycle + 4 * frame_cycles;
  while (env.scoreboard.acked[0] < 2) begin
    env.wait_cycles(1);
    if (env.sys.cycle > deadline) bs_tb_log::fatal("stream 0 wrote no record of its second frame");
  end
  bs_tb_log::info($sformatf("STALL of %s for %0d cycles from cycle %0d", held, stall_cycles,
                            env.sys.cycle));
  env.mem.stall(stall_cycles, !b_only, !b_only, b_only);
  env.wait_cycles(stall_cycles);
  released = env.sys.cycle;

  // New ring and match ring
  second = first.copy();
  second.place(0, 1);
  bs_tb_match_scoreboard::place(second);
  env.regs.sread(0, SREG_EPOCH, value);
  old_epoch = int'(value[9:8]);
  env.configure(0, second);
  for (int f = 7; f < 10; f++)
    env.send_frame(0, dotted_frame(env, 64, 32, 4100, 1.0 * real'(f), 6), 2 * line_period);

  // Output epoch, polled until it moves
  new_epoch = (old_epoch + 1) % 4;
  deadline = env.sys.cycle + 6 * frame_cycles;
  while (switched == 0 && env.sys.cycle < deadline) begin
    env.wait_cycles(16);
    env.regs.sread(0, SREG_EPOCH, value);
    if (int'(value[9:8]) == new_epoch) switched = env.sys.cycle;
  end
  if (switched == 0)
    bs_tb_log::error($sformatf("output epoch still %0d at cycle %0d, %0d cycles after the arm",
                               value[9:8], env.sys.cycle, 6 * frame_cycles));

  // Every committed record gets its entry or a drop count
  deadline = env.sys.cycle + 4 * frame_cycles;
  env.wait_cameras();
  forever begin
    env.regs.bs_stream_stats(0, stats);
    if (env.match.settled(0, stats) || env.sys.cycle > deadline) break;
    env.wait_cycles(500);
  end
  if (!env.match.settled(0, stats))
    bs_tb_log::error($sformatf(
                     "stream 0 at cycle %0d: %0d records committed, %0d entries written, %0d dropped, %0d not stored",
                     env.sys.cycle,
                     env.match.matching_commits[0],
                     stats.match_entries,
                     stats.match_dropped(),
                     stats.match_not_stored
                     ));
  env.drain(60_000);
  env.check_accounting(0, 1'b1);
  bs_tb_log::info($sformatf("stream 0: %s", env.last_stats[0].sprint()));

  // Switch within the bound of the specification, counted from the later of the last
  // record of the old settings and the start of the first frame of the new ones
  foreach (env.match.committed[0][i]) begin
    bs_tb_match_record item = env.match.committed[0][i];
    if (second.in_ring(item.record.addr)) new_records++;
    else if (item.cycle > last_commit) last_commit = item.cycle;
  end
  start = env.cameras[0].history.size() > 7 ? env.cameras[0].history[7].sof_cycle : last_commit;
  if (start < last_commit) start = last_commit;
  foreach (env.match.written[0][i]) begin
    bs_tb_match_entry entry = env.match.written[0][i];
    if (entry.addr >= 64'(second.match_base)) new_entries++;
    else begin
      if (entry.b_cycle > start) begin
        waiting++;
        waiting_frames[entry.frame_num()] = 1'b1;
      end
      if (entry.b_cycle > last_entry) begin
        last_entry = entry.b_cycle;
        write_cycles = entry.b_cycle - entry.w_cycle + 16;
      end
    end
  end
  // Frames whose queries wait after a stall also wait for a region to be cleared, one head
  // per cycle (Matcher, Load contract), which the interface's bound leaves out
  clear_cycles = (1 << ($clog2(env.build.max_width / 32 + 2) +
                        $clog2(env.build.max_height / 32 + 2))) + 1;
  bound = start + 64'((first.match_visit + 16) * waiting) +
      64'(clear_cycles * waiting_frames.size()) + write_cycles + 64;
  bs_tb_log::info($sformatf(
                  "STALL released at cycle %0d, last record of the old settings at %0d, first new frame at %0d, %0d queries of %0d frames waiting, switch seen at %0d, bound %0d",
                  released,
                  last_commit,
                  start,
                  waiting,
                  waiting_frames.size(),
                  switched,
                  bound
                  ));
  if (switched != 0 && switched > bound)
    bs_tb_log::error($sformatf("output settings switched at cycle %0d, after the bound %0d",
                               switched, bound));
  if (new_records == 0 || new_entries == 0)
    bs_tb_log::error($sformatf("the new rings took %0d records and %0d entries", new_records,
                               new_entries));
  if (env.match.written[0].size() != env.match.matching_commits[0])
    bs_tb_log::error($sformatf("%0d match entries written for %0d records committed",
                               env.match.written[0].size(), env.match.matching_commits[0]));
  foreach (env.match.dones[0][d]) if (env.match.dones[0][d].cleared > released) dones_after++;
  if (dones_after == 0) bs_tb_log::error("no MATCH_DONE after the stall");
  env.end_test();
endtask

// One blob on a flat frame, a pixel further right in every frame, for one record a frame
static function automatic bs_tb_frame lone_blob_frame(int width, int height, int frame_num);
  bs_tb_frame frame = bs_tb_frame::flat(width, height, 90);
  frame.add_blob(real'(width) / 2.0 + real'(frame_num), real'(height) / 2.0, 2.5, 100.0);
  frame.finish();
  return frame;
endfunction

// A stall of B from reset into frame 6. The eight outstanding bursts and the records issued
// behind them hold the one record each of frames 0 to 2 and the first records of frames 3
// and 4, and the record slots fill with the later ones. Frames 0 and 4 share a frame tag,
// so the ledger's frame done of frame 0 also waits for the points of frame 4. After the
// release frame 3 waits for the region of frame 0 while the records of frames 3 and 4 take
// the stream's 16 pending places, and the writer holds the rest of frame 4 until frame 3 is
// inserted. Every committed record must still get its entry, the stream must drain, and a
// record must have waited 500 cycles for room.
static task automatic test_match_stall_tag(bs_tb_env env);
  bs_tb_stream_cfg cfg;
  int line_period = 99;
  int per_frame[int];
  env.reset_dut();
  env.allow_drop[0][DROP_DEADLINE] = 1'b1;
  env.allow_drop[0][DROP_STALE] = 1'b1;
  cfg = match_cfg(env, 0, 64, 32, 1);
  cfg.upright = 1'b1;
  cfg.line_period = line_period;
  cfg.max_pts = 12;
  cfg.ring_size = 512;
  cfg.fit_window();
  cfg.match_size = 512;
  bs_tb_match_scoreboard::place(cfg);
  cfg.match_radius = 32;
  cfg.match_shift = 5;
  cfg.match_visit = 32;
  env.configure(0, cfg);

  // Sparse frames, then dense ones
  env.mem.stall(64'd100_000_000, 1'b0, 1'b0, 1'b1);
  for (int f = 0; f < 3; f++) env.send_frame(0, lone_blob_frame(64, 32, f), line_period);
  for (int f = 3; f < 10; f++) env.send_frame(0, bs_tb_frame::dot_texture(64, 32), line_period);

  // Release six lines into frame 6, once the points of frame 4 have reached the engines
  while (env.cameras[0].frames_started < 7) env.wait_cycles(10);
  env.wait_cycles(6 * line_period);
  env.mem.stall(64'd0, 1'b0, 1'b0, 1'b0);
  bs_tb_log::info($sformatf("STALL of bvalid released at cycle %0d", env.sys.cycle));

  env.finish_checks();
  records_per_frame(env, 0, per_frame);
  foreach (per_frame[f])
    bs_tb_log::info($sformatf("frame %0d: %0d records committed", f, per_frame[f]));
  bs_tb_log::info($sformatf("stream 0: %s", tap_watch.sprint(0)));
  if (tap_watch.longest[0] < 500)
    bs_tb_log::error($sformatf("the longest wait for room was %0d cycles, 500 needed",
                               tap_watch.longest[0]));
  env.end_test();
endtask
