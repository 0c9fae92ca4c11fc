rtl/bdc_pkg.sv
rtl/common/bdc_ram_sp_macro.sv
rtl/common/bdc_ram_sp_tiled.sv
rtl/common/bdc_ram_sp.sv
rtl/common/bdc_fifo.sv
rtl/time/bdc_count_to_time.sv
rtl/ring/bdc_steady_time.sv
rtl/host/bdc_dma_read.sv
rtl/host/bdc_dma_write.sv
rtl/host/bdc_dma_slots.sv
rtl/host/bdc_dma_return.sv
rtl/host/bdc_dma_stamp.sv
rtl/host/bdc_dma_assign.sv
rtl/host/bdc_dma_gate.sv
rtl/host/bdc_dma_complete.sv
rtl/host/bdc_dma_entries.sv
rtl/host/bdc_dma.sv
rtl/host/bdc_regs_answer.sv
rtl/host/bdc_regs_dma.sv
