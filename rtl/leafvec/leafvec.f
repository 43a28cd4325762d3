rtl/leafvec/ud_leafvec.sv
