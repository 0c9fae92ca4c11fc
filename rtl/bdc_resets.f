rtl/bdc_pkg.sv
rtl/common/bdc_reset_sync.sv
rtl/top/bdc_resets.sv
