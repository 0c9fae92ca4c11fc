+incdir+dv/unit/common
+incdir+dv/unit/tag_tracker
-f rtl/bdc_tag_tracker.f
dv/unit/tag_tracker/bdc_tag_tracker_tb.sv
