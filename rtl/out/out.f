rtl/out/fj_out_pkg.sv
rtl/out/fj_out_intake.sv
rtl/out/fj_out_pack.sv
rtl/out/fj_out_write.sv
rtl/out/fj_out_complete.sv
rtl/out/fj_out.sv
