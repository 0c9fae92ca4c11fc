+incdir+dv/unit/common
+incdir+dv/unit/redundancy
rtl/bdc_pkg.sv
rtl/ring/bdc_steady_time.sv
rtl/ring/bdc_redundancy_heal.sv
rtl/ring/bdc_redundancy.sv
dv/unit/redundancy/bdc_redundancy_tb.sv
