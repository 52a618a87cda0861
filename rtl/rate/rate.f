rtl/rate/fj_rate_pkg.sv
rtl/rate/fj_rate_sum.sv
rtl/rate/fj_rate_context.sv
rtl/rate/fj_rate_geometry_bands.sv
rtl/rate/fj_rate_geometry_totals.sv
rtl/rate/fj_rate_geometry.sv
rtl/rate/fj_rate_reader.sv
rtl/rate/fj_rate_cross.sv
rtl/rate/fj_rate_exact.sv
rtl/rate/fj_rate_hull.sv
rtl/rate/fj_rate_hull_pool.sv
rtl/rate/fj_rate_hist.sv
rtl/rate/fj_rate_fill.sv
rtl/rate/fj_rate_feedback.sv
rtl/rate/fj_rate_sizes.sv
rtl/rate/fj_rate.sv
