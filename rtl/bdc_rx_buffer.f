rtl/bdc_pkg.sv
-f rtl/bdc_common.f
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_rx_reset_window.sv
rtl/ring/bdc_rx_buffer.sv
