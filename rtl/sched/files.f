rtl/sched/bs_sched.sv
