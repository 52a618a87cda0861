rtl/cbuild/sva/fj_cbuild_spill_chk.sv
rtl/cbuild/sva/fj_cbuild_spill_quant_chk.sv
rtl/cbuild/sva/fj_cbuild_spill_steps_chk.sv
rtl/cbuild/sva/fj_cbuild_spill_queue_chk.sv
rtl/cbuild/sva/fj_cbuild_readback_chk.sv
rtl/cbuild/sva/fj_cbuild_slots_chk.sv
rtl/cbuild/sva/fj_cbuild_bind.sv
rtl/cbuild/sva/fj_cbuild_readback_fetch_chk.sv
