rtl/bdc_pkg.sv
-f rtl/bdc_common.f
rtl/ring/bdc_redundancy_heal.sv
rtl/ring/bdc_redundancy.sv
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_fast_cycle_wait.sv
rtl/ring/bdc_redundancy_gate.sv
rtl/host/bdc_regs_answer.sv
rtl/host/bdc_regs_red.sv
