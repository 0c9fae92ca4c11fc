+incdir+dv/models
+incdir+dv/unit/dma
-f rtl/bdc_dma.f
dv/models/bdc_model_pkg.sv
dv/models/bdc_axi_memory_model.sv
dv/unit/dma/bdc_dma_tb.sv
