rtl/msr/bs_msr_sva.sv
rtl/msr/bs_msr_scale_sva.sv
rtl/msr/bs_msr_bind.sv
