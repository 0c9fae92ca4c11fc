DC_ENGINE_TESTS := dc_exact dc_precise dc_long dc_short dc_lost dc_silent dc_abort dc_broken dc_check dc_break dc_break_first \
                   dc_heal dc_heal_reversed dc_heal_return dc_heal_retry dc_heal_fallback dc_heal_abort \
                   dc_heal_break dc_heal_hold_lost dc_heal_fallback_lost \
                   dc_heal_return_retry dc_heal_fallback_release dc_hold_failed dc_heal_stale dc_withdraw \
                   dc_start_busy dc_reversed_start dc_heal_break_closed dc_heal_first \
                   dc_heal_release_lost dc_heal_break_moved dc_heal_break_moved_far \
                   dc_read_overlap dc_window_writes dc_heal_break_gate dc_heal_break_near_again \
                   dc_step_rounds dc_step_rate dc_heal_step
TESTS += $(DC_ENGINE_TESTS)

# every DC engine test shares one simulator build
$(foreach test,$(DC_ENGINE_TESTS),$(eval $(test)_FILES := dv/unit/dc_engine/bdc_dc_engine_tb.f))
$(foreach test,$(DC_ENGINE_TESTS),$(eval $(test)_TOP := bdc_dc_engine_tb))
$(foreach test,$(DC_ENGINE_TESTS),$(eval $(test)_UNIT := dc_engine))
$(foreach test,$(filter-out dc_exact,$(DC_ENGINE_TESTS)),$(eval $(test)_BUILD := dc_exact))

dc_exact_SEEDS := 1 2
dc_exact_PLUSARGS := +test=exact
dc_precise_SEEDS := 1 2 3
dc_precise_PLUSARGS := +test=precise
dc_long_SEEDS := 1
dc_long_PLUSARGS := +test=long
dc_short_SEEDS := 1
dc_short_PLUSARGS := +test=short
dc_lost_SEEDS := 1
dc_lost_PLUSARGS := +test=lost
dc_silent_SEEDS := 1
dc_silent_PLUSARGS := +test=silent
dc_abort_SEEDS := 1
dc_abort_PLUSARGS := +test=abort
dc_broken_SEEDS := 1
dc_broken_PLUSARGS := +test=broken
dc_check_SEEDS := 1
dc_check_PLUSARGS := +test=check
dc_break_SEEDS := 1
dc_break_PLUSARGS := +test=break
dc_break_first_SEEDS := 1
dc_break_first_PLUSARGS := +test=break_first
dc_heal_SEEDS := 1
dc_heal_PLUSARGS := +test=heal
dc_heal_reversed_SEEDS := 1
dc_heal_reversed_PLUSARGS := +test=heal_reversed
dc_heal_return_SEEDS := 1
dc_heal_return_PLUSARGS := +test=heal_return
dc_heal_retry_SEEDS := 1
dc_heal_retry_PLUSARGS := +test=heal_retry
dc_heal_fallback_SEEDS := 1
dc_heal_fallback_PLUSARGS := +test=heal_fallback
dc_heal_abort_SEEDS := 1
dc_heal_abort_PLUSARGS := +test=heal_abort
dc_heal_break_SEEDS := 1
dc_heal_break_PLUSARGS := +test=heal_break
dc_heal_hold_lost_SEEDS := 1
dc_heal_hold_lost_PLUSARGS := +test=heal_hold_lost
dc_heal_fallback_lost_SEEDS := 1
dc_heal_fallback_lost_PLUSARGS := +test=heal_fallback_lost
dc_heal_return_retry_SEEDS := 1
dc_heal_return_retry_PLUSARGS := +test=heal_return_retry
dc_heal_fallback_release_SEEDS := 1
dc_heal_fallback_release_PLUSARGS := +test=heal_fallback_release
dc_hold_failed_SEEDS := 1
dc_hold_failed_PLUSARGS := +test=hold_failed
dc_heal_stale_SEEDS := 1
dc_heal_stale_PLUSARGS := +test=heal_stale
dc_withdraw_SEEDS := 1
dc_withdraw_PLUSARGS := +test=withdraw
dc_start_busy_SEEDS := 1
dc_start_busy_PLUSARGS := +test=start_busy
dc_reversed_start_SEEDS := 1
dc_reversed_start_PLUSARGS := +test=reversed_start
dc_heal_break_closed_SEEDS := 1
dc_heal_break_closed_PLUSARGS := +test=heal_break_closed
dc_heal_first_SEEDS := 1
dc_heal_first_PLUSARGS := +test=heal_first
dc_heal_release_lost_SEEDS := 1
dc_heal_release_lost_PLUSARGS := +test=heal_release_lost
dc_heal_break_moved_SEEDS := 1
dc_heal_break_moved_PLUSARGS := +test=heal_break_moved
dc_heal_break_moved_far_SEEDS := 1
dc_heal_break_moved_far_PLUSARGS := +test=heal_break_moved_far
dc_read_overlap_SEEDS := 1
dc_read_overlap_PLUSARGS := +test=read_overlap
dc_window_writes_SEEDS := 1
dc_window_writes_PLUSARGS := +test=window_writes
dc_heal_break_gate_SEEDS := 1
dc_heal_break_gate_PLUSARGS := +test=heal_break_gate
dc_heal_break_near_again_SEEDS := 1
dc_heal_break_near_again_PLUSARGS := +test=heal_break_near_again
dc_step_rounds_SEEDS := 1 2
dc_step_rounds_PLUSARGS := +test=step_rounds
dc_step_rate_SEEDS := 1 2
dc_step_rate_PLUSARGS := +test=step_rate
dc_heal_step_SEEDS := 1
dc_heal_step_PLUSARGS := +test=heal_step
