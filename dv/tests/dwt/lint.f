-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/sva/sva.f
-f rtl/dwt/dwt.f
-f rtl/dwt/sva/sva.f
dv/tests/dwt/fj_dwt_tb.sv
