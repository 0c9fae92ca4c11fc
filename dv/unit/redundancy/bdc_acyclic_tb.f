+incdir+dv/unit/common
rtl/bdc_pkg.sv
rtl/common/bdc_fifo.sv
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_tx_mux_gate.sv
rtl/ring/bdc_tx_mux.sv
rtl/ring/bdc_fast_cycle_wait.sv
rtl/ring/bdc_redundancy_gate.sv
dv/unit/redundancy/bdc_acyclic_tb.sv
