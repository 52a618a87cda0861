rtl/dwt/fj_dwt_pkg.sv
rtl/dwt/fj_dwt_intake.sv
rtl/dwt/fj_dwt_delay.sv
rtl/dwt/fj_dwt_lift.sv
rtl/dwt/fj_dwt_vert97.sv
rtl/dwt/fj_dwt_vert53.sv
rtl/dwt/fj_dwt_vert.sv
rtl/dwt/fj_dwt_horz.sv
rtl/dwt/fj_dwt_horz97.sv
rtl/dwt/fj_dwt_pack.sv
rtl/dwt/fj_dwt_level.sv
rtl/dwt/fj_dwt_bypass.sv
rtl/dwt/fj_dwt_merge.sv
rtl/dwt/fj_dwt.sv
