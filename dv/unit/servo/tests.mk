SERVO_TESTS := servo_real servo_step servo_outlier servo_windup servo_hold servo_gains servo_reset
TESTS += $(SERVO_TESTS)

# every servo test shares one simulator build
$(foreach test,$(SERVO_TESTS),$(eval $(test)_FILES := dv/unit/servo/bdc_servo_tb.f))
$(foreach test,$(SERVO_TESTS),$(eval $(test)_TOP := bdc_servo_tb))
$(foreach test,$(SERVO_TESTS),$(eval $(test)_UNIT := servo))
$(foreach test,$(filter-out servo_real,$(SERVO_TESTS)),$(eval $(test)_BUILD := servo_real))

servo_real_SEEDS := 1 2 3
servo_real_PLUSARGS := +test=real
servo_step_SEEDS := 1 2
servo_step_PLUSARGS := +test=step
servo_outlier_SEEDS := 1 2
servo_outlier_PLUSARGS := +test=outlier
servo_windup_SEEDS := 1 2
servo_windup_PLUSARGS := +test=windup
servo_hold_SEEDS := 1 2
servo_hold_PLUSARGS := +test=hold
servo_gains_SEEDS := 1 2 3
servo_gains_PLUSARGS := +test=gains
servo_reset_SEEDS := 1 2
servo_reset_PLUSARGS := +test=reset
