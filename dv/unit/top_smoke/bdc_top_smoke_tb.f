-f rtl/bdc_top.f
dv/unit/top_smoke/bdc_top_smoke_tb.sv
