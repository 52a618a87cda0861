-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/sva/sva.f
-f dv/macros/macros.f
-f rtl/mem/mem.f
-f rtl/mem/sva/sva.f
-f rtl/t2/t2.f
-f rtl/t2/sva/sva.f
dv/tests/t2/fj_t2_tb.sv
