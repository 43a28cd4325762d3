rtl/sched/ud_sched_pulse.sv
rtl/sched/ud_sched_oldest.sv
rtl/sched/ud_sched_rowtab.sv
rtl/sched/ud_sched_rows.sv
rtl/sched/ud_sched_issue.sv
rtl/sched/ud_sched_lanes.sv
rtl/sched/ud_sched_queue.sv
rtl/sched/ud_sched_context.sv
rtl/sched/ud_sched_retire.sv
rtl/sched/ud_sched_tenant.sv
rtl/sched/ud_sched_bank.sv
rtl/sched/ud_sched_fit.sv
rtl/sched/ud_sched_urgency.sv
rtl/sched/ud_sched.sv
