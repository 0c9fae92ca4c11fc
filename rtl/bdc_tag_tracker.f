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
