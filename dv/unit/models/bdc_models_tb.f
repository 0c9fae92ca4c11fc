+incdir+dv/models
+incdir+dv/unit/models
rtl/bdc_pkg.sv
dv/models/bdc_model_pkg.sv
dv/models/bdc_gmii_phy_model.sv
dv/models/bdc_ring_model.sv
dv/models/bdc_axil_master_bfm.sv
dv/models/bdc_axi_master_bfm.sv
dv/models/bdc_axi_memory_model.sv
dv/unit/models/bdc_models_main.sv
dv/unit/models/bdc_models_axi_tb.sv
dv/unit/models/bdc_models_tb.sv
