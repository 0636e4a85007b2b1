-Wno-fatal
-GOCTAVE2_EN=0
rtl/pkg/bs_pkg.sv
rtl/if/bs_int_if.sv
rtl/if/bs_lb_if.sv
rtl/if/bs_resp_if.sv
rtl/if/bs_cand_if.sv
rtl/if/bs_th_if.sv
rtl/ram/bs_ram_1rw.sv
rtl/ram/bs_ram_1r1w.sv
-f rtl/iig/files.f
-f rtl/det/files.f
-f rtl/nms/files.f
-f rtl/iig/sva.f
-f rtl/det/sva.f
-f rtl/nms/sva.f
dv/unit/fe/fe_model_pkg.sv
dv/unit/fe/fe_tb.sv
