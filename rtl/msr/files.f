rtl/msr/bs_msr.sv
