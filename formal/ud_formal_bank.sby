[options]
mode prove

[engines]
abc pdr

[script]
read_slang ud_pkg.sv ud_sched_bank.sv ud_formal_bank.sv --top ud_formal_bank
prep -top ud_formal_bank

[files]
../rtl/ud_pkg.sv
../rtl/sched/ud_sched_bank.sv
ud_formal_bank.sv
