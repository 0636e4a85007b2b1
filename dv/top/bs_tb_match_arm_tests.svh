// Matching across arms whose 2-bit epoch comes back to where it was

// Settings of the arm tests: small upright frames with a few keypoints each, and a
// threshold loop that moves off TH_INIT, so that a frame that missed its new epoch would
// show in THRESHOLD
static function automatic bs_tb_stream_cfg arm_match_cfg(bs_tb_env env);
  bs_tb_stream_cfg cfg = match_cfg(env, 0, 64, 48, 1);
  cfg.upright = 1'b1;
  cfg.match_shift = 5;
  cfg.match_radius = 32;
  cfg.min_pts = 100;
  cfg.th_init = 32'h0002_0000;
  cfg.th_min = 32'h0001_0000;
  cfg.th_max = 32'h0004_0000;
  cfg.th_gain = 0;
  return cfg;
endfunction

// The output epoch has caught up with the ingest epoch, which is the given one
static task automatic wait_epoch(bs_tb_env env, int epoch, string where);
  longint unsigned deadline = env.sys.cycle + 400_000;
  logic [31:0] value;
  forever begin
    env.regs.sread(0, SREG_EPOCH, value);
    if (value == epoch_value(epoch, epoch)) return;
    if (env.sys.cycle > deadline) begin
      bs_tb_log::error($sformatf("EPOCH %h %s, expected %h", value, where,
                                 epoch_value(epoch, epoch)));
      return;
    end
    env.wait_cycles(500);
  end
endtask

// One arm with ENABLE = 0, taken by a frame that the block discards
static task automatic arm_stopped(bs_tb_env env, bs_tb_stream_cfg base, int epoch, int seed);
  bs_tb_stream_cfg stopped = base.copy();
  bs_tb_frame frame;
  stopped.enable = 1'b0;
  env.configure(0, stopped);
  frame = bs_tb_frame::generate_frame(env.build_dir, "texture", base.width, base.height, seed);
  env.send_frame(0, frame, frame_gap(base));
  env.wait_cameras();
  wait_epoch(env, epoch, $sformatf("after the disabled frame of epoch %0d", epoch));
endtask

// One arm taken by an enabled frame without keypoints, which gets a frame number
static task automatic arm_flat(bs_tb_env env, bs_tb_stream_cfg base, int epoch);
  env.configure(0, base.copy());
  send_new_epoch_frame(env, 0, bs_tb_frame::flat(base.width, base.height));
  env.wait_cameras();
  wait_epoch(env, epoch, $sformatf("after the flat frame of epoch %0d", epoch));
endtask

// Frame of the moving scene at a position, turned two degrees a step. Each seed of the
// test list gets a scene of its own, because runs of one test in parallel share the
// names of the frame files they generate.
static function automatic bs_tb_frame arm_scene(bs_tb_env env, int position);
  return bs_tb_frame::generate_frame(env.build_dir, "mixed", env.cfg[0].width,
                                     env.cfg[0].height, 5000 + 10 * env.seed,
                                     2.0 * real'(position), 1.0, 1.0);
endfunction

// Every entry of a first frame of new settings has NO_PREV alone and no walk
static function automatic void expect_no_prev(bs_tb_env env, int frame_num);
  int entries = entries_of_frame(env, 0, frame_num);
  int wrong = 0;
  string first = "";
  foreach (env.match.written[0][i]) begin
    bs_tb_match_entry entry = env.match.written[0][i];
    if (entry.frame_num() != frame_num) continue;
    if (entry.flags() == (1 << MATCH_FLAG_NO_PREV) && entry.candidates() == 0 &&
        entry.best_index() == 0)
      continue;
    if (wrong == 0) first = entry.sprint();
    wrong++;
  end
  bs_tb_log::info($sformatf("frame %0d: %0d entries, %0d of them with a walk or without NO_PREV",
                            frame_num, entries, wrong));
  if (entries == 0) bs_tb_log::error($sformatf("stimulus: frame %0d has no entry", frame_num));
  if (wrong != 0)
    bs_tb_log::error($sformatf("frame %0d, the first of new settings: %0d of %0d entries matched, the first %s",
                               frame_num, wrong, entries, first));
endfunction

// A frame under the settings of the frame before it is matched against it
static function automatic void expect_matched(bs_tb_env env, int frame_num);
  int entries = entries_of_frame(env, 0, frame_num);
  int no_prev = count_flag(env, 0, MATCH_FLAG_NO_PREV, frame_num);
  int found = count_flag(env, 0, MATCH_FLAG_FOUND, frame_num);
  bs_tb_log::info($sformatf("frame %0d: %0d entries, %0d found, %0d without a previous frame",
                            frame_num, entries, found, no_prev));
  if (entries == 0) bs_tb_log::error($sformatf("stimulus: frame %0d has no entry", frame_num));
  if (no_prev != 0)
    bs_tb_log::error($sformatf("frame %0d: %0d entries without a previous frame", frame_num,
                               no_prev));
  if (found == 0) bs_tb_log::error($sformatf("frame %0d found no match", frame_num));
endfunction

// Frames 0 and 1 under arm 1, then arms with ENABLE = 0, each taken by a discarded frame,
// and a last arm with the first settings taken by frame 2, so that frame 2 runs at the
// 2-bit epoch of frame 1 after four or eight arms. Frame 2 is the first frame of new
// settings and must not be matched, and frame 3 is matched against it. With move_ring the
// last arm also moves the record ring and the match ring.
static task automatic run_match_arms(bs_tb_env env, int arms, bit move_ring, output int start);
  bs_tb_stream_cfg cfg = arm_match_cfg(env);
  bs_tb_stream_cfg again;
  logic [31:0] epoch;
  logic [31:0] threshold;
  logic [31:0] ring_prod;
  logic [31:0] match_prod;
  logic [31:0] value;
  env.reset_dut();
  env.configure(0, cfg);
  send_new_epoch_frame(env, 0, arm_scene(env, 0));
  env.send_frame(0, arm_scene(env, 1), frame_gap(cfg));
  wait_stream_quiet(env, 0, 2, 400_000);
  wait_rings_read(env, 0, 200_000);
  env.regs.sread(0, SREG_EPOCH, epoch);
  start = int'(epoch[1:0]);
  wait_epoch(env, start, "after frame 1");
  env.regs.sread(0, SREG_THRESHOLD, threshold);
  env.regs.sread(0, SREG_RING_PROD, ring_prod);
  env.regs.sread(0, SREG_MATCH_PROD, match_prod);
  bs_tb_log::info($sformatf("after frame 1: EPOCH %h, THRESHOLD %h, RING_PROD %h, MATCH_PROD %h",
                            epoch, threshold, ring_prod, match_prod));
  if (threshold == cfg.th_init)
    bs_tb_log::error("stimulus: the threshold loop stayed at TH_INIT, so THRESHOLD cannot show a missed epoch");

  // Stopped arms keep both rings, their epochs and indices, and the threshold
  for (int n = 1; n < arms; n++) begin
    arm_stopped(env, cfg, start + n, 5000 + 10 * env.seed + n);
    expect_sreg(env, 0, SREG_THRESHOLD, threshold, $sformatf("after stopped arm %0d", n));
    expect_sreg(env, 0, SREG_RING_PROD, ring_prod, $sformatf("after stopped arm %0d", n));
    expect_sreg(env, 0, SREG_MATCH_PROD, match_prod, $sformatf("after stopped arm %0d", n));
  end

  // The first settings again, on new rings with move_ring
  again = cfg.copy();
  if (move_ring) begin
    again.place(0, 1);
    bs_tb_match_scoreboard::place(again);
  end
  env.configure(0, again);
  send_new_epoch_frame(env, 0, arm_scene(env, 2));
  env.send_frame(0, arm_scene(env, 3), frame_gap(cfg));
  wait_stream_quiet(env, 0, 4, 400_000);
  wait_epoch(env, start + arms, "after frame 3");
  wait_rings_read(env, 0, 200_000);
  env.regs.sread(0, SREG_RING_PROD, value);
  if (value[17:16] != 2'(ring_prod[17:16] + 2'(move_ring)))
    bs_tb_log::error($sformatf("RING_PROD %h after the last arm, the first ring had %h and %s",
                               value, ring_prod, move_ring ? "the ring moved" : "it was kept"));
  env.regs.sread(0, SREG_MATCH_PROD, value);
  if (value[17:16] != 2'(match_prod[17:16] + 2'(move_ring)))
    bs_tb_log::error($sformatf("MATCH_PROD %h after the last arm, the first match ring had %h and %s",
                               value, match_prod, move_ring ? "the ring moved" : "it was kept"));
  if (move_ring)
    expect_sreg(env, 0, SREG_RING_FINAL, ring_prod, "after the last arm moved the ring");
endtask

static task automatic test_match_four_arms(bs_tb_env env);
  int start;
  run_match_arms(env, 4, $test$plusargs("move_ring"), start);
  env.finish_checks();
  expect_matched(env, 1);
  expect_no_prev(env, 2);
  expect_matched(env, 3);
  env.end_test();
endtask

// Eight arms, then a mix of four: an arm taken by a flat enabled frame (frame 4, a frame
// number without records), a stopped arm, another flat frame (frame 5) and the first
// settings on frame 6, which is back at the 2-bit epoch of frame 3 and follows a frame
// without records. Frame 7 follows without an arm and is matched against frame 6.
static task automatic test_match_eight_arms(bs_tb_env env);
  int start;
  bs_tb_stream_cfg cfg;
  run_match_arms(env, 8, 1'b0, start);
  cfg = env.cfg[0].copy();
  arm_flat(env, cfg, start + 9);
  arm_stopped(env, cfg, start + 10, 5000 + 10 * env.seed + 9);
  arm_flat(env, cfg, start + 11);
  env.configure(0, cfg.copy());
  send_new_epoch_frame(env, 0, arm_scene(env, 4));
  env.send_frame(0, arm_scene(env, 5), frame_gap(cfg));
  wait_stream_quiet(env, 0, 8, 400_000);
  wait_epoch(env, start + 12, "after frame 7");
  env.finish_checks();
  expect_matched(env, 1);
  expect_no_prev(env, 2);
  expect_matched(env, 3);
  if (entries_of_frame(env, 0, 4) != 0 || entries_of_frame(env, 0, 5) != 0)
    bs_tb_log::error("a flat frame has match entries");
  expect_no_prev(env, 6);
  expect_matched(env, 7);
  env.end_test();
endtask
