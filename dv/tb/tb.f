--timescale 1fs/1fs
-f dv/model/model.f
+incdir+dv/tb
dv/tb/mto_tb_pkg.sv
dv/tb/mto_tb_osc.sv
dv/tb/mto_tb_master.sv
dv/tb/tb_top.sv
