-f rtl/pkg/pkg.f
-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/mem/mem.f
-f rtl/ingest/ingest.f
-f rtl/dwt/dwt.f
-f rtl/cbuild/cbuild.f
-f rtl/sched/sched.f
-f rtl/rdest/rdest.f
-f rtl/t1/t1.f
-f rtl/mq/mq.f
-f rtl/rate/rate.f
-f rtl/t2/t2.f
-f rtl/out/out.f
rtl/fj_top.sv
