[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang ud_formal_lowest_one.sv ud_lowest_one.sv --top ud_formal_lowest_one
prep -top ud_formal_lowest_one

[files]
ud_formal_lowest_one.sv
../rtl/common/ud_lowest_one.sv
