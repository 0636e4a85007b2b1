rtl/pkg/bs_pkg.sv
rtl/if/bs_int_if.sv
rtl/if/bs_lb_if.sv
rtl/if/bs_resp_if.sv
rtl/if/bs_cand_if.sv
rtl/if/bs_th_if.sv
rtl/if/bs_wm_if.sv
rtl/if/bs_q_if.sv
rtl/if/bs_srd_if.sv
rtl/if/bs_claim_if.sv
rtl/if/bs_disp_if.sv
rtl/if/bs_smp_if.sv
rtl/if/bs_ori_if.sv
rtl/if/bs_vec_if.sv
rtl/if/bs_rec_if.sv
rtl/if/bs_credit_if.sv
rtl/ram/bs_ram_1rw.sv
rtl/ram/bs_ram_1r1w.sv
rtl/iig/bs_iig.sv
rtl/det/bs_det.sv
rtl/nms/bs_nms.sv
rtl/msr/bs_msr.sv
rtl/adm/bs_adm.sv
rtl/sched/bs_sched.sv
rtl/sri/bs_sri.sv
rtl/engine/bs_engine.sv
rtl/wr/bs_wr.sv
rtl/regs/bs_regs.sv
rtl/top/bs_top.sv
