rtl/t2/fj_t2_pkg.sv
rtl/t2/fj_t2_geometry.sv
rtl/t2/fj_t2_order.sv
rtl/t2/fj_t2_cell.sv
rtl/t2/fj_t2_keep.sv
rtl/t2/fj_t2_fetch.sv
rtl/t2/fj_t2_tagtree.sv
rtl/t2/fj_t2_bits.sv
rtl/t2/fj_t2_header_issue.sv
rtl/t2/fj_t2_header_build.sv
rtl/t2/fj_t2_body.sv
rtl/t2/fj_t2_copy.sv
rtl/t2/fj_t2_emit.sv
rtl/t2/fj_t2_frame.sv
rtl/t2/fj_t2.sv
