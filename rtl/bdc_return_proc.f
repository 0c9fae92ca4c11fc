rtl/bdc_pkg.sv
-f rtl/bdc_common.f
rtl/ring/bdc_dc_engine_check.sv
rtl/ring/bdc_return_stream.sv
rtl/ring/bdc_return_image.sv
rtl/ring/bdc_return_retire.sv
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_fast_cycle_wait.sv
rtl/ring/bdc_return_pieces.sv
rtl/ring/bdc_return_proc.sv
