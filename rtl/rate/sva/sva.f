rtl/rate/sva/fj_rate_chk.sv
rtl/rate/sva/fj_rate_bind.sv
