rtl/vg_pkg.sv
rtl/vg_rpalu.sv
dv/unit/rpalu/tb_rpalu.sv
