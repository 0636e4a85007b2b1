rtl/desc/bs_desc_tab_pkg.sv
rtl/desc/bs_desc_pkg.sv
rtl/desc/bs_desc_mul.sv
rtl/desc/bs_desc_addr.sv
rtl/desc/bs_desc_acc_prod.sv
rtl/desc/bs_desc_acc_sum.sv
rtl/desc/bs_desc_acc.sv
rtl/desc/bs_desc.sv
