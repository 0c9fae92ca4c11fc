+incdir+dv/unit/common
-f rtl/bdc_ring_tx.f
dv/formal/bdc_tx_late_check.sv
dv/unit/common/bdc_tb_core_clock.sv
dv/unit/ring_tx/bdc_ring_tx_tb.sv
