rtl/pkg/bs_pkg.sv
rtl/if/bs_cand_if.sv
rtl/if/bs_th_if.sv
rtl/if/bs_wm_if.sv
rtl/if/bs_q_if.sv
rtl/ram/bs_ram_1r1w.sv
-f rtl/adm/files.f
-f rtl/adm/sva.f
dv/gate/flat/bs_adm_flat.sv
dv/gate/tb_adm_gate.sv
