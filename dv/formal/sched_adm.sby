# bs_adm and bs_sched together, two streams, two engines, four-deep queues, a credit bank
# of one point. bmc: bounded proof from reset, 40 cycles deep, of claim exclusivity, pop
# accounting, each admission event of the ledger as the queue write of the cycle before
# and never into a full queue, and the wait bound at this bank. cover: a dispatch and a
# drop within 40 cycles. The unbounded proofs are on the units alone (adm_queue.sby,
# sched.sby).
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: btor btormc

[script]
read_slang -DFORMAL --top fv_sched_adm bs_pkg.sv bs_cand_if.sv bs_th_if.sv bs_wm_if.sv bs_q_if.sv bs_claim_if.sv bs_disp_if.sv bs_credit_if.sv bs_ram_1r1w.sv bs_adm_pkg.sv bs_adm_hold.sv bs_adm_grid.sv bs_adm_queue.sv bs_adm.sv bs_sched_pkg.sv bs_sched_eval.sv bs_sched_ledger.sv bs_sched.sv bs_adm_queue_sva.sv bs_sched_sva.sv fv_sched_adm.sv
prep -top fv_sched_adm
# The deadline arithmetic of each head and the results of the grid derivation are cut to
# free values: the properties hold for every value of the head flags, caps and window
# rows, and the arithmetic itself is checked against the reference in simulation. The
# grid's busy count is kept, because it stalls the holding queue.
cutpoint fv_sched_adm/w:*u_eval.ready fv_sched_adm/w:*u_eval.dead fv_sched_adm/w:*u_eval.time_left
cutpoint fv_sched_adm/w:*u_grid.col_bound fv_sched_adm/w:*u_grid.row_bound fv_sched_adm/w:*u_grid.cell_cap fv_sched_adm/w:*u_grid.nrows
cutpoint fv_sched_adm/w:*u_adm.s1_prod_hi fv_sched_adm/w:*u_adm.s1_prod_lo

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
dv/formal/fv_sched_adm.sv
