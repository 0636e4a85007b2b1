rtl/pkg/bs_pkg.sv
rtl/sri/bs_sri_pkg.sv
-f rtl/desc/files.f
dv/gate/tb_desc_acc_sum_gate.sv
