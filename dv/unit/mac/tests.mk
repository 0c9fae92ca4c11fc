TESTS += mac_unit

mac_unit_FILES := dv/unit/mac/bdc_mac_tb.f
mac_unit_TOP := bdc_mac_tb
mac_unit_SEEDS := 1 2
mac_unit_PLUSARGS :=
mac_unit_UNIT := mac
