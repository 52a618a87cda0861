-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/sva/sva.f
-f dv/macros/macros.f
-f rtl/mem/mem.f
-f rtl/mem/sva/sva.f
-f rtl/rate/rate.f
-f rtl/rate/sva/sva.f
dv/tests/rate/fj_rate_tb.sv
