-f rtl/bdc_top.f
+incdir+dv/models
+incdir+dv/ref
+incdir+dv/tb
dv/models/bdc_model_pkg.sv
dv/models/bdc_gmii_phy_model.sv
dv/models/bdc_ring_model.sv
dv/models/bdc_axil_master_bfm.sv
dv/models/bdc_axi_master_bfm.sv
dv/models/bdc_axi_memory_model.sv
dv/ref/bdc_ref_pkg.sv
dv/tb/bdc_tb.sv
dv/tb/bdc_tb_cover.sv
dv/formal/bdc_tag_tracker_check.sv
dv/formal/bdc_tx_gate_check.sv
dv/formal/bdc_tag_turn_check.sv
dv/tb/bdc_tb_checks.sv
