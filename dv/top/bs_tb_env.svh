// Test environment: the components, reset, configuration, accounting and the end of test

class bs_tb_env;
  bs_tb_build_t build;
  virtual bs_tb_sys_if sys;
  virtual bs_tb_apb_if apb_vif;
  virtual bs_tb_axi_if axi_vif;
  bs_tb_apb apb;
  bs_tb_regs regs;
  bs_tb_camera cameras[4];
  bs_tb_axi_mem mem;
  bs_tb_scoreboard scoreboard;
  bs_tb_ring_monitor ring_monitor;
  bs_tb_irq_monitor irq_monitor;
  bs_tb_model model;
  bs_tb_match_scoreboard match;
  bs_tb_stream_cfg cfg[4];

  string test_name;
  string build_dir;
  string base;
  longint unsigned max_cycles = 2_000_000;
  int seed;
  // Frames each stream should report done, -1 when faults make the count open
  int frames_expected[4];
  int accounting_checks;
  int resets;
  // Bursts outstanding in the cycle rst_n last went low
  int reset_outstanding;
  // EPOCH read before each arm, in arm order
  int arm_start[4][$];
  bit allow_drop[4][NUM_DROPS];
  bs_tb_stats last_stats[4];

  function new(bs_tb_build_t build, virtual bs_tb_sys_if sys, virtual bs_tb_apb_if apb_vif,
               virtual bs_tb_axi_if axi_vif, virtual bs_tb_axis_if axis0,
               virtual bs_tb_axis_if axis1, virtual bs_tb_axis_if axis2,
               virtual bs_tb_axis_if axis3);
    string dir;
    this.build = build;
    this.sys = sys;
    this.apb_vif = apb_vif;
    this.axi_vif = axi_vif;
    sys.rst_n = 1'b0;
    apb = new(apb_vif, sys);
    regs = new(apb);
    cameras[0] = new(0, axis0, sys);
    cameras[1] = new(1, axis1, sys);
    cameras[2] = new(2, axis2, sys);
    cameras[3] = new(3, axis3, sys);
    foreach (cameras[k]) cameras[k].idle();
    mem = new(axi_vif, sys);
    tap_watch = new(mem);
    scoreboard = new(build);
    scoreboard.cameras = cameras;
    mem.scoreboard = scoreboard;
    match = new(build, regs, mem, scoreboard, sys);
    scoreboard.match = match;
    ring_monitor = new(regs, scoreboard, mem, sys, build.num_streams);
    irq_monitor = new(this, regs, sys, build.num_streams);
    foreach (cfg[k]) cfg[k] = new(k);
    foreach (frames_expected[k]) frames_expected[k] = 0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("verbose")) bs_tb_log::verbose = 1;
    if ($value$plusargs("max_cycles=%d", max_cycles)) begin
    end
    dir = bs_tb_getenv("BS_BUILD");
    if (dir == "") dir = "build/tests";
    build_dir = {dir, "/top_files"};
    void'($system({"mkdir -p ", build_dir}));
    base = {build_dir, "/", test_name};
    scoreboard.open_dump(base);
    void'($urandom(seed));
    model = new(build, scoreboard, $test$plusargs("tlm"));
    admission = new(build, scoreboard, model);
    scoreboard.admission = admission;
`ifdef BS_TB_NETLIST
    foreach (admission.streams[k]) begin
      admission.streams[k].exact = 1'b0;
      admission.streams[k].inexact_reason = "no probes in a netlist build";
    end
`endif
    mem.aw_ready_pct = 80;
    mem.w_ready_pct = 80;
    mem.b_lat_min = 1;
    mem.b_lat_max = 64;
    void'($value$plusargs("aw_ready=%d", mem.aw_ready_pct));
    void'($value$plusargs("w_ready=%d", mem.w_ready_pct));
    void'($value$plusargs("b_latency=%d", mem.b_lat_max));
    scoreboard.tlm_checks = model.enabled;
    bs_tb_log::info($sformatf(
                    "test %s seed %0d: %0d streams, %0d engines, orient %0d, octave2 %0d, lanes %0d",
                    test_name,
                    seed,
                    build.num_streams,
                    build.num_engines,
                    build.orient_en,
                    build.octave2_en,
                    build.det_lanes
                    ));
  endfunction

  task wait_cycles(int count);
    repeat (count) @(negedge sys.clk);
  endtask

  task start();
    fork
      check_probes();
      cameras[0].run();
      cameras[1].run();
      cameras[2].run();
      cameras[3].run();
      mem.run();
      ring_monitor.run();
      irq_monitor.run();
      match.run();
      watchdog();
    join_none
  endtask

  // The probes have all started by the first falling edge
  task check_probes();
    int found = 0;
    int wanted = 2 * build.num_streams + 2 * build.num_engines + 2;
    @(negedge sys.clk);
`ifdef BS_TB_NETLIST
    bs_tb_log::info("netlist build: no probes, admission is judged against the model only");
    return;
`endif
    foreach (probe_paths[i]) begin
      bs_tb_log::debug({"probe ", probe_paths[i]});
      if (probe_paths[i].substr(probe_paths[i].len() - 2, probe_paths[i].len() - 1) != "-1")
        found++;
    end
    bs_tb_log::info($sformatf(
                    "%0d probes on the admission, dispatch, credit, record and tap interfaces of bs_top",
                    found));
    if (found != wanted) begin
      foreach (probe_paths[i]) bs_tb_log::info({"probe ", probe_paths[i]});
      bs_tb_log::error($sformatf("%0d probes found, expected %0d", found, wanted));
    end
  endtask

  task watchdog();
    wait (sys.cycle >= max_cycles);
    bs_tb_log::fatal($sformatf("watchdog: %0d cycles", max_cycles));
  endtask

  // Block reset, with the interconnect when asked
  task reset_dut(int cycles = 8, bit with_interconnect = 1'b1);
    read_rej_queue();
    if (sys.rst_n === 1'b1) begin
      for (int k = 0; k < build.num_streams; k++) check_row_lost(k);
    end
    @(negedge sys.clk);
    sys.rst_n = 1'b0;
    reset_outstanding = mem.outstanding;
    if (with_interconnect) mem.reset();
    else if (mem.outstanding != 0 || !mem.quiet())
      bs_tb_log::error($sformatf("block reset alone with %0d bursts outstanding", mem.outstanding));
    repeat (cycles) @(negedge sys.clk);
    if (with_interconnect) mem.reset();
    resets++;
    regs.reset_totals();
    regs.reset_shadow();
    scoreboard.reset();
    ring_monitor.reset();
    model.reset();
    match.reset();
    foreach (cameras[k]) cameras[k].reset_count();
    foreach (scoreboard.acked[k]) begin
      scoreboard.acked[k] = 0;
      scoreboard.completed[k] = 0;
      scoreboard.popped[k] = 0;
      scoreboard.failed_records[k] = 0;
      frames_expected[k] = 0;
      irq_monitor.enable[k] = 3'b000;
      ring_monitor.enabled[k] = 1'b0;
      last_stats[k] = null;
    end
    sys.rst_n = 1'b1;
  endtask

  // bs_stream_config and bs_stream_arm, then note the epoch when the arm is taken
  task configure(int stream, bs_tb_stream_cfg setting, bit arm = 1'b1);
    if (arm) cameras[stream].wait_arm_point();
    match.prepare(stream, setting, arm);
    cfg[stream] = setting.copy();
    regs.bs_stream_config(stream, setting);
    irq_monitor.set_enable(stream, 3'b111);
    scoreboard.add_ring(stream, setting);
    if (arm) begin
      note_epoch(stream);
      regs.bs_stream_arm(stream);
      model.set_cfg(stream, setting);
      fork
        automatic int k = stream;
        automatic bs_tb_stream_cfg armed = setting.copy();
        automatic int arm = arm_start[stream].size() - 1;
        wait_arm_taken(k, armed, arm);
      join_none
    end
  endtask

  // EPOCH just before an ARM write
  task note_epoch(int stream);
    logic [31:0] value;
    regs.sread(stream, SREG_EPOCH, value);
    arm_start[stream].push_back(int'(value[1:0]));
  endtask

  // ARM reads 1 again as soon as the next configure re-arms, which can come within one
  // poll of the start of frame that took this arm, so we watch EPOCH instead. An arm whose
  // shadow was overwritten before any start of frame took it gives its epoch to the next.
  task wait_arm_taken(int stream, bs_tb_stream_cfg armed, int arm);
    logic [31:0] value;
    longint unsigned deadline = sys.cycle + 64'(50 * armed.line_period * armed.height + 100000);
    int generation = resets;
    int start = arm_start[stream][arm];
    int epoch = (start + 1) % 4;
    longint unsigned match_base = regs.match_base[stream];
    int unsigned match_size = regs.match_size[stream];
    forever begin
      wait_cycles(64);
      if (sys.rst_n !== 1'b1 || resets != generation) return;
      regs.sread(stream, SREG_EPOCH, value);
      // A read that waited out a block reset returns the epoch after reset, which is not
      // this arm being taken
      if (resets != generation) return;
      if (int'(value[1:0]) != start) break;
      if (sys.cycle > deadline) begin
        bs_tb_log::error($sformatf("stream %0d arm never taken", stream));
        return;
      end
    end
    if (arm + 1 < arm_start[stream].size() && arm_start[stream][arm+1] == start) return;
    ring_monitor.arm_taken(stream, armed);
    scoreboard.halted[stream] = 1'b0;
    match.arm_taken(stream, armed, match_base, match_size);
    ring_monitor.enabled[stream] = armed.enable;
    bs_tb_log::debug($sformatf("stream %0d arm taken, epoch %0d", stream, epoch));
  endtask

  // A frame on a stream's camera
  function bs_tb_camera_job make_job(int stream, bs_tb_frame frame, int line_period = 0);
    bs_tb_camera_job job;
    if (line_period == 0) line_period = cfg[stream].line_period;
    job = new(frame, line_period);
    if (frame.path == "")
      frame.save(
          $sformatf(
          "%s_s%0d_f%0d", base, stream, cameras[stream].history.size() + cameras[stream].pending));
    return job;
  endfunction

  task send(int stream, bs_tb_camera_job job);
    scoreboard.note_frame(stream, cameras[stream].frames_started + cameras[stream].pending -
                          model.refused[stream], job.frame);
    if (cfg[stream].enable) begin
      // A frame in progress counts in frames_started and is still pending
      int number = cameras[stream].frames_started + cameras[stream].pending -
          model.refused[stream] - cameras[stream].disabled_frames -
          ((cameras[stream].busy && cameras[stream].sof_sent) ? 1 : 0);
      match.note_frame(stream, number, cfg[stream]);
      if (job.early_tuser_row >= 0) match.note_frame(stream, number + 1, cfg[stream]);
    end else begin
      cameras[stream].disabled_frames++;
    end
    if (cfg[stream].enable && frames_expected[stream] >= 0) begin
      frames_expected[stream] += (job.early_tuser_row >= 0) ? 2 : 1;
    end
    if (cfg[stream].enable) model.run(stream, job);
    cameras[stream].send(job);
  endtask

  task send_frame(int stream, bs_tb_frame frame, int gap = 200);
    bs_tb_camera_job job = make_job(stream, frame);
    job.gap_before = gap;
    send(stream, job);
  endtask

  task wait_cameras();
    foreach (cameras[k]) cameras[k].wait_idle();
  endtask

  // The statistics go with a reset, so ROW_LOST is looked at before each one
  task check_row_lost(int stream);
    bs_tb_stats stats;
    if (allow_drop[stream][DROP_ROW_LOST]) return;
    regs.bs_stream_stats(stream, stats);
    if (stats.drop[DROP_ROW_LOST] != 0)
      bs_tb_log::error($sformatf(
                       "stream %0d dropped %0d points as ROW_LOST before the reset: %s",
                       stream,
                       stats.drop[DROP_ROW_LOST],
                       stats.sprint()
                       ));
  endtask

  // Accounting from the statistics registers
  task check_accounting(int stream, bit final_check);
    bs_tb_stats stats;
    longint in_flight;
    longint bound = 4 * build.queue_depth + 4 * build.num_engines + 4;
    regs.bs_stream_stats(stream, stats);
    accounting_checks++;
    last_stats[stream] = stats;
    scoreboard.rej_queue_seen[stream] = stats.rej_queue;
    match.check_counts(stream, stats);
    in_flight = stats.in_flight();
    if (stats.candidates != stats.admitted + stats.rejected())
      bs_tb_log::error($sformatf(
                       "stream %0d candidates %0d != admitted + rejected %0d: %s",
                       stream,
                       stats.candidates,
                       stats.admitted + stats.rejected(),
                       stats.sprint()
                       ));
    if (in_flight < 0 || in_flight > bound)
      bs_tb_log::error($sformatf(
                       "stream %0d admitted - emitted - dropped = %0d outside 0..%0d: %s",
                       stream,
                       in_flight,
                       bound,
                       stats.sprint()
                       ));
`ifndef BS_TB_NETLIST
    admission.check_frames_done(stream, stats.frames);
`endif
    if (stats.drop[DROP_ROW_LOST] != 0 && !allow_drop[stream][DROP_ROW_LOST])
      bs_tb_log::error($sformatf(
                       "stream %0d dropped %0d points as ROW_LOST in traffic inside the ingress contract",
                       stream,
                       stats.drop[DROP_ROW_LOST]
                       ));
    for (int r = 0; r < NUM_DROPS; r++) begin
      if (r == DROP_ROW_LOST) continue;
      if (stats.drop[r] != 0 && !allow_drop[stream][r])
        bs_tb_log::error(
            $sformatf(
            "stream %0d drops for reason %0d not expected here: %s", stream, r, stats.sprint()));
    end
    if (final_check) begin
      if (in_flight != 0)
        bs_tb_log::error(
            $sformatf(
            "stream %0d ends with %0d points unresolved: %s", stream, in_flight, stats.sprint()));
      if (stats.emitted != scoreboard.acked[stream])
        bs_tb_log::error($sformatf(
                         "stream %0d STAT_EMITTED %0d, records acknowledged %0d",
                         stream,
                         stats.emitted,
                         scoreboard.acked[stream]
                         ));
      if (stats.admitted > 0 && stats.emitted == 0)
        bs_tb_log::error(
            $sformatf(
            "stream %0d emitted no record of its %0d admitted points", stream, stats.admitted));
      // A frame without features is legal stimulus when the model agrees that it has none
      if (frames_expected[stream] > 0 && stats.candidates == 0 &&
          !(model.enabled && scoreboard.expected_total[stream] == 0))
        bs_tb_log::error(
            $sformatf("stream %0d found no candidate in %0d frames", stream, frames_expected[stream]
            ));
      if (frames_expected[stream] >= 0 && stats.frames != frames_expected[stream])
        bs_tb_log::error($sformatf(
                         "stream %0d frames done %0d, expected %0d",
                         stream,
                         stats.frames,
                         frames_expected[stream]
                         ));
      if (stats.overrun_err != 0 && !allow_drop[stream][DROP_ROW_LOST])
        bs_tb_log::error($sformatf("stream %0d detector overruns %0d", stream, stats.overrun_err));
      if (model.enabled && model.tracking[stream]) check_model_counts(stream, stats);
    end
  endtask

  // Every point of the model is a record, a drop or a rejection
  function void check_model_counts(int stream, bs_tb_stats stats);
    int unmatched = scoreboard.unmatched(stream);
    bs_tb_log::info($sformatf(
                    "stream %0d model: %0d candidates, %0d admitted, %0d matched, %0d unmatched",
                    stream,
                    scoreboard.expected_total[stream],
                    scoreboard.expected_admitted[stream],
                    scoreboard.matched[stream],
                    unmatched
                    ));
    if (stats.candidates != scoreboard.expected_total[stream])
      bs_tb_log::error($sformatf(
                       "stream %0d STAT_CANDIDATES %0d, model %0d",
                       stream,
                       stats.candidates,
                       scoreboard.expected_total[stream]
                       ));
    if (admission.streams[stream].exact) begin
      check_replay_counts(stream, stats);
      return;
    end
    bs_tb_log::info($sformatf("stream %0d: admission not replayed (%s)", stream,
                              admission.streams[stream].inexact_reason));
    scoreboard.judge_capped(stream, stats.rej_queue);
    if (stats.rej_queue == 0) begin
      if (stats.admitted != scoreboard.expected_admitted[stream])
        bs_tb_log::error($sformatf(
                         "stream %0d STAT_ADMITTED %0d, model %0d",
                         stream,
                         stats.admitted,
                         scoreboard.expected_admitted[stream]
                         ));
      // A record written whole but answered with an error, or after the output halted, is
      // matched by the scoreboard and still dropped as BUS_ERROR
      if (unmatched + scoreboard.failed_records[stream] != stats.dropped())
        bs_tb_log::error($sformatf(
                         "stream %0d: %0d admitted points of the model without a record and %0d records failed, %0d dropped",
                         stream,
                         unmatched,
                         scoreboard.failed_records[stream],
                         stats.dropped()
                         ));
    end
  endfunction

  // Statistics against the admission replay: every admitted point has a record or a drop
  function void check_replay_counts(int stream, bs_tb_stats stats);
    bs_tb_adm_stream replay = admission.streams[stream];
    int unmatched = scoreboard.replay_unmatched(stream);
    bs_tb_log::info($sformatf(
                    "stream %0d admission replayed: %0d candidates, %0d admitted, rejected %0d by cell, %0d by frame, %0d by a full queue; %0d admitted without a record",
                    stream,
                    replay.candidates,
                    replay.admitted,
                    replay.rej_cell,
                    replay.rej_frame,
                    replay.rej_queue,
                    unmatched
                    ));
    if (stats.candidates != replay.candidates || stats.admitted != replay.admitted ||
        stats.rej_cell != replay.rej_cell || stats.rej_frame != replay.rej_frame ||
        stats.rej_queue != replay.rej_queue)
      bs_tb_log::error($sformatf("stream %0d statistics differ from the admission replay: %s",
                                 stream, stats.sprint()));
    // A record written whole but answered with an error, or after the output halted, is
    // matched by the scoreboard and still dropped as BUS_ERROR
    if (unmatched + scoreboard.failed_records[stream] != stats.dropped())
      bs_tb_log::error($sformatf(
                       "stream %0d: %0d admitted points without a record and %0d records failed, %0d dropped",
                       stream,
                       unmatched,
                       scoreboard.failed_records[stream],
                       stats.dropped()
                       ));
  endfunction

  // Wait until every stream has resolved all its points and reported its frames
  task drain(longint unsigned timeout = 400_000);
    longint unsigned deadline;
    wait_cameras();
    deadline = sys.cycle + timeout;
    forever begin
      bit settled = 1'b1;
      wait_cycles(500);
      for (int k = 0; k < build.num_streams; k++) begin
        bs_tb_stats stats;
        if (!cfg[k].enable && frames_expected[k] == 0) continue;
        regs.bs_stream_stats(k, stats);
        if (stats.in_flight() != 0) settled = 1'b0;
        if (frames_expected[k] >= 0 && stats.frames < frames_expected[k]) settled = 1'b0;
        if (!match.settled(k, stats)) settled = 1'b0;
      end
      if (!mem.quiet()) settled = 1'b0;
      if (settled) break;
      if (sys.cycle > deadline) begin
        bs_tb_log::error("points still unresolved or frames not done at the drain time-out");
        break;
      end
    end
    wait_cycles(200);
    for (int k = 0; k < build.num_streams; k++) begin
      if (ring_monitor.enabled[k] && ring_monitor.drain[k]) ring_monitor.bs_ring_pop(k);
      if (match.used[k] && !match.manual[k]) match.service(k);
    end
  endtask

  // Drain and the final accounting; tests with checks of their own run them after this
  task finish_checks();
    drain();
    for (int k = 0; k < build.num_streams; k++) begin
      if (cfg[k].enable || frames_expected[k] != 0) check_accounting(k, 1'b1);
      if (last_stats[k] != null)
        bs_tb_log::info($sformatf("stream %0d: %s", k, last_stats[k].sprint()));
    end
  endtask

  task finish();
    finish_checks();
    end_test();
  endtask

  // Queue-full counts of the streams with records of capped points still to judge
  task read_rej_queue();
    if (!scoreboard.capped_pending()) return;
    for (int k = 0; k < build.num_streams; k++) begin
      bs_tb_stats stats;
      if (scoreboard.capped_records[k].size() == 0) continue;
      regs.bs_stream_stats(k, stats);
      scoreboard.rej_queue_seen[k] = stats.rej_queue;
    end
  endtask

  task end_test();
    read_rej_queue();
    foreach (scoreboard.capped_records[k]) scoreboard.judge_capped(k, scoreboard.rej_queue_seen[k]);
    for (int k = 0; k < build.num_streams; k++)
      if (match.used[k]) match.judge(k, 1'b1, last_stats[k]);
    match.report();
    scoreboard.report();
    scoreboard.close_dump();
    bs_tb_log::info($sformatf(
                    "records dumped to %s_records.txt, %0d APB transfers, %0d accounting checks, %0d bursts, max %0d outstanding",
                    base,
                    apb.transfers,
                    accounting_checks,
                    mem.bursts,
                    mem.max_seen_outstanding
                    ));
    if (bs_tb_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", bs_tb_log::errors);
      $fatal(1, "test failed");
    end
  endtask
endclass
