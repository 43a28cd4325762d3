[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang ud_pkg.sv ud_ram_sp.sv ud_sched_bank.sv ud_cmp_mux.sv ud_cmp_leaf_mask.sv ud_cmp_lane.sv ud_cmp_bank.sv ud_formal_claim.sv --top ud_formal_claim
prep -top ud_formal_claim

[files]
../rtl/ud_pkg.sv
../rtl/common/ud_ram_sp.sv
../rtl/sched/ud_sched_bank.sv
../rtl/cmp/ud_cmp_mux.sv
../rtl/cmp/ud_cmp_leaf_mask.sv
../rtl/cmp/ud_cmp_lane.sv
../rtl/cmp/ud_cmp_bank.sv
ud_formal_claim.sv
