# Scheduler alone, two streams of weights 3 and 1, two engines, the design's credit bank
# of 8 points. induction: unbounded proof by k-induction (depth 6) of claim exclusivity,
# pop accounting and the bounded wait (at most 9 contested decisions lost in a row by the
# stream of weight 3 and 12 by the stream of weight 1), with the invariants of the
# fair-share argument. cover: reachability of a dispatch, a drop, a lost contest and a
# wait of 5 losses in a row within 32 cycles.
[tasks]
induction
cover

[options]
induction: mode prove
induction: depth 6
cover: mode cover
cover: depth 32

[engines]
induction: smtbmc bitwuzla
cover: smtbmc yices

[script]
induction: read_slang -DFORMAL -DWAIT_INDUCTION --top fv_sched bs_pkg.sv bs_cand_if.sv bs_th_if.sv bs_wm_if.sv bs_q_if.sv bs_claim_if.sv bs_disp_if.sv bs_credit_if.sv bs_ram_1r1w.sv bs_adm_pkg.sv bs_adm_hold.sv bs_adm_grid.sv bs_adm_queue.sv bs_adm.sv bs_sched_pkg.sv bs_sched_eval.sv bs_sched_ledger.sv bs_sched.sv bs_adm_queue_sva.sv bs_sched_sva.sv fv_sched.sv
cover: read_slang -DFORMAL --top fv_sched bs_pkg.sv bs_cand_if.sv bs_th_if.sv bs_wm_if.sv bs_q_if.sv bs_claim_if.sv bs_disp_if.sv bs_credit_if.sv bs_ram_1r1w.sv bs_adm_pkg.sv bs_adm_hold.sv bs_adm_grid.sv bs_adm_queue.sv bs_adm.sv bs_sched_pkg.sv bs_sched_eval.sv bs_sched_ledger.sv bs_sched.sv bs_adm_queue_sva.sv bs_sched_sva.sv fv_sched.sv
prep -top fv_sched
# The deadline arithmetic of each head and the grid derivation are cut to free values:
# the properties hold for every value of the head flags, caps and window rows, and the
# arithmetic itself is checked against the reference in simulation.
cutpoint fv_sched/w:*u_eval.ready fv_sched/w:*u_eval.dead fv_sched/w:*u_eval.time_left

[files]
rtl/pkg/bs_pkg.sv
rtl/if/bs_cand_if.sv
rtl/if/bs_th_if.sv
rtl/if/bs_wm_if.sv
rtl/if/bs_q_if.sv
rtl/if/bs_claim_if.sv
rtl/if/bs_disp_if.sv
rtl/if/bs_credit_if.sv
rtl/ram/bs_ram_1r1w.sv
rtl/adm/bs_adm_pkg.sv
rtl/adm/bs_adm_hold.sv
rtl/adm/bs_adm_grid.sv
rtl/adm/bs_adm_queue.sv
rtl/adm/bs_adm.sv
rtl/sched/bs_sched_pkg.sv
rtl/sched/bs_sched_eval.sv
rtl/sched/bs_sched_ledger.sv
rtl/sched/bs_sched.sv
rtl/adm/bs_adm_queue_sva.sv
rtl/sched/bs_sched_sva.sv
dv/formal/fv_sched.sv
