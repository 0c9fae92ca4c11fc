+incdir+dv/unit/common
-f rtl/bdc_ring_tx.f
dv/formal/bdc_tx_gate_check.sv
dv/formal/bdc_tx_late_check.sv
dv/unit/common/bdc_tb_core_clock.sv
dv/unit/tx_gate/bdc_tx_gate_tb.sv
