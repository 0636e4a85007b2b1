rtl/sched/bs_sched_pkg.sv
rtl/sched/bs_sched_eval.sv
rtl/sched/bs_sched_ledger.sv
rtl/sched/bs_sched.sv
