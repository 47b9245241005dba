+incdir+dv/tb
+incdir+rtl
-f rtl/vg_top.f
dv/tb/vg_tb_if.sv
dv/tb/vg_tb_pkg.sv
dv/tb/tb_top.sv
