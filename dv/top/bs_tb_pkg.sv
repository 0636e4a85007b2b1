// Class-based testbench of bs_top
package bs_tb_pkg;

  import "DPI-C" function string bs_tb_getenv(input string name);

  // Cycles with the suppression hold high and its rising edges, counted by bs_tb_hold_probe
  longint unsigned nms_hold_cycles = 0;
  int unsigned nms_hold_raised = 0;

  // Admission replay and frame ledger, fed by the probes bound into bs_top's interfaces
  typedef class bs_tb_adm_monitor;
  bs_tb_adm_monitor admission;
  string probe_paths[$];

  // Records waiting for the matcher's pending places, fed by bs_tb_tap_probe
  typedef class bs_tb_tap_watch;
  bs_tb_tap_watch tap_watch;

  // Index of an interface instance of bs_top from its path, or -1 for another instance
  function automatic int probe_index(string path, string name);
    string prefix = {"tb_top.u_dut.", name, "["};
    int value = 0;
    int i;
    if (path.len() <= prefix.len() || path.substr(0, prefix.len() - 1) != prefix) return -1;
    for (i = prefix.len(); i < path.len() && path[i] >= "0" && path[i] <= "9"; i++)
      value = value * 10 + (path[i] - "0");
    if (i == prefix.len() || i >= path.len() || path[i] != "]") return -1;
    return value;
  endfunction

  // Probe instances and the index each took, -1 for one outside bs_top's own interfaces
  function automatic void probe_found(string path, int index);
    probe_paths.push_back($sformatf("%s %0d", path, index));
  endfunction

  `include "bs_tb_defs.svh"
  `include "bs_tb_cfg.svh"
  `include "bs_tb_frame.svh"
  `include "bs_tb_camera.svh"
  `include "bs_tb_axi_mem.svh"
  `include "bs_tb_tap.svh"
  typedef class bs_tb_match_scoreboard;
  `include "bs_tb_scoreboard.svh"
  `include "bs_tb_apb.svh"
  `include "bs_tb_match.svh"
  `include "bs_tb_model.svh"
  `include "bs_tb_ledger.svh"
  `include "bs_tb_monitors.svh"
  `include "bs_tb_env.svh"
  `include "bs_tb_store_log.svh"

  // The tests are static methods of a class because Verilator inlines every package task
  // into its caller. Inlined, they made one coroutine of 25,000 lines, and gcc took about
  // 170 processor seconds on it in every top-level build.
  class bs_tb_tests;
    `include "bs_tb_tests.svh"
    `include "bs_tb_limits.svh"
    `include "bs_tb_share.svh"
    `include "bs_tb_cut.svh"
    `include "bs_tb_cover.svh"
    `include "bs_tb_rearm.svh"
    `include "bs_tb_dense.svh"
    `include "bs_tb_edge.svh"
    `include "bs_tb_firmware.svh"
    `include "bs_tb_match_tests.svh"
    `include "bs_tb_match_arm_tests.svh"
    `include "bs_tb_regs_tests.svh"
    `include "bs_tb_halt_stall_tests.svh"
    `include "bs_tb_backlog_tests.svh"
    `include "bs_tb_swap_tests.svh"
    `include "bs_tb_run.svh"
  endclass

endpackage
