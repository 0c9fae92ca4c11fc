rtl/bdc_pkg.sv
-f rtl/bdc_common.f
rtl/time/bdc_time_to_count.sv
rtl/time/bdc_count_to_time.sv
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
