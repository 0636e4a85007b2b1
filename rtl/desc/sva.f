rtl/desc/bs_desc_sva.sv
rtl/desc/bs_desc_bind.sv
