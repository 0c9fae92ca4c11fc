rtl/bdc_pkg.sv
rtl/common/bdc_sync_bit.sv
rtl/time/bdc_sync_pulse.sv
rtl/time/bdc_sync_latch.sv
rtl/time/bdc_sync_io.sv
