rtl/t2/sva/fj_t2_chk.sv
rtl/t2/sva/fj_t2_order_chk.sv
rtl/t2/sva/fj_t2_tagtree_chk.sv
rtl/t2/sva/fj_t2_bind.sv
