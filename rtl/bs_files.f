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
rtl/if/bs_mtap_if.sv
rtl/if/bs_mentry_if.sv
rtl/if/bs_mring_if.sv
rtl/ram/bs_ram_1rw.sv
rtl/ram/bs_ram_1r1w.sv
rtl/ram/bs_ram_1r1w_late.sv
rtl/ram/bs_ram_1r1w_small.sv
rtl/ram/bs_ram_1r1w_pack.sv
-f rtl/iig/files.f
-f rtl/det/files.f
-f rtl/nms/files.f
-f rtl/msr/files.f
-f rtl/adm/files.f
-f rtl/sched/files.f
-f rtl/sri/files.f
-f rtl/ori/files.f
-f rtl/desc/files.f
-f rtl/norm/files.f
-f rtl/engine/files.f
-f rtl/wr/files.f
-f rtl/regs/files.f
-f rtl/match/files.f
rtl/top/bs_top.sv
