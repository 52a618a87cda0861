rtl/t1/sva/fj_t1_coder_chk.sv
rtl/t1/sva/fj_t1_lane_fifo_chk.sv
rtl/t1/sva/fj_t1_fetch_chk.sv
rtl/t1/sva/fj_t1_scan_chk.sv
rtl/t1/sva/fj_t1_plane_chk.sv
rtl/t1/sva/fj_t1_stats_chk.sv
rtl/t1/sva/fj_t1_bind.sv
