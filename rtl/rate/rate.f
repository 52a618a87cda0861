rtl/rate/fj_rate_pkg.sv
rtl/rate/fj_rate_sum.sv
rtl/rate/fj_rate_geometry.sv
rtl/rate/fj_rate_reader.sv
rtl/rate/fj_rate_cross.sv
rtl/rate/fj_rate_hull.sv
rtl/rate/fj_rate_hull_pool.sv
rtl/rate/fj_rate_hist.sv
rtl/rate/fj_rate.sv
