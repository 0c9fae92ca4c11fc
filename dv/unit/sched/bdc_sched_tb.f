+incdir+dv/unit/common
-f rtl/bdc_ring_tx.f
dv/unit/common/bdc_tb_core_clock.sv
dv/unit/sched/bdc_sched_tb.sv
