rtl/bdc_pkg.sv
-f rtl/bdc_common.f
rtl/ring/bdc_ring_status.sv
