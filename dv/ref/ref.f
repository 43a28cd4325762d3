+incdir+dv/ref
dv/ref/ud_ref_pkg.sv
