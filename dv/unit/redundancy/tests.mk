TESTS += redundancy

redundancy_FILES := dv/unit/redundancy/bdc_redundancy_tb.f
redundancy_TOP := bdc_redundancy_tb
redundancy_SEEDS := 1 2 3 4
redundancy_PLUSARGS :=
redundancy_UNIT := redundancy

# the acyclic arbiter with the two transmit muxes of a ring
TESTS += acyclic

acyclic_FILES := dv/unit/redundancy/bdc_acyclic_tb.f
acyclic_TOP := bdc_acyclic_tb
acyclic_SEEDS := 1 2 3
acyclic_PLUSARGS :=
acyclic_UNIT := redundancy

# status words at retirement with the window of S launches overtaken at a return
TESTS += retire_window

retire_window_FILES := dv/unit/redundancy/bdc_retire_tb.f
retire_window_TOP := bdc_retire_tb
retire_window_SEEDS := 1 2 3
retire_window_PLUSARGS :=
retire_window_UNIT := redundancy

# a caught copy's wait for a gap across steps and loads of the time
TESTS += forward_wait

forward_wait_FILES := dv/unit/redundancy/bdc_forward_wait_tb.f
forward_wait_TOP := bdc_forward_wait_tb
forward_wait_SEEDS := 1 2 3
forward_wait_PLUSARGS :=
forward_wait_UNIT := redundancy
