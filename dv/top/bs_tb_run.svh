// Test selection by +test=NAME

static task automatic bs_tb_run_test(bs_tb_env env);
  env.start();
  case (env.test_name)
    "top_reg_reset": test_reg_reset(env);
    "top_first_cycle": test_first_cycle(env);
    "top_shadow_active": test_shadow_active(env);
    "top_arm_sof": test_arm_sof(env);
    "top_smoke": test_smoke(env);
    "top_streams": test_streams(env);
    "top_rings": test_rings(env);
    "top_border": test_border(env);
    "top_diag": test_diag(env);
    "top_accuracy": test_accuracy(env);
    "top_accounting": test_accounting(env);
    "top_eof_queued": test_eof_queued(env);
    "top_width_change": test_width_change(env);
    "top_busy_deadline": test_busy_deadline(env);
    "top_threshold_loop": test_threshold_loop(env);
    "top_reconfig": test_reconfig(env);
    "top_rearm_disabled": test_rearm_disabled(env);
    "top_ingress_errors": test_ingress_errors(env);
    "top_window": test_window(env);
    "top_bus_error": test_bus_error(env);
    "top_ring_full": test_ring_full(env);
    "top_reset_mid_frame": test_reset_mid_frame(env);
    "top_halt_reset": test_halt_reset(env);
    "top_random": test_random(env);
    "top_perf": test_perf(env);
    "top_share": test_share(env);
    "top_cut_frames": test_cut_frames(env);
    "top_limits": test_limits(env);
    "top_cover": test_cover(env);
    "top_nms_hold": test_nms_hold(env);
    "top_caps_queue": test_caps_queue(env);
    "top_rearm_discarded": test_rearm_discarded(env);
    "top_rearm_wrap": test_rearm_wrap(env);
    "top_threshold_epoch": test_threshold_epoch(env);
    "top_threshold_cut": test_threshold_cut(env);
    "top_cut_replay": test_cut_replay(env);
    "top_ingress_joined": test_ingress_joined(env);
    "top_ledger_stall": test_ledger_stall(env);
    "top_cut_displaced": test_cut_displaced(env);
    "top_cut_displace_store": test_cut_displace_store(env);
    "top_cut_displace_events": test_cut_displace_events(env);
    "top_window_bounds": test_window_bounds(env);
    "top_ring_thresh": test_ring_thresh(env);
    "top_stat_clear": test_stat_clear(env);
    "top_apb_actions": test_apb_actions(env);
    "top_ring_resize": test_ring_resize(env);
    "top_halt_stalled": test_halt_stalled(env);
    "top_ring_sizes": test_ring_sizes(env);
    "top_weight_zero": test_weight_zero(env);
    "top_boot_streams": test_boot_streams(env);
    default: bs_tb_log::fatal({"unknown test ", env.test_name});
  endcase
endtask
