+incdir+dv/tb
+incdir+dv/tests
dv/tb/hn_tb_if.sv
dv/tb/hn_sram_if.sv
dv/tb/hn_tb_pkg.sv
dv/tb/hn_cover.sv
dv/tb/tb_top.sv
-f dv/formal_sva/formal_sva.f
