rtl/sri/bs_sri_pkg.sv
rtl/sri/bs_sri_sii_interp.sv
rtl/sri/bs_sri_haar_interp.sv
rtl/sri/bs_sri_lane.sv
rtl/sri/bs_sri.sv
