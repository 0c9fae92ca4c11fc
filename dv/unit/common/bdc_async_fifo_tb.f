+incdir+dv/unit/common
rtl/common/bdc_reset_sync.sv
rtl/common/bdc_sync_bit.sv
rtl/common/bdc_sync_gray.sv
rtl/common/bdc_reset_bridge.sv
rtl/common/bdc_async_fifo.sv
dv/unit/common/bdc_async_fifo_agent.sv
dv/unit/common/bdc_async_fifo_tb.sv
