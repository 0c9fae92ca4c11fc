# units synthesized alone: <unit>_SYNTH_TOP, _SYNTH_FILES and _SYNTH_SDC

SYNTH_UNITS :=

SYNTH_UNITS += common
common_SYNTH_TOP := bdc_common_lint_top
common_SYNTH_FILES := dv/unit/common/bdc_common_lint.f
common_SYNTH_SDC := syn/bdc_common.sdc

SYNTH_UNITS += bdc_mac
bdc_mac_SYNTH_FILES := rtl/bdc_mac.f
bdc_mac_SYNTH_SDC := syn/bdc_mac.sdc

SYNTH_UNITS += bdc_timebase
bdc_timebase_SYNTH_FILES := rtl/bdc_timebase.f
bdc_timebase_SYNTH_SDC := syn/bdc_timebase.sdc

SYNTH_UNITS += bdc_servo
bdc_servo_SYNTH_FILES := rtl/bdc_servo.f
bdc_servo_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_sync_io
bdc_sync_io_SYNTH_FILES := rtl/bdc_sync_io.f
bdc_sync_io_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_count_to_time
bdc_count_to_time_SYNTH_FILES := rtl/bdc_timebase.f
bdc_count_to_time_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_time_to_count
bdc_time_to_count_SYNTH_FILES := rtl/bdc_timebase.f
bdc_time_to_count_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_sched
bdc_sched_SYNTH_FILES := rtl/bdc_ring_tx.f
bdc_sched_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_frame_builder
bdc_frame_builder_SYNTH_FILES := rtl/bdc_ring_tx.f
bdc_frame_builder_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_tx_mux
bdc_tx_mux_SYNTH_FILES := rtl/bdc_ring_tx.f
bdc_tx_mux_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_regs
bdc_regs_SYNTH_FILES := rtl/bdc_top.f
bdc_regs_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_regs_sync
bdc_regs_sync_SYNTH_FILES := rtl/bdc_top.f
bdc_regs_sync_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_regs_red
bdc_regs_red_SYNTH_FILES := rtl/bdc_redundancy.f
bdc_regs_red_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_regs_servo
bdc_regs_servo_SYNTH_FILES := rtl/bdc_top.f
bdc_regs_servo_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_regs_dc
bdc_regs_dc_SYNTH_FILES := rtl/bdc_top.f
bdc_regs_dc_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_regs_dma
bdc_regs_dma_SYNTH_FILES := rtl/bdc_top.f
bdc_regs_dma_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_image_mem
bdc_image_mem_SYNTH_FILES := rtl/bdc_image_mem.f
bdc_image_mem_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_image_port
bdc_image_port_SYNTH_FILES := rtl/bdc_image_port.f
bdc_image_port_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_rx_buffer
bdc_rx_buffer_SYNTH_FILES := rtl/bdc_rx_buffer.f
bdc_rx_buffer_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_return_proc
bdc_return_proc_SYNTH_FILES := rtl/bdc_return_proc.f
bdc_return_proc_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_return_pieces
bdc_return_pieces_SYNTH_FILES := rtl/bdc_return_proc.f
bdc_return_pieces_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_tag_tracker
bdc_tag_tracker_SYNTH_FILES := rtl/bdc_tag_tracker.f
bdc_tag_tracker_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_dma
bdc_dma_SYNTH_FILES := rtl/bdc_dma.f
bdc_dma_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_redundancy
bdc_redundancy_SYNTH_FILES := rtl/bdc_redundancy.f
bdc_redundancy_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_redundancy_gate
bdc_redundancy_gate_SYNTH_FILES := rtl/bdc_redundancy.f
bdc_redundancy_gate_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_dc_engine
bdc_dc_engine_SYNTH_FILES := rtl/bdc_dc_engine.f
bdc_dc_engine_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_dc_engine_alloc
bdc_dc_engine_alloc_SYNTH_FILES := rtl/bdc_dc_engine.f
bdc_dc_engine_alloc_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_dc_engine_check
bdc_dc_engine_check_SYNTH_FILES := rtl/bdc_dc_engine.f
bdc_dc_engine_check_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_ring_status
bdc_ring_status_SYNTH_FILES := rtl/bdc_ring_status.f
bdc_ring_status_SYNTH_SDC := syn/bdc_unit_core.sdc

SYNTH_UNITS += bdc_resets
bdc_resets_SYNTH_FILES := rtl/bdc_resets.f
bdc_resets_SYNTH_SDC := syn/bdc_layout.sdc

# the whole block
SYNTH_TOP := bdc_top
SYNTH_TOP_FILES := rtl/bdc_top.f
SYNTH_TOP_SDC := syn/bdc_top.sdc
SYNTH_TOP_CLOCKS := clk gmii_tx_clk gmii_rx_clk0 gmii_rx_clk1 gmii_rx_clk2 gmii_rx_clk3
