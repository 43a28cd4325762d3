rtl/ingress/ud_ingress_field.sv
rtl/ingress/ud_ingress.sv
