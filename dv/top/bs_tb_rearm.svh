// Stream stopped by an arm with ENABLE = 0 and started again by a later arm

function automatic logic [31:0] epoch_value(int ingest, int output_epoch);
  return {22'h0, 2'(output_epoch), 6'h0, 2'(ingest)};
endfunction

task automatic test_rearm_disabled(bs_tb_env env);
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
