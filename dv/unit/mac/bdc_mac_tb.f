+incdir+dv/unit/common
rtl/bdc_pkg.sv
rtl/common/bdc_reset_sync.sv
rtl/common/bdc_sync_bit.sv
rtl/common/bdc_sync_gray.sv
rtl/common/bdc_reset_bridge.sv
rtl/common/bdc_async_fifo.sv
rtl/mac/bdc_mac_crc32.sv
rtl/mac/bdc_mac_tx.sv
rtl/mac/bdc_mac_rx.sv
rtl/mac/bdc_mac_rx_out.sv
rtl/mac/bdc_mac_stats.sv
rtl/mac/bdc_mac.sv
dv/unit/mac/bdc_mac_tb_pkg.sv
dv/unit/mac/bdc_mac_tb.sv
