+incdir+dv/unit/common
+incdir+dv/unit/tag_tracker
-f rtl/bdc_tag_tracker.f
dv/unit/common/bdc_tb_core_clock.sv
dv/formal/bdc_tag_pieces_check.sv
dv/formal/bdc_tag_service_check.sv
dv/unit/tag_tracker/bdc_tag_tracker_tb.sv
