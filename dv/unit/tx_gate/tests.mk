# the guard band proof's checker, run as concurrent assertions on random stimulus
TESTS += tx_gate

tx_gate_FILES := dv/unit/tx_gate/bdc_tx_gate_tb.f
tx_gate_TOP := bdc_tx_gate_tb
tx_gate_SEEDS := 1 2
tx_gate_PLUSARGS :=
