rtl/bdc_pkg.sv
rtl/common/bdc_ram_1r1w.sv
rtl/common/bdc_ram_1r1w_macro.sv
rtl/common/bdc_ram_1r1w_tiled.sv
rtl/time/bdc_count_to_time.sv
rtl/ring/bdc_dc_engine_mul.sv
rtl/ring/bdc_dc_engine_calc.sv
rtl/ring/bdc_dc_engine_break.sv
rtl/ring/bdc_dc_engine_table.sv
rtl/ring/bdc_dc_engine_parse.sv
rtl/ring/bdc_dc_engine_frame.sv
rtl/ring/bdc_dc_engine_convert.sv
rtl/ring/bdc_dc_engine_time.sv
rtl/ring/bdc_dc_engine_update.sv
rtl/ring/bdc_dc_engine.sv
rtl/ring/bdc_dc_engine_check.sv
dv/unit/dc_engine/bdc_dc_engine_tb.sv
