+incdir+dv/unit/common
rtl/bdc_pkg.sv
rtl/common/bdc_ram_1r1w_macro.sv
rtl/common/bdc_ram_1r1w_tiled.sv
rtl/common/bdc_ram_1r1w.sv
rtl/common/bdc_fifo.sv
rtl/ring/bdc_return_retire.sv
dv/unit/redundancy/bdc_retire_tb.sv
