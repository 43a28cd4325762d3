+incdir+dv/tb
dv/tb/ud_tb_if.sv
dv/tb/ud_tb_probe_pkg.sv
dv/tb/ud_tb_pkg.sv
dv/tb/ud_tb_top.sv
dv/tb/ud_tb_probe.sv
-f dv/cover/cover.f
dv/sva/ud_sched_bank_sva.sv
dv/sva/ud_sched_queue_sva.sv
dv/sva/ud_cmp_bank_sva.sv
dv/sva/ud_egress_sva.sv
dv/sva/ud_cmp_claim_sva.sv
dv/sva/ud_sched_tenant_sva.sv
dv/sva/ud_score_leaf_sva.sv
