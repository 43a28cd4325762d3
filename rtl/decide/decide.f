rtl/decide/ud_decide_cas.sv
rtl/decide/ud_decide_top2.sv
rtl/decide/ud_decide.sv
