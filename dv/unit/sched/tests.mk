TESTS += sched_table

sched_table_FILES := dv/unit/sched/bdc_sched_tb.f
sched_table_TOP := bdc_sched_tb
sched_table_SEEDS := 1 2 3
sched_table_PLUSARGS :=
sched_table_UNIT := sched
