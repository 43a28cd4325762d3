rtl/cmp/ud_cmp_mux.sv
rtl/cmp/ud_cmp_lane.sv
rtl/cmp/ud_cmp_leaf_mask.sv
rtl/cmp/ud_cmp_bank.sv
rtl/cmp/ud_cmp.sv
