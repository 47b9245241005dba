[tasks]
prove
kind
bmc
datapath
reach
cover

[options]
prove: mode prove
kind: mode prove
kind: depth 16
bmc: mode bmc
bmc: depth 24
datapath: mode bmc
datapath: depth 14
reach: mode bmc
reach: depth 24
cover: mode cover
cover: depth 24
bmc: aigsmt none
reach: aigsmt none

[engines]
prove: abc pdr
kind: smtbmc yices
bmc: abc bmc3
reach: abc bmc3
cover: smtbmc bitwuzla
datapath: smtbmc yices

[script]
prove: read_slang -D FORMAL -D FV_FREE_RPALU -f files.f --top fv_evpipe
kind: read_slang -D FORMAL -D FV_FREE_RPALU -f files.f --top fv_evpipe
bmc: read_slang -D FORMAL -D FV_FREE_RPALU -f files.f --top fv_evpipe
reach: read_slang -D FORMAL -D FV_FREE_RPALU -D FV_REACH -f files.f --top fv_evpipe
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
