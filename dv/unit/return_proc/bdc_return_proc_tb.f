+incdir+dv/unit/common
+incdir+dv/unit/return_proc
-f rtl/bdc_return_proc.f
rtl/ring/bdc_rx_reset_window.sv
rtl/ring/bdc_rx_buffer.sv
dv/unit/return_proc/bdc_return_proc_tb.sv
