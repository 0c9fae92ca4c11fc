TESTS += sync_io

sync_io_FILES := dv/unit/sync_io/bdc_sync_io_tb.f
sync_io_TOP := bdc_sync_io_tb
sync_io_SEEDS := 1 2 3
sync_io_PLUSARGS :=
sync_io_UNIT := sync_io
