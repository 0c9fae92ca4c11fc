TESTS += ring_tx

ring_tx_FILES := dv/unit/ring_tx/bdc_ring_tx_tb.f
ring_tx_TOP := bdc_ring_tx_tb
ring_tx_SEEDS := 1 2 3 4
ring_tx_PLUSARGS :=
ring_tx_UNIT := ring

# the three transmit units are linted and elaborated on their own until the
# ring build joins them
LINT_GROUPS += RING_SCHED RING_BUILDER RING_TX_MUX
RING_SCHED_FILES := rtl/bdc_ring_tx.f
RING_SCHED_TOP := bdc_sched
RING_BUILDER_FILES := rtl/bdc_ring_tx.f
RING_BUILDER_TOP := bdc_frame_builder
RING_TX_MUX_FILES := rtl/bdc_ring_tx.f
RING_TX_MUX_TOP := bdc_tx_mux
