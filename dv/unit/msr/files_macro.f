+define+BS_ASAP7_MACROS
syn/models/asap7_fakeram_models.sv
rtl/ram/asap7/bs_ram_1r1w_macro.sv
rtl/ram/asap7/bs_ram_1r1w_pack_macro.sv
rtl/ram/asap7/bs_ram_1r1w_mask_macro.sv
-f dv/unit/msr/files.f
