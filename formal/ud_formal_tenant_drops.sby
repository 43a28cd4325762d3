[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -D UD_LAYOUT -G Order=0 -G Drops=1 ud_pkg.sv ud_ram_1r1w.sv ud_sched_pulse.sv ud_sched_oldest.sv ud_sched_rowtab.sv ud_sched_rows.sv ud_sched_issue.sv ud_sched_queue.sv ud_sched_context.sv ud_sched_retire.sv ud_sched_tenant.sv ud_formal_lanes.sv ud_formal_tenant.sv --top ud_formal_tenant
prep -top ud_formal_tenant

[files]
../rtl/ud_pkg.sv
../rtl/common/ud_ram_1r1w.sv
../rtl/sched/ud_sched_pulse.sv
../rtl/sched/ud_sched_oldest.sv
../rtl/sched/ud_sched_rowtab.sv
../rtl/sched/ud_sched_rows.sv
../rtl/sched/ud_sched_issue.sv
../rtl/sched/ud_sched_queue.sv
../rtl/sched/ud_sched_context.sv
../rtl/sched/ud_sched_retire.sv
../rtl/sched/ud_sched_tenant.sv
ud_formal_lanes.sv
ud_formal_tenant.sv
