rtl/adm/bs_adm_sva.sv
rtl/adm/bs_adm_queue_sva.sv
rtl/adm/bs_adm_bind.sv
