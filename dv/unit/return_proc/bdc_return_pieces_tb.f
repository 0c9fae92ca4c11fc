+incdir+dv/unit/common
rtl/bdc_pkg.sv
-f rtl/bdc_common.f
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_fast_cycle_wait.sv
rtl/ring/bdc_return_pieces.sv
dv/unit/common/bdc_tb_core_clock.sv
dv/unit/return_proc/bdc_return_pieces_tb.sv
