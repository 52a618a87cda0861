rtl/out/sva/fj_out_chk.sv
rtl/out/sva/fj_out_intake_chk.sv
rtl/out/sva/fj_out_pack_chk.sv
rtl/out/sva/fj_out_complete_chk.sv
rtl/out/sva/fj_out_bind.sv
