rtl/adm/bs_adm_pkg.sv
rtl/adm/bs_adm_hold.sv
rtl/adm/bs_adm_grid.sv
rtl/adm/bs_adm_queue.sv
rtl/adm/bs_adm.sv
