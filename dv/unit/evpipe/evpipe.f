+incdir+rtl
rtl/vg_pkg.sv
rtl/vg_fifo.sv
rtl/vg_ram_1r1w.sv
rtl/vg_ctx.sv
rtl/vg_evpipe_issue.sv
rtl/vg_evpipe_rules.sv
rtl/vg_evpipe_side.sv
rtl/vg_evpipe.sv
rtl/vg_rpalu.sv
dv/unit/evpipe/tb_evpipe.sv
