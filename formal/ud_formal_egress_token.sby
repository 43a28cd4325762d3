[options]
mode bmc
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D UD_REDUCED ud_pkg.sv ud_lowest_one.sv ud_egress_cancel.sv ud_egress_arbiter.sv ud_egress.sv ud_formal_egress_token.sv --top ud_formal_egress_token
prep -top ud_formal_egress_token

[files]
../rtl/ud_pkg.sv
../rtl/common/ud_lowest_one.sv
../rtl/egress/ud_egress_cancel.sv
../rtl/egress/ud_egress_arbiter.sv
../rtl/egress/ud_egress.sv
ud_formal_egress_token.sv
