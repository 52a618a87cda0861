rtl/rate/sva/fj_rate_chk.sv
rtl/rate/sva/fj_rate_fill_chk.sv
rtl/rate/sva/fj_rate_bind.sv
