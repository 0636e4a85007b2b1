rtl/pkg/bs_pkg.sv
-f rtl/desc/files.f
dv/gate/tb_desc_addr_gate.sv
