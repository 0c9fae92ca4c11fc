rtl/common/models/bdc_fakeram_sp_model.sv
rtl/common/models/bdc_fakeregfile_model.sv
rtl/common/models/bdc_model_fakeram7_128x64.sv
rtl/common/models/bdc_model_fakeram7_2048x39.sv
rtl/common/models/bdc_model_fakeram7_256x256.sv
rtl/common/models/bdc_model_fakeram7_256x32.sv
rtl/common/models/bdc_model_fakeram7_256x34.sv
rtl/common/models/bdc_model_fakeram7_64x21.sv
rtl/common/models/bdc_model_fakeram7_64x25.sv
rtl/common/models/bdc_model_fakeram7_64x256.sv
rtl/common/models/bdc_model_fakeram7_64x28.sv
rtl/common/models/bdc_model_fakeregfile_128x64.sv
rtl/common/models/bdc_model_fakeregfile_32x46.sv
rtl/common/models/bdc_model_fakeregfile_64x64.sv
rtl/common/models/bdc_model_icgx1.sv
