rtl/cbuild/fj_cbuild_spill_pkg.sv
rtl/cbuild/fj_cbuild_spill_steps.sv
rtl/cbuild/fj_cbuild_spill_quant_lane.sv
rtl/cbuild/fj_cbuild_spill_quant.sv
rtl/cbuild/fj_cbuild_spill_geometry.sv
rtl/cbuild/fj_cbuild_spill_index.sv
rtl/cbuild/fj_cbuild_spill_pack.sv
rtl/cbuild/fj_cbuild_spill_queue.sv
rtl/cbuild/fj_cbuild_spill_stage.sv
rtl/cbuild/fj_cbuild_spill_issue.sv
rtl/cbuild/fj_cbuild_spill.sv
rtl/cbuild/fj_cbuild_readback_pkg.sv
rtl/cbuild/fj_cbuild_readback_walker.sv
rtl/cbuild/fj_cbuild_readback_channel.sv
rtl/cbuild/fj_cbuild_readback_fetch.sv
rtl/cbuild/fj_cbuild_readback_fill.sv
rtl/cbuild/fj_cbuild_readback.sv
rtl/cbuild/fj_cbuild_slots.sv
rtl/cbuild/fj_cbuild.sv
