rtl/pkg/bs_pkg.sv
rtl/if/bs_resp_if.sv
rtl/if/bs_cand_if.sv
rtl/if/bs_th_if.sv
rtl/ram/bs_ram_1rw.sv
rtl/ram/bs_ram_1r1w.sv
-f rtl/nms/files.f
-f rtl/nms/sva.f
dv/gate/flat/bs_nms_flat.sv
dv/gate/tb_nms_gate.sv
