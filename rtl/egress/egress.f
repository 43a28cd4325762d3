rtl/egress/ud_egress_cancel.sv
rtl/egress/ud_egress_arbiter.sv
rtl/egress/ud_egress.sv
