+define+BDC_RAM_MACRO_MODELS
+incdir+dv/unit/common
-f rtl/common/models/bdc_macro_models.f
rtl/common/bdc_ram_sp_macro.sv
rtl/common/bdc_ram_sp_tiled.sv
rtl/common/bdc_ram_sp.sv
rtl/common/bdc_ram_1r1w_macro.sv
rtl/common/bdc_ram_1r1w_tiled.sv
rtl/common/bdc_ram_1r1w.sv
dv/unit/common/bdc_ram_agent.sv
dv/unit/common/bdc_ram_tb.sv
