TESTS += return_proc

return_proc_FILES := dv/unit/return_proc/bdc_return_proc_tb.f
return_proc_TOP := bdc_return_proc_tb
return_proc_SEEDS := 1 2 3 4
return_proc_PLUSARGS :=
return_proc_UNIT := ring

# linted and elaborated on its own until the ring build takes it in
LINT_GROUPS += RING_RETURN_PROC
RING_RETURN_PROC_FILES := rtl/bdc_return_proc.f
RING_RETURN_PROC_TOP := bdc_return_proc

# cutting of caught copies into pieces at every window size
TESTS += return_pieces

return_pieces_FILES := dv/unit/return_proc/bdc_return_pieces_tb.f
return_pieces_TOP := bdc_return_pieces_tb
return_pieces_SEEDS := 1 2
return_pieces_PLUSARGS :=
return_pieces_UNIT := ring
