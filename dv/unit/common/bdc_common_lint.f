-f rtl/bdc_common.f
dv/unit/common/bdc_common_lint_top.sv
