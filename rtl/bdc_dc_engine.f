rtl/bdc_pkg.sv
-f rtl/bdc_common.f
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
rtl/ring/bdc_dc_engine_alloc.sv
rtl/ring/bdc_dc_engine_check.sv
rtl/ring/bdc_dc_engine.sv
