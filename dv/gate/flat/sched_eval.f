rtl/pkg/bs_pkg.sv
rtl/if/bs_wm_if.sv
rtl/sched/bs_sched_pkg.sv
rtl/sched/bs_sched_eval.sv
dv/gate/flat/bs_sched_eval_flat.sv
dv/gate/tb_sched_eval_gate.sv
