rtl/engine/bs_engine.sv
