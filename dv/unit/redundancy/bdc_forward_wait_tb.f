+incdir+dv/unit/common
rtl/bdc_pkg.sv
rtl/common/bdc_fifo.sv
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_fast_cycle_wait.sv
rtl/ring/bdc_redundancy_gate.sv
dv/unit/redundancy/bdc_forward_wait_tb.sv
