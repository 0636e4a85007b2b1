// Class-based testbench of bs_top
package bs_tb_pkg;

  import "DPI-C" function string bs_tb_getenv(input string name);

  // Cycles with the suppression hold high and its rising edges, counted by bs_tb_hold_probe
  longint unsigned nms_hold_cycles = 0;
  int unsigned nms_hold_raised = 0;

  `include "bs_tb_defs.svh"
  `include "bs_tb_cfg.svh"
  `include "bs_tb_frame.svh"
  `include "bs_tb_camera.svh"
  `include "bs_tb_axi_mem.svh"
  `include "bs_tb_scoreboard.svh"
  `include "bs_tb_apb.svh"
  `include "bs_tb_model.svh"
  `include "bs_tb_monitors.svh"
  `include "bs_tb_env.svh"
  `include "bs_tb_tests.svh"
  `include "bs_tb_limits.svh"
  `include "bs_tb_share.svh"
  `include "bs_tb_cut.svh"
  `include "bs_tb_cover.svh"
  `include "bs_tb_rearm.svh"
  `include "bs_tb_dense.svh"
  `include "bs_tb_run.svh"

endpackage
