rtl/egress/ud_egress.sv
