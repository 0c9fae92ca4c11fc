# the acyclic DMA against the AXI memory model, with a reference of each
# descriptor's completion written from the specification
TESTS += dma_normal dma_errors dma_halt dma_reset dma_merge dma_steps

dma_normal_FILES := dv/unit/dma/bdc_dma_tb.f
dma_normal_TOP := bdc_dma_tb
dma_normal_SEEDS := 1 2 3
dma_normal_PLUSARGS := +test=normal
dma_normal_UNIT := dma

dma_errors_FILES := dv/unit/dma/bdc_dma_tb.f
dma_errors_TOP := bdc_dma_tb
dma_errors_SEEDS := 1 2 3
dma_errors_PLUSARGS := +test=errors
dma_errors_UNIT := dma
dma_errors_BUILD := dma_normal

dma_halt_FILES := dv/unit/dma/bdc_dma_tb.f
dma_halt_TOP := bdc_dma_tb
dma_halt_SEEDS := 1 2
dma_halt_PLUSARGS := +test=halt
dma_halt_UNIT := dma
dma_halt_BUILD := dma_normal

dma_reset_FILES := dv/unit/dma/bdc_dma_tb.f
dma_reset_TOP := bdc_dma_tb
dma_reset_SEEDS := 1 2
dma_reset_PLUSARGS := +test=reset
dma_reset_UNIT := dma
dma_reset_BUILD := dma_normal

dma_merge_FILES := dv/unit/dma/bdc_dma_tb.f
dma_merge_TOP := bdc_dma_tb
dma_merge_SEEDS := 1 2
dma_merge_PLUSARGS := +test=merge
dma_merge_UNIT := dma
dma_merge_BUILD := dma_normal

dma_steps_FILES := dv/unit/dma/bdc_dma_tb.f
dma_steps_TOP := bdc_dma_tb
dma_steps_SEEDS := 1 2 3
dma_steps_PLUSARGS := +test=steps
dma_steps_UNIT := dma
dma_steps_BUILD := dma_normal
