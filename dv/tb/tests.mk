# top-level tests: one testbench, one simulator build shared by every test
TOP_TESTS := regs regs_unbuilt ref_self tx cyclic launch returns lost tags_full c4 rx_full r4 r7 r8 c2 resets random
TESTS += $(addprefix top_,$(TOP_TESTS))

# The top testbench's C++ takes most of a run of every check, so it builds on more cores.
top_regs_VERILATOR_JOBS := 6

define top_test
top_$(1)_FILES := dv/tb/bdc_tb.f
top_$(1)_TOP := bdc_tb
top_$(1)_BUILD := top_regs
top_$(1)_UNIT := top
top_$(1)_SEEDS := 1
top_$(1)_PLUSARGS := +test=$(1) +watchdog=$(2)
endef

$(eval $(call top_test,regs,400000))
$(eval $(call top_test,regs_unbuilt,200000))
$(eval $(call top_test,ref_self,100000))
$(eval $(call top_test,tx,1500000))
$(eval $(call top_test,cyclic,1500000))
$(eval $(call top_test,launch,800000))
$(eval $(call top_test,returns,1000000))
$(eval $(call top_test,lost,1500000))
$(eval $(call top_test,tags_full,1200000))
$(eval $(call top_test,c4,2000000))
$(eval $(call top_test,rx_full,4000000))
$(eval $(call top_test,r4,1000000))
$(eval $(call top_test,r7,2000000))
$(eval $(call top_test,r8,1200000))
$(eval $(call top_test,c2,1000000))
$(eval $(call top_test,resets,1200000))
$(eval $(call top_test,random,2000000))

# redundancy: breaks, forwarding and healing
RED_TESTS := break_first break_last break_middle break_frame break_middle_fit break_frame_fit break_sweep break_sweep_2 break_flap break_second break_commit break_pieces break_pieces_dc r10 c1 c5 c6
TESTS += $(addprefix top_,$(RED_TESTS))
$(eval $(call top_test,break_first,4000000))
$(eval $(call top_test,break_last,4000000))
$(eval $(call top_test,break_middle,4000000))
$(eval $(call top_test,break_frame,4000000))
$(eval $(call top_test,break_middle_fit,4000000))
$(eval $(call top_test,break_frame_fit,4000000))
$(eval $(call top_test,break_sweep,20000000))
$(eval $(call top_test,break_sweep_2,20000000))
$(eval $(call top_test,break_flap,28000000))
$(eval $(call top_test,break_second,16000000))
$(eval $(call top_test,break_commit,2000000))
$(eval $(call top_test,break_pieces,4000000))
$(eval $(call top_test,break_pieces_dc,24000000))
$(eval $(call top_test,r10,2500000))
$(eval $(call top_test,c1,2500000))
$(eval $(call top_test,c5,2500000))
$(eval $(call top_test,c6,14000000))

# the other orders of a second break while broken and its repairs
RED2_TESTS := break_order_24_42 break_order_42_24 break_order_42_42
TESTS += $(addprefix top_,$(RED2_TESTS))
$(foreach test,$(RED2_TESTS),$(eval $(call top_test,$(test),16000000)))

# break sources alone, each on a ring with no break
RED3_TESTS := break_sources
TESTS += $(addprefix top_,$(RED3_TESTS))
$(eval $(call top_test,break_sources,3000000))

# acyclic DMA and table commit
DMA_TESTS := dma dma_launch dma_guard dma_errors dma_reset table
TESTS += $(addprefix top_,$(DMA_TESTS))
$(eval $(call top_test,dma,1500000))
$(eval $(call top_test,dma_launch,1000000))
$(eval $(call top_test,dma_guard,800000))
$(eval $(call top_test,dma_errors,1500000))
$(eval $(call top_test,dma_reset,600000))
$(eval $(call top_test,table,1200000))

top_cyclic_SEEDS := 1 2
top_random_SEEDS := 1 2 3

# distributed clocks; every measurement spans the rate baseline of 2^24 ns
DC_TESTS := dc_delay dc_sync dc_servo dc_pulse dc_fail dc_c3 dc_heal
TESTS += $(addprefix top_,$(DC_TESTS))
$(eval $(call top_test,dc_delay,14000000))
$(eval $(call top_test,dc_sync,19000000))
$(eval $(call top_test,dc_servo,19000000))
$(eval $(call top_test,dc_pulse,1500000))
$(eval $(call top_test,dc_fail,4000000))
$(eval $(call top_test,dc_c3,17000000))
$(eval $(call top_test,dc_heal,28000000))

# The measurements of these tests span the DC engine's rate baseline of 2^24 ns, up to 58 ms
# of simulated time. On this testbench the four-state simulator runs 10 to 15 times faster than
# the Verilator build (top_break_flap: 48 against 3.6 us of simulated time a second, both on
# one loaded machine), so these run under the four-state simulator only.
LONG_TOP_TESTS := dc_delay dc_sync dc_servo dc_c3 dc_heal break_sweep break_sweep_2 break_flap break_second c6 \
  heal_reversed heal_reset break_pieces_dc
LONG_TOP_TESTS += $(RED2_TESTS)
$(foreach test,$(LONG_TOP_TESTS),$(eval top_$(test)_SIMS := sim4))

# DMA in broken mode, healing into reversed mode and back, a core reset in a healing
TESTS += top_dma_broken top_heal_reversed top_heal_reset
$(eval $(call top_test,dma_broken,2000000))
$(eval $(call top_test,heal_reversed,26000000))
$(eval $(call top_test,heal_reset,22000000))


# time steps, disable and enable, and resets under both rings' traffic
STEP_TESTS := step reenable tx_restart rx_short rx_reset_phase dma_reenable table_overlap
TESTS += $(addprefix top_,$(STEP_TESTS))
$(eval $(call top_test,step,3500000))
$(eval $(call top_test,reenable,3000000))
$(eval $(call top_test,tx_restart,1000000))
$(eval $(call top_test,rx_short,800000))
$(eval $(call top_test,rx_reset_phase,3000000))
$(eval $(call top_test,dma_reenable,1500000))
$(eval $(call top_test,table_overlap,600000))

# healing with the DC engine: a lost latch frame, a break in the healing on
# either side; every one spans the engine's 2^24 ns baseline
HEAL_TESTS := heal_lost heal_break_near heal_break_far heal_reset_start break_reversed
TESTS += $(addprefix top_,$(HEAL_TESTS))
$(eval $(call top_test,heal_lost,40000000))
$(eval $(call top_test,heal_break_near,40000000))
$(eval $(call top_test,heal_break_far,40000000))
$(eval $(call top_test,heal_reset_start,44000000))
$(eval $(call top_test,break_reversed,30000000))
LONG_TOP_TESTS += $(HEAL_TESTS)
$(foreach test,$(HEAL_TESTS),$(eval top_$(test)_SIMS := sim4))

# forwarding in pieces: a piece lost, single breaks on a 256-node ring, and
# a break sweep on it after a DC measurement, which runs under the
# four-state simulator only
PIECE_TESTS := break_pieces_lost break_pieces_dma break_pieces_long_1 break_pieces_long_2 break_pieces_long_3 break_sweep_pieces
TESTS += $(addprefix top_,$(PIECE_TESTS))
$(eval $(call top_test,break_pieces_lost,4000000))
$(eval $(call top_test,break_pieces_dma,4000000))
$(foreach part,1 2 3,$(eval $(call top_test,break_pieces_long_$(part),4000000)))
$(eval $(call top_test,break_sweep_pieces,24000000))
LONG_TOP_TESTS += break_sweep_pieces
top_break_sweep_pieces_SIMS := sim4

# returns that meet a due input swap
TESTS += top_image_due
$(eval $(call top_test,image_due,1500000))

# cases at the pins: a transmit reset over a lead point, time steps against
# the timeout, the sync outputs and a late slot, DC failure records, and
# launches through changes of the time base's rate
DEFECT_B_TESTS := d06_tx_reset_lead d07_step_timeout d08_step_sync d11_dc_failed_tag d14_rate_launch d16_step_last_slot
TESTS += $(addprefix top_,$(DEFECT_B_TESTS))
$(eval $(call top_test,d06_tx_reset_lead,800000))
$(eval $(call top_test,d07_step_timeout,1500000))
$(eval $(call top_test,d08_step_sync,1200000))
$(eval $(call top_test,d11_dc_failed_tag,4000000))
$(eval $(call top_test,d14_rate_launch,1200000))
$(eval $(call top_test,d16_step_last_slot,1200000))

# cases at the pins: overlapping register accesses, receive without
# preamble, port statistics, port enable, a frame after a receive reset and
# the time rate read back
DEFECT_A_TESTS := d01_axil_overlap d02_no_preamble d03_port_stats d04_port_disable d05_rx_reset_frame d17_time_rate
TESTS += $(addprefix top_,$(DEFECT_A_TESTS))
$(eval $(call top_test,d01_axil_overlap,200000))
$(eval $(call top_test,d02_no_preamble,1000000))
$(eval $(call top_test,d03_port_stats,800000))
$(eval $(call top_test,d04_port_disable,1000000))
$(eval $(call top_test,d05_rx_reset_frame,800000))
$(eval $(call top_test,d17_time_rate,300000))

# the servo's last rate after ENABLE is cleared, once a DC measurement has
# fed it; it spans the engine's 2^24 ns baseline
TESTS += top_d17_rate_servo
$(eval $(call top_test,d17_rate_servo,19000000))
LONG_TOP_TESTS += d17_rate_servo
top_d17_rate_servo_SIMS := sim4

# breaks and returns at the pins: a position after a cut last frame and a
# bad FCS on an intact ring, and pieces followed by copies that reach the
# pins close together
DEFECT_C_TESTS := d09_position_late d10_fcs_extend d12_piece_skew
TESTS += $(addprefix top_,$(DEFECT_C_TESTS))
$(eval $(call top_test,d09_position_late,2000000))
$(eval $(call top_test,d10_fcs_extend,1500000))
$(eval $(call top_test,d12_piece_skew,2500000))

# healings into reversed mode, one with a time step during its measurement;
# the measurements span the DC engine's rate baseline of 2^24 ns, so these
# run under the four-state simulator only
DEFECT_C_LONG_TESTS := d13_heal_p_quiet d15_step_idle d15_return_bound
TESTS += $(addprefix top_,$(DEFECT_C_LONG_TESTS))
$(eval $(call top_test,d13_heal_p_quiet,24000000))
$(eval $(call top_test,d15_step_idle,30000000))
$(eval $(call top_test,d15_return_bound,44000000))
LONG_TOP_TESTS += $(DEFECT_C_LONG_TESTS)
$(foreach test,$(DEFECT_C_LONG_TESTS),$(eval top_$(test)_SIMS := sim4))

# a disable between two build times of one cycle on each ring
TESTS += top_disable_mid_cycle
$(eval $(call top_test,disable_mid_cycle,1200000))

# frames kept across a time step, on the table of top_d16_step_last_slot
KEPT_TESTS := kept_forward kept_second_step kept_back_120
TESTS += $(addprefix top_,$(KEPT_TESTS))
$(foreach test,$(KEPT_TESTS),$(eval $(call top_test,$(test),1500000)))

# frames kept across a step that leaves their launch far from the new time,
# on rings of two nodes, each step followed by 20 cycles
FAR_STEP_TESTS := kept_far_forward kept_far_sweep kept_far_broken kept_far_back
TESTS += $(addprefix top_,$(FAR_STEP_TESTS))
$(eval $(call top_test,kept_far_forward,1500000))
$(eval $(call top_test,kept_far_sweep,2500000))
$(eval $(call top_test,kept_far_broken,2000000))
$(eval $(call top_test,kept_far_back,1500000))

# a frame whose copy is lost just before a forward step, on steps of 0.5 s
# and from 2^31 ns plus 0.1 s to 12 s, each case from a reset
TESTS += top_far_step_lost top_far_step_lost_control
$(eval $(call top_test,far_step_lost,3500000))
$(eval $(call top_test,far_step_lost_control,800000))

# the acyclic gate and the transmit-reset cutoff after steps back and loads,
# on a ring of three nodes with the time loaded to 3.5 s
STEP_GATE_TESTS := step_back_gate tx_reset_step_back
TESTS += $(addprefix top_,$(STEP_GATE_TESTS))
$(eval $(call top_test,step_back_gate,1500000))
$(eval $(call top_test,tx_reset_step_back,1500000))
