[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D UD_LAYOUT ud_pkg.sv ud_ram_1r1w.sv ud_sched_queue.sv ud_formal_lanes.sv ud_formal_queue.sv -G Order=0 --top ud_formal_queue
prep -top ud_formal_queue

[files]
../rtl/ud_pkg.sv
../rtl/common/ud_ram_1r1w.sv
../rtl/sched/ud_sched_queue.sv
ud_formal_lanes.sv
ud_formal_queue.sv
