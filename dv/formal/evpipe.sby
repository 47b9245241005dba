[tasks]
prove
kind
bmc
latency
datapath
reach_cnp
reach_cfg
reach_byte
reach_timer
reach_read
cover

[options]
prove: mode prove
kind: mode prove
kind: depth 16
bmc: mode bmc
bmc: depth 24
latency: mode bmc
latency: depth 24
latency: aigsmt none
datapath: mode bmc
datapath: depth 14
datapath: aigsmt none
reach_cnp: mode bmc
reach_cnp: depth 24
reach_cnp: aigsmt none
reach_cfg: mode bmc
reach_cfg: depth 24
reach_cfg: aigsmt none
reach_byte: mode bmc
reach_byte: depth 24
reach_byte: aigsmt none
reach_timer: mode bmc
reach_timer: depth 24
reach_timer: aigsmt none
reach_read: mode bmc
reach_read: depth 24
reach_read: aigsmt none
cover: mode cover
cover: depth 24
bmc: aigsmt none

[engines]
prove: abc pdr
kind: smtbmc yices
bmc: abc bmc3
latency: abc bmc3
reach_cnp: abc bmc3
reach_cfg: abc bmc3
reach_byte: abc bmc3
reach_timer: abc bmc3
reach_read: abc bmc3
cover: smtbmc bitwuzla
datapath: abc bmc3

[script]
prove: read_slang -D FORMAL -D FV_FREE_RPALU -f files.f --top fv_evpipe
kind: read_slang -D FORMAL -D FV_FREE_RPALU -f files.f --top fv_evpipe
bmc: read_slang -D FORMAL -D FV_FREE_RPALU -D FV_NO_LATENCY -f files.f --top fv_evpipe
latency: read_slang -D FORMAL -D FV_FREE_RPALU -D FV_NO_ORDER -f files.f --top fv_evpipe
reach_cnp: read_slang -D FORMAL -D FV_FREE_RPALU -D FV_REACH=0 -f files.f --top fv_evpipe
reach_cfg: read_slang -D FORMAL -D FV_FREE_RPALU -D FV_REACH=1 -f files.f --top fv_evpipe
reach_byte: read_slang -D FORMAL -D FV_FREE_RPALU -D FV_REACH=2 -f files.f --top fv_evpipe
reach_timer: read_slang -D FORMAL -D FV_FREE_RPALU -D FV_REACH=3 -f files.f --top fv_evpipe
reach_read: read_slang -D FORMAL -D FV_FREE_RPALU -D FV_REACH=4 -f files.f --top fv_evpipe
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
fv_wait.sv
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
fv_wait.sv
fv_evpipe.sv
