-f rtl/fj_top.f
-f dv/macros/macros.f
-f rtl/common/sva/sva.f
-f rtl/csr/sva/sva.f
-f rtl/mem/sva/sva.f
-f rtl/sched/sva/sva.f
-f rtl/ingest/sva/sva.f
-f rtl/dwt/sva/sva.f
-f rtl/cbuild/sva/sva.f
-f rtl/rdest/sva/sva.f
-f rtl/t1/sva/sva.f
-f rtl/mq/sva/sva.f
-f rtl/rate/sva/sva.f
-f rtl/t2/sva/sva.f
-f rtl/out/sva/sva.f
