// behavioural models of the PDK macros are in rtl/common/models/bdc_macro_models.f
rtl/common/bdc_reset_sync.sv
rtl/common/bdc_sync_bit.sv
rtl/common/bdc_sync_gray.sv
rtl/common/bdc_reset_bridge.sv
rtl/common/bdc_clock_gate.sv
rtl/common/bdc_ram_sp_macro.sv
rtl/common/bdc_ram_sp_tiled.sv
rtl/common/bdc_ram_sp.sv
rtl/common/bdc_ram_1r1w_macro.sv
rtl/common/bdc_ram_1r1w_tiled.sv
rtl/common/bdc_ram_1r1w.sv
rtl/common/bdc_fifo.sv
rtl/common/bdc_async_fifo.sv
