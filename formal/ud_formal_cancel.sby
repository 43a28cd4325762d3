[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang ud_pkg.sv ud_lowest_one.sv ud_egress_cancel.sv ud_formal_cancel.sv --top ud_formal_cancel
prep -top ud_formal_cancel

[files]
../rtl/ud_pkg.sv
../rtl/common/ud_lowest_one.sv
../rtl/egress/ud_egress_cancel.sv
ud_formal_cancel.sv
