-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/common/sva/sva.f
-f rtl/mq/mq.f
-f rtl/mq/sva/sva.f
dv/tests/coder/fj_engine_tb.sv
