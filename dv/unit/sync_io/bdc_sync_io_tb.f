+incdir+dv/unit/sync_io
rtl/bdc_pkg.sv
rtl/common/bdc_sync_bit.sv
rtl/common/bdc_sync_gray.sv
rtl/time/bdc_gmii_counter.sv
rtl/time/bdc_time_map.sv
rtl/time/bdc_count_to_time.sv
rtl/time/bdc_time_to_count.sv
rtl/time/bdc_timebase.sv
rtl/time/bdc_sync_pulse.sv
rtl/time/bdc_sync_latch.sv
rtl/time/bdc_sync_io.sv
dv/unit/sync_io/bdc_sync_io_tb.sv
