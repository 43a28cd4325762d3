dv/cover/ud_cover_ingress.sv
dv/cover/ud_cover_sched_tenant.sv
dv/cover/ud_cover_sched_queue.sv
dv/cover/ud_cover_sched_issue.sv
dv/cover/ud_cover_cmp_bank.sv
dv/cover/ud_cover_score.sv
dv/cover/ud_cover_score_sum.sv
dv/cover/ud_cover_score_fault.sv
dv/cover/ud_cover_decide.sv
dv/cover/ud_cover_egress.sv
dv/cover/ud_cover_egress_cancel.sv
dv/cover/ud_cover_regs_commit.sv
