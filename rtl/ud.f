rtl/ud_pkg.sv
rtl/common/ud_ram_sp.sv
rtl/common/ud_ram_1r1w.sv
rtl/common/ud_lowest_one.sv
-f rtl/ingress/ingress.f
-f rtl/sched/sched.f
-f rtl/cmp/cmp.f
-f rtl/leafvec/leafvec.f
-f rtl/score/score.f
-f rtl/decide/decide.f
-f rtl/egress/egress.f
-f rtl/regs/regs.f
rtl/ud_top.sv
