-Wno-fatal
rtl/pkg/bs_pkg.sv
rtl/if/bs_resp_if.sv
rtl/if/bs_cand_if.sv
rtl/if/bs_th_if.sv
rtl/if/bs_wm_if.sv
rtl/if/bs_q_if.sv
rtl/ram/bs_ram_1r1w.sv
-f rtl/nms/files.f
-f rtl/adm/files.f
-f rtl/nms/sva.f
-f rtl/adm/sva.f
dv/unit/fe/tb_nms_th.sv
