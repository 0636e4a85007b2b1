rtl/sri/bs_sri_sva.sv
rtl/sri/bs_sri_port_sva.sv
