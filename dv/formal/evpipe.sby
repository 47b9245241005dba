[tasks]
prove
bmc
datapath
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
datapath: mode bmc
datapath: depth 14
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices
datapath: smtbmc yices

[script]
prove: read_slang -D FORMAL -D FV_FREE_RPALU -f files.f --top fv_evpipe
bmc: read_slang -D FORMAL -D FV_FREE_RPALU -f files.f --top fv_evpipe
cover: read_slang -D FORMAL -D FV_FREE_RPALU -f files.f --top fv_evpipe
datapath: read_slang -D FORMAL -f files.f --top fv_evpipe
prep -top fv_evpipe

[files]
../../rtl/vg_pkg.sv
../../rtl/vg_fifo.sv
../../rtl/vg_ram_1r1w.sv
../../rtl/vg_ctx.sv
../../rtl/vg_evpipe_issue.sv
../../rtl/vg_evpipe_rules.sv
../../rtl/vg_evpipe_side.sv
../../rtl/vg_evpipe.sv
../../rtl/vg_rpalu.sv
fv_queue.sv
fv_evpipe.sv

[file files.f]
vg_pkg.sv
vg_fifo.sv
vg_ram_1r1w.sv
vg_ctx.sv
vg_evpipe_issue.sv
vg_evpipe_rules.sv
vg_evpipe_side.sv
vg_evpipe.sv
vg_rpalu.sv
fv_queue.sv
fv_evpipe.sv
