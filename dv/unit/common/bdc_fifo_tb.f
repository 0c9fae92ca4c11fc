+incdir+dv/unit/common
rtl/common/bdc_ram_1r1w.sv
rtl/common/bdc_fifo.sv
dv/unit/common/bdc_fifo_agent.sv
dv/unit/common/bdc_fifo_tb.sv
