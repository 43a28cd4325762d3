[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang ud_pkg.sv ud_decide_cas.sv ud_decide_top2.sv ud_formal_top2.sv --top ud_formal_top2
prep -top ud_formal_top2

[files]
../rtl/ud_pkg.sv
../rtl/decide/ud_decide_cas.sv
../rtl/decide/ud_decide_top2.sv
ud_formal_top2.sv
