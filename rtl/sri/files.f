rtl/sri/bs_sri.sv
