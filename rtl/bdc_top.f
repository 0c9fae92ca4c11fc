rtl/bdc_pkg.sv
rtl/common/bdc_reset_sync.sv
rtl/common/bdc_sync_bit.sv
rtl/common/bdc_sync_gray.sv
rtl/common/bdc_reset_bridge.sv
rtl/common/bdc_clock_gate.sv
rtl/common/bdc_ram_sp_macro.sv
rtl/common/bdc_ram_sp_tiled.sv
rtl/common/bdc_ram_sp.sv
rtl/common/bdc_ram_1r1w_macro.sv
rtl/common/bdc_ram_1r1w_tiled.sv
rtl/common/bdc_ram_1r1w.sv
rtl/common/bdc_fifo.sv
rtl/common/bdc_async_fifo.sv
rtl/time/bdc_gmii_counter.sv
rtl/time/bdc_time_map.sv
rtl/time/bdc_count_to_time.sv
rtl/time/bdc_time_to_count.sv
rtl/time/bdc_timebase.sv
rtl/time/bdc_servo.sv
rtl/time/bdc_sync_pulse.sv
rtl/time/bdc_sync_latch.sv
rtl/time/bdc_sync_io.sv
rtl/mac/bdc_mac_crc32.sv
rtl/mac/bdc_mac_tx.sv
rtl/mac/bdc_mac_rx.sv
rtl/mac/bdc_mac_rx_out.sv
rtl/mac/bdc_mac_stats.sv
rtl/mac/bdc_mac.sv
rtl/ring/bdc_sched_cursor.sv
rtl/ring/bdc_sched_anchor.sv
rtl/ring/bdc_sched_launches.sv
rtl/ring/bdc_sched_gate.sv
rtl/ring/bdc_sched_request.sv
rtl/ring/bdc_sched_table.sv
rtl/ring/bdc_sched.sv
rtl/ring/bdc_launch_count.sv
rtl/ring/bdc_frame_builder.sv
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_tx_mux_gate.sv
rtl/ring/bdc_tx_mux.sv
rtl/ring/bdc_rx_reset_window.sv
rtl/ring/bdc_rx_buffer.sv
rtl/ring/bdc_image_banks.sv
rtl/ring/bdc_image_mem.sv
rtl/ring/bdc_tag_time.sv
rtl/ring/bdc_tag_deadline_queue.sv
rtl/ring/bdc_tag_cycles.sv
rtl/ring/bdc_tag_arrivals.sv
rtl/ring/bdc_tag_lookup.sv
rtl/ring/bdc_tag_change.sv
rtl/ring/bdc_tag_deadline_check.sv
rtl/ring/bdc_tag_alloc.sv
rtl/ring/bdc_tag_tracker.sv
rtl/ring/bdc_dc_engine_check.sv
rtl/ring/bdc_return_stream.sv
rtl/ring/bdc_return_image.sv
rtl/ring/bdc_return_retire.sv
rtl/ring/bdc_fast_cycle_wait.sv
rtl/ring/bdc_return_pieces.sv
rtl/ring/bdc_return_proc.sv
rtl/ring/bdc_redundancy_heal.sv
rtl/ring/bdc_redundancy.sv
rtl/ring/bdc_redundancy_gate.sv
rtl/ring/bdc_dc_engine_mul.sv
rtl/ring/bdc_dc_engine_calc.sv
rtl/ring/bdc_dc_engine_break.sv
rtl/ring/bdc_dc_engine_table.sv
rtl/ring/bdc_dc_engine_parse.sv
rtl/ring/bdc_dc_engine_frame.sv
rtl/ring/bdc_dc_engine_convert.sv
rtl/ring/bdc_dc_engine_time.sv
rtl/ring/bdc_dc_engine_update.sv
rtl/ring/bdc_dc_engine_alloc.sv
rtl/ring/bdc_dc_engine.sv
rtl/ring/bdc_ring_status.sv
rtl/ring/bdc_ring.sv
rtl/host/bdc_regs_global.sv
rtl/host/bdc_regs_time.sv
rtl/host/bdc_regs_irq.sv
rtl/host/bdc_regs_error_log.sv
rtl/host/bdc_regs_ring.sv
rtl/host/bdc_regs_sync.sv
rtl/host/bdc_regs_red.sv
rtl/host/bdc_regs_servo.sv
rtl/host/bdc_regs_dc.sv
rtl/host/bdc_regs.sv
rtl/host/bdc_regs_answer.sv
rtl/host/bdc_regs_dma.sv
rtl/host/bdc_dma_read.sv
rtl/host/bdc_dma_write.sv
rtl/host/bdc_dma_slots.sv
rtl/host/bdc_dma_return.sv
rtl/host/bdc_dma_stamp.sv
rtl/host/bdc_dma_assign.sv
rtl/host/bdc_dma_gate.sv
rtl/host/bdc_dma_complete.sv
rtl/host/bdc_dma_entries.sv
rtl/host/bdc_dma.sv
rtl/host/bdc_image_port_burst.sv
rtl/host/bdc_image_port_read.sv
rtl/host/bdc_image_port_write.sv
rtl/host/bdc_image_port.sv
rtl/top/bdc_resets.sv
rtl/top/bdc_top.sv
