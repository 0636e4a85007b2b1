// Stream stopped by an arm with ENABLE = 0 and started again by a later arm

static function automatic logic [31:0] epoch_value(int ingest, int output_epoch);
  return {22'h0, 2'(output_epoch), 6'h0, 2'(ingest)};
endfunction

// A frame that takes an arm. THRESHOLD is read halfway down the frame, once its start
// token has reached admission, and must be TH_INIT of the new set.
static task automatic send_new_epoch_frame(bs_tb_env env, int stream, bs_tb_frame frame);
  bs_tb_stream_cfg cfg = env.cfg[stream];
  bs_tb_camera_job job = env.make_job(stream, frame);
  logic [31:0] value;
  job.gap_before = frame_gap(cfg);
  env.send(stream, job);
  while (job.first_line_cycle == 0) env.wait_cycles(50);
  env.wait_cycles(cfg.height / 2 * cfg.line_period);
  env.regs.sread(stream, SREG_THRESHOLD, value);
  bs_tb_log::info($sformatf("stream %0d THRESHOLD %h halfway down the first frame of an arm",
                            stream, value));
  if (value != cfg.th_init)
    bs_tb_log::error($sformatf("stream %0d THRESHOLD %h in the first frame of new settings, TH_INIT %h",
                               stream, value, cfg.th_init));
endtask

static task automatic test_rearm_disabled(bs_tb_env env);
  bs_tb_stream_cfg first;
  bs_tb_stream_cfg stopped;
  bs_tb_stream_cfg second;
  bs_tb_stats running;
  bs_tb_stats idle;
  bs_tb_stats restarted;
  logic [31:0] epoch;
  logic [31:0] threshold;
  int start;
  env.reset_dut();

  // Two frames under the first settings, every point resolved
  first = std_cfg(env, 0, 128, 64, 1);
  env.configure(0, first);
  send_generated(env, 0, "mixed", 41, 2);
  env.wait_cameras();
  wait_frames_done(env, 0, 2, 2_000_000);
  env.wait_cycles(2000);
  env.regs.sread(0, SREG_EPOCH, epoch);
  start = int'(epoch[1:0]);
  if (epoch[9:8] != epoch[1:0])
    bs_tb_log::error($sformatf("EPOCH %h: output epoch behind after two frames", epoch));
  env.regs.sread(0, SREG_THRESHOLD, threshold);
  env.regs.bs_stream_stats(0, running);

  // Stop the stream. The disabled frame takes the arm, and the output epoch follows it.
  // Its own th_init differs, so a threshold taken from the disabled bank would show.
  stopped = first.copy();
  stopped.enable = 1'b0;
  stopped.th_init = first.th_init + 32'h0001_0000;
  stopped.th_max = stopped.th_init;
  env.configure(0, stopped);
  send_generated(env, 0, "mixed", 43);
  env.wait_cameras();
  env.wait_cycles(2000);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h0, "ARM after the disabled frame");
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch_value(start + 1, start + 1),
             "EPOCH after the disabled frame");
  expect_reg(env, stream_reg(0, SREG_THRESHOLD), threshold, "THRESHOLD after the disabled frame");
  env.regs.bs_stream_stats(0, idle);
  if (idle.candidates != running.candidates || idle.admitted != running.admitted ||
      idle.frames != running.frames || idle.ingress_err != running.ingress_err)
    bs_tb_log::error(
        $sformatf("disabled frame counted: before %s, after %s", running.sprint(), idle.sprint()));

  // Arm the first settings again. The arm waits for the next start of frame.
  second = first.copy();
  env.configure(0, second);
  env.wait_cycles(3000);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h1, "ARM before the next start of frame");
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch_value(start + 1, start + 1),
             "EPOCH before the next start of frame");
  send_generated(env, 0, "mixed", 44, 2);
  env.wait_cameras();
  env.wait_cycles(2000);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h0, "ARM after the enabled frames");

  // Records again, checked against the model by the final accounting
  env.finish_checks();
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch_value(start + 2, start + 2),
             "EPOCH after the enabled frames");
  env.regs.bs_stream_stats(0, restarted);
  if (restarted.emitted <= idle.emitted)
    bs_tb_log::error($sformatf("no record after the second arm: %s", restarted.sprint()));
  if (restarted.frames != running.frames + 2)
    bs_tb_log::error(
        $sformatf(
        "frames done %0d after the second arm, expected %0d", restarted.frames, running.frames + 2
        ));
  env.end_test();
endtask

// Statistics that a stopped stream must leave alone, and its ingress errors
static function automatic bit same_activity(bs_tb_stats first, bs_tb_stats second);
  return first.candidates == second.candidates && first.admitted == second.admitted &&
      first.emitted == second.emitted && first.dropped() == second.dropped() &&
      first.frames == second.frames && first.timing_err == second.timing_err &&
      first.overrun_err == second.overrun_err;
endfunction

static task automatic send_after_lone_tuser(bs_tb_env env, int stream, string kind, int seed);
  bs_tb_frame frame = bs_tb_frame::generate_frame(
      env.build_dir, kind, env.cfg[stream].width, env.cfg[stream].height, seed
  );
  bs_tb_camera_job job = env.make_job(stream, frame);
  job.gap_before = frame_gap(env.cfg[stream]);
  job.lone_tusers = 1;
  env.send(stream, job);
endtask

// One more ingress error and nothing else of the errors
static function automatic void check_lone_tuser(bs_tb_stats first, bs_tb_stats second, string where);
  if (second.ingress_err != first.ingress_err + 1 || second.timing_err != first.timing_err ||
      second.overrun_err != first.overrun_err)
    bs_tb_log::error($sformatf(
                     "lone tuser before %s: one ingress error and no other expected, before %s, after %s",
                     where,
                     first.sprint(),
                     second.sprint()
                     ));
endfunction

// Arms taken on a start of frame right after a lone tuser beat, which is discarded with one
// ingress error. The stream is stopped this way and started again, and then sends one more
// frame behind a lone tuser beat without an arm.
static task automatic test_rearm_discarded(bs_tb_env env);
  bs_tb_stream_cfg first;
  bs_tb_stream_cfg stopped;
  bs_tb_stats running;
  bs_tb_stats idle;
  bs_tb_stats restarted;
  logic [31:0] epoch;
  logic [31:0] threshold;
  int start;
  env.reset_dut();

  first = std_cfg(env, 0, 128, 64, 1);
  env.configure(0, first);
  send_generated(env, 0, "mixed", 51);
  env.wait_cameras();
  wait_frames_done(env, 0, 1, 2_000_000);
  env.wait_cycles(2000);
  env.regs.sread(0, SREG_EPOCH, epoch);
  start = int'(epoch[1:0]);
  env.regs.sread(0, SREG_THRESHOLD, threshold);
  env.regs.bs_stream_stats(0, running);

  // Stopped by the frame behind the lone beat
  stopped = first.copy();
  stopped.enable = 1'b0;
  stopped.th_init = first.th_init + 32'h0001_0000;
  stopped.th_max = stopped.th_init;
  env.configure(0, stopped);
  send_after_lone_tuser(env, 0, "mixed", 52);
  env.wait_cameras();
  env.wait_cycles(2000);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h0, "ARM after the disabled frame");
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch_value(start + 1, start + 1),
             "EPOCH after the disabled frame");
  expect_reg(env, stream_reg(0, SREG_THRESHOLD), threshold, "THRESHOLD after the disabled frame");
  env.regs.bs_stream_stats(0, idle);
  if (!same_activity(running, idle))
    bs_tb_log::error(
        $sformatf("disabled frame counted: before %s, after %s", running.sprint(), idle.sprint()));
  check_lone_tuser(running, idle, "the disabled frame");

  // Started again the same way
  env.configure(0, first.copy());
  env.wait_cycles(3000);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h1, "ARM before the next start of frame");
  send_after_lone_tuser(env, 0, "mixed", 53);
  env.wait_cameras();
  wait_frames_done(env, 0, 2, 2_000_000);
  env.wait_cycles(2000);
  expect_reg(env, stream_reg(0, SREG_ARM), 32'h0, "ARM after the enabled frame");
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch_value(start + 2, start + 2),
             "EPOCH after the enabled frame");
  env.regs.bs_stream_stats(0, restarted);
  check_lone_tuser(idle, restarted, "the stream started again");

  // The same without an arm
  send_after_lone_tuser(env, 0, "texture", 54);
  env.finish_checks();
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch_value(start + 2, start + 2),
             "EPOCH after the frame without an arm");
  env.regs.bs_stream_stats(0, idle);
  check_lone_tuser(restarted, idle, "a frame without an arm");
  if (restarted.emitted <= running.emitted)
    bs_tb_log::error($sformatf("no record after the second arm: %s", restarted.sprint()));
  if (idle.frames != running.frames + 2)
    bs_tb_log::error($sformatf(
                     "frames done %0d after the second arm, expected %0d",
                     idle.frames,
                     running.frames + 2
                     ));
  env.end_test();
endtask

// Four arms with ENABLE = 0 in a row, each moving the ring, so that the 2-bit epoch and the
// ring epoch, which steps at every move, come back to where they started. Firmware keeps
// reading the ring while the stream is stopped, so that it sees every ring change and
// drains each old ring.
static task automatic test_rearm_wrap(bs_tb_env env);
  bs_tb_stream_cfg first;
  bs_tb_stream_cfg last;
  bs_tb_stats running;
  bs_tb_stats stopped_stats;
  bs_tb_stats restarted;
  logic [31:0] epoch;
  logic [31:0] threshold;
  logic [31:0] ring_prod;
  int start;
  int first_ring = 1;
  env.reset_dut();

  first = std_cfg(env, 0, 128, 64, 1);
  env.configure(0, first);
  send_generated(env, 0, "mixed", 61);
  env.wait_cameras();
  wait_frames_done(env, 0, 1, 2_000_000);
  env.wait_cycles(2000);
  env.regs.sread(0, SREG_EPOCH, epoch);
  start = int'(epoch[1:0]);
  env.regs.sread(0, SREG_THRESHOLD, threshold);
  env.regs.sread(0, SREG_RING_PROD, ring_prod);
  if (int'(ring_prod[17:16]) != first_ring)
    bs_tb_log::error($sformatf("RING_PROD %h: the first ring after reset has no ring epoch 1",
                               ring_prod));
  env.regs.bs_stream_stats(0, running);
  if (epoch[9:8] != epoch[1:0])
    bs_tb_log::error($sformatf("EPOCH %h: output epoch behind after the first frame", epoch));

  for (int n = 1; n <= 4; n++) begin
    bs_tb_stream_cfg stopped = first.copy();
    logic [31:0] previous = ring_prod;
    stopped.enable = 1'b0;
    stopped.th_init = first.th_init + 32'(n) * 32'h0001_0000;
    stopped.th_max = stopped.th_init;
    stopped.place(0, n);
    env.configure(0, stopped);
    send_generated(env, 0, "mixed", 61 + n);
    env.wait_cameras();
    env.wait_cycles(2000);
    env.ring_monitor.bs_ring_pop(0);
    expect_reg(env, stream_reg(0, SREG_ARM), 32'h0, $sformatf("ARM after disabled frame %0d", n));
    expect_reg(env, stream_reg(0, SREG_EPOCH), epoch_value(start + n, start + n),
               $sformatf("EPOCH after disabled frame %0d", n));
    expect_reg(env, stream_reg(0, SREG_THRESHOLD), threshold,
               $sformatf("THRESHOLD after disabled frame %0d", n));
    ring_prod = {14'h0, 2'(first_ring + n), 16'h0};
    expect_reg(env, stream_reg(0, SREG_RING_PROD), ring_prod,
               $sformatf("RING_PROD after disabled frame %0d", n));
    expect_reg(env, stream_reg(0, SREG_RING_FINAL), previous,
               $sformatf("RING_FINAL after disabled frame %0d", n));
    expect_reg(env, stream_reg(0, SREG_RING_STATUS), 32'h0,
               $sformatf("RING_STATUS after disabled frame %0d", n));
    env.regs.bs_stream_stats(0, stopped_stats);
    if (!same_activity(running, stopped_stats) || stopped_stats.ingress_err != running.ingress_err)
      bs_tb_log::error($sformatf(
                       "disabled frame %0d counted: before %s, after %s",
                       n,
                       running.sprint(),
                       stopped_stats.sprint()
                       ));
  end

  // Started again on a fifth ring, with a threshold of its own that the first enabled
  // frame must take
  last = first.copy();
  last.place(0, 5);
  last.th_init = first.th_init - 32'h8000;
  last.th_min = last.th_init;
  last.th_max = last.th_init;
  env.configure(0, last);
  send_new_epoch_frame(env, 0, bs_tb_frame::generate_frame(env.build_dir, "mixed", last.width,
                                                           last.height, 70));
  send_generated(env, 0, "mixed", 71);
  env.finish_checks();
  expect_reg(env, stream_reg(0, SREG_EPOCH), epoch_value(start + 5, start + 5),
             "EPOCH after the enabled frames");
  expect_reg(env, stream_reg(0, SREG_RING_FINAL), ring_prod, "RING_FINAL after the enabled frames");
  env.regs.bs_stream_stats(0, restarted);
  env.regs.sread(0, SREG_RING_PROD, ring_prod);
  if (int'(ring_prod[17:16]) != (first_ring + 5) % 4)
    bs_tb_log::error($sformatf("RING_PROD %h: ring epoch not five moves on from the first ring",
                               ring_prod));
  if (restarted.emitted <= running.emitted)
    bs_tb_log::error($sformatf("no record after the stream was started again: %s",
                               restarted.sprint()));
  if (restarted.frames != running.frames + 2)
    bs_tb_log::error($sformatf(
                     "frames done %0d after the stream was started again, expected %0d",
                     restarted.frames,
                     running.frames + 2
                     ));
  env.end_test();
endtask
