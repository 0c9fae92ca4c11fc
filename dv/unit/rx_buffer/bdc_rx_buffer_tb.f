+incdir+dv/unit/common
rtl/bdc_pkg.sv
-f rtl/bdc_common.f
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_rx_reset_window.sv
rtl/ring/bdc_rx_buffer.sv
dv/unit/rx_buffer/bdc_rx_buffer_tb.sv
