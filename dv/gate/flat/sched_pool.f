rtl/pkg/bs_pkg.sv
rtl/if/bs_wm_if.sv
rtl/if/bs_q_if.sv
rtl/if/bs_claim_if.sv
rtl/if/bs_disp_if.sv
rtl/if/bs_credit_if.sv
-f rtl/sched/files.f
-f rtl/sched/sva.f
dv/gate/flat/bs_sched_flat.sv
dv/gate/tb_sched_pool_gate.sv
