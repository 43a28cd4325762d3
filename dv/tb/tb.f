+incdir+dv/tb
dv/tb/ud_tb_if.sv
dv/tb/ud_tb_pkg.sv
dv/tb/ud_tb_top.sv
-f dv/cover/cover.f
