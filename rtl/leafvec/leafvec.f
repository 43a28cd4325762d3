rtl/leafvec/ud_leafvec_lowest.sv
rtl/leafvec/ud_leafvec.sv
