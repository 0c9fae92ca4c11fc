TESTS += models

models_FILES := dv/unit/models/bdc_models_tb.f
models_TOP := bdc_models_tb
models_SEEDS := 1 2
models_PLUSARGS :=
models_UNIT := models

TB_LINT_GROUPS += MODELS
MODELS_FILES := dv/unit/models/bdc_models_tb.f
MODELS_TOP := bdc_models_tb
