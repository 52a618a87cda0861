rtl/dwt/sva/fj_dwt_chk.sv
rtl/dwt/sva/fj_dwt_level_chk.sv
rtl/dwt/sva/fj_dwt_vert_chk.sv
rtl/dwt/sva/fj_dwt_horz97_chk.sv
rtl/dwt/sva/fj_dwt_bind.sv
