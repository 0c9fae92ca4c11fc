+incdir+dv/unit/common
-f rtl/bdc_ring_tx.f
dv/unit/sched/bdc_sched_tb.sv
