[tasks]
bmc

[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS -G Pieces=1 --top bdc_tag_tracker_formal bdc_pkg.sv bdc_ram_1r1w_macro.sv bdc_ram_1r1w_tiled.sv bdc_ram_1r1w.sv bdc_fifo.sv bdc_steady_time.sv bdc_tag_time.sv bdc_tag_deadline_queue.sv bdc_tag_cycles.sv bdc_tag_arrivals.sv bdc_tag_lookup.sv bdc_tag_change.sv bdc_tag_deadline_check.sv bdc_tag_alloc.sv bdc_tag_tracker.sv bdc_tag_tracker_check.sv bdc_tag_pieces_check.sv bdc_tag_turn_check.sv bdc_tag_tracker_formal.sv
prep -top bdc_tag_tracker_formal

[files]
rtl/bdc_pkg.sv
rtl/common/bdc_ram_1r1w_macro.sv
rtl/common/bdc_ram_1r1w_tiled.sv
rtl/common/bdc_ram_1r1w.sv
rtl/common/bdc_fifo.sv
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_tag_time.sv
rtl/ring/bdc_tag_deadline_queue.sv
rtl/ring/bdc_tag_cycles.sv
rtl/ring/bdc_tag_arrivals.sv
rtl/ring/bdc_tag_lookup.sv
rtl/ring/bdc_tag_change.sv
rtl/ring/bdc_tag_deadline_check.sv
rtl/ring/bdc_tag_alloc.sv
rtl/ring/bdc_tag_tracker.sv
dv/formal/bdc_tag_tracker_check.sv
dv/formal/bdc_tag_pieces_check.sv
dv/formal/bdc_tag_turn_check.sv
dv/formal/bdc_tag_tracker_formal.sv
