rtl/sched/bs_sched_sva.sv
rtl/sched/bs_sched_bind.sv
