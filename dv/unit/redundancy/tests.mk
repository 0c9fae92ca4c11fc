TESTS += redundancy

redundancy_FILES := dv/unit/redundancy/bdc_redundancy_tb.f
redundancy_TOP := bdc_redundancy_tb
redundancy_SEEDS := 1 2 3 4
redundancy_PLUSARGS :=
redundancy_UNIT := redundancy
