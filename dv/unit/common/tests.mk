TESTS += common_fifo common_async_fifo common_async_fifo_reset common_ram common_ram_macro common_sync

common_fifo_FILES := dv/unit/common/bdc_fifo_tb.f
common_fifo_TOP := bdc_fifo_tb
common_fifo_SEEDS := 1 2 3
common_fifo_PLUSARGS :=
common_fifo_UNIT := common

common_async_fifo_FILES := dv/unit/common/bdc_async_fifo_tb.f
common_async_fifo_TOP := bdc_async_fifo_tb
common_async_fifo_SEEDS := 1 2 3
common_async_fifo_PLUSARGS :=
common_async_fifo_UNIT := common

common_async_fifo_reset_FILES := dv/unit/common/bdc_async_fifo_reset_tb.f
common_async_fifo_reset_TOP := bdc_async_fifo_reset_tb
common_async_fifo_reset_SEEDS := 1 2 3
common_async_fifo_reset_PLUSARGS :=
common_async_fifo_reset_UNIT := common

common_ram_FILES := dv/unit/common/bdc_ram_tb.f
common_ram_TOP := bdc_ram_tb
common_ram_SEEDS := 1 2
common_ram_PLUSARGS :=
common_ram_UNIT := common

common_ram_macro_FILES := dv/unit/common/bdc_ram_macro_tb.f
common_ram_macro_TOP := bdc_ram_tb
common_ram_macro_SEEDS := 1 2
common_ram_macro_PLUSARGS :=
common_ram_macro_UNIT := common

common_sync_FILES := dv/unit/common/bdc_sync_tb.f
common_sync_TOP := bdc_sync_tb
common_sync_SEEDS := 1 2 3
common_sync_PLUSARGS :=
common_sync_UNIT := common
