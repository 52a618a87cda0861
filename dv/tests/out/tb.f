-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/sva/sva.f
-f dv/macros/macros.f
-f rtl/mem/mem.f
-f rtl/mem/sva/sva.f
-f rtl/out/out.f
-f rtl/out/sva/sva.f
dv/tests/out/fj_out_tb.sv
