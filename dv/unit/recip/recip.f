+incdir+rtl
rtl/vg_pkg.sv
rtl/vg_recip.sv
dv/unit/recip/tb_recip.sv
