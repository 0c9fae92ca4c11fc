+incdir+dv/unit/common
rtl/common/bdc_ram_sp.sv
rtl/common/bdc_ram_1r1w.sv
dv/unit/common/bdc_ram_agent.sv
dv/unit/common/bdc_ram_tb.sv
