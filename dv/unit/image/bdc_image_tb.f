+incdir+dv/unit/image
rtl/bdc_pkg.sv
rtl/common/bdc_ram_sp_macro.sv
rtl/common/bdc_ram_sp_tiled.sv
rtl/common/bdc_ram_sp.sv
rtl/common/bdc_ram_1r1w_macro.sv
rtl/common/bdc_ram_1r1w_tiled.sv
rtl/common/bdc_ram_1r1w.sv
rtl/common/bdc_fifo.sv
rtl/ring/bdc_image_banks.sv
rtl/ring/bdc_image_mem.sv
rtl/host/bdc_image_port_burst.sv
rtl/host/bdc_image_port_read.sv
rtl/host/bdc_image_port_write.sv
rtl/host/bdc_image_port.sv
dv/unit/image/bdc_image_tb.sv
