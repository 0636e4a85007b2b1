rtl/desc/bs_desc.sv
