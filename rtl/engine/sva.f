rtl/engine/bs_engine_sva.sv
rtl/engine/bs_engine_bind.sv
