rtl/pkg/fj_pkg.sv
rtl/pkg/fj_regs_pkg.sv
rtl/pkg/fj_frame_pkg.sv
rtl/pkg/fj_weight_pkg.sv
rtl/pkg/fj_stream_if.sv
rtl/pkg/fj_pulse_if.sv
rtl/pkg/fj_event_if.sv
rtl/pkg/fj_mem_rd_if.sv
rtl/pkg/fj_mem_wr_if.sv
rtl/pkg/fj_ctx_rd_if.sv
rtl/pkg/fj_csr_sched_if.sv
rtl/pkg/fj_ring_if.sv
rtl/pkg/fj_slot_rd_if.sv
rtl/pkg/fj_sym_if.sv
rtl/pkg/fj_alloc_if.sv
