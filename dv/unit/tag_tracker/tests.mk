TESTS += tag_tracker

tag_tracker_FILES := dv/unit/tag_tracker/bdc_tag_tracker_tb.f
tag_tracker_TOP := bdc_tag_tracker_tb
tag_tracker_SEEDS := 1 2 3 4
tag_tracker_PLUSARGS :=
tag_tracker_UNIT := ring

# linted and elaborated on its own until the ring build takes it in
LINT_GROUPS += RING_TAG_TRACKER
RING_TAG_TRACKER_FILES := rtl/bdc_tag_tracker.f
RING_TAG_TRACKER_TOP := bdc_tag_tracker
