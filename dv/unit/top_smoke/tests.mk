TESTS += top_smoke top_ready top_loop top_loop1

top_smoke_FILES := dv/unit/top_smoke/bdc_top_smoke_tb.f
top_smoke_TOP := bdc_top_smoke_tb
top_smoke_SEEDS := 1 2
top_smoke_PLUSARGS := +test=smoke
top_smoke_UNIT := top

top_ready_FILES := dv/unit/top_smoke/bdc_top_smoke_tb.f
top_ready_TOP := bdc_top_smoke_tb
top_ready_SEEDS := 1
top_ready_PLUSARGS := +test=ready
top_ready_UNIT := top
top_ready_BUILD := top_smoke

top_loop_FILES := dv/unit/top_smoke/bdc_top_smoke_tb.f
top_loop_TOP := bdc_top_smoke_tb
top_loop_SEEDS := 1 2
top_loop_PLUSARGS := +test=loop
top_loop_UNIT := top
top_loop_BUILD := top_smoke

top_loop1_FILES := dv/unit/top_smoke/bdc_top_smoke_tb.f
top_loop1_TOP := bdc_top_smoke_tb
top_loop1_SEEDS := 1
top_loop1_PLUSARGS := +test=loop +loop_ring=1
top_loop1_UNIT := top
top_loop1_BUILD := top_smoke
