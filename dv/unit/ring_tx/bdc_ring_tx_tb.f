+incdir+dv/unit/common
-f rtl/bdc_ring_tx.f
dv/unit/ring_tx/bdc_ring_tx_tb.sv
