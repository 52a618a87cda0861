-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/rate/rate.f
dv/tests/rate/fj_rate_lint.sv
