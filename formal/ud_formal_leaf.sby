[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D UD_LAYOUT ud_pkg.sv ud_ram_sp.sv ud_score_sum.sv ud_score_fault.sv ud_score_bank.sv ud_score_jobs.sv ud_score.sv ud_decide_cas.sv ud_decide_top2.sv ud_decide.sv ud_formal_leaf.sv --top ud_formal_leaf
prep -top ud_formal_leaf

[files]
../rtl/ud_pkg.sv
../rtl/common/ud_ram_sp.sv
../rtl/score/ud_score_sum.sv
../rtl/score/ud_score_fault.sv
../rtl/score/ud_score_bank.sv
../rtl/score/ud_score_jobs.sv
../rtl/score/ud_score.sv
../rtl/decide/ud_decide_cas.sv
../rtl/decide/ud_decide_top2.sv
../rtl/decide/ud_decide.sv
ud_formal_leaf.sv
