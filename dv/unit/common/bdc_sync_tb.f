+incdir+dv/unit/common
rtl/common/bdc_reset_sync.sv
rtl/common/bdc_sync_bit.sv
rtl/common/bdc_sync_gray.sv
dv/unit/common/bdc_sync_gray_agent.sv
dv/unit/common/bdc_sync_tb.sv
rtl/common/bdc_clock_gate.sv
