rtl/adm/bs_adm.sv
