TESTS += rx_buffer

rx_buffer_FILES := dv/unit/rx_buffer/bdc_rx_buffer_tb.f
rx_buffer_TOP := bdc_rx_buffer_tb
rx_buffer_SEEDS := 1 2 3 4
rx_buffer_PLUSARGS :=
rx_buffer_UNIT := ring

# linted and elaborated on its own until the ring build takes it in
LINT_GROUPS += RING_RX_BUFFER
RING_RX_BUFFER_FILES := rtl/bdc_rx_buffer.f
RING_RX_BUFFER_TOP := bdc_rx_buffer
