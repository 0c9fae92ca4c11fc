TESTS += timebase_exact timebase_map

timebase_exact_FILES := dv/unit/timebase/bdc_timebase_tb.f
timebase_exact_TOP := bdc_timebase_tb
timebase_exact_SEEDS := 1 2
timebase_exact_PLUSARGS := +test=exact
timebase_exact_UNIT := timebase

timebase_map_FILES := dv/unit/timebase/bdc_timebase_tb.f
timebase_map_TOP := bdc_timebase_tb
timebase_map_SEEDS := 1 2 3
timebase_map_PLUSARGS := +test=map
timebase_map_UNIT := timebase

# the conversion helpers are instantiated by other units, so they are linted
# and elaborated on their own as well
LINT_GROUPS += TIME_COUNT_TO_TIME TIME_TIME_TO_COUNT
TIME_COUNT_TO_TIME_FILES := rtl/bdc_timebase.f
TIME_COUNT_TO_TIME_TOP := bdc_count_to_time
TIME_TIME_TO_COUNT_FILES := rtl/bdc_timebase.f
TIME_TIME_TO_COUNT_TOP := bdc_time_to_count
