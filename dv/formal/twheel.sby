[tasks]
prove
kind
bmc
timely
cover

[options]
prove: mode prove
kind: mode prove
kind: depth 16
bmc: mode bmc
bmc: depth 22
timely: mode bmc
timely: depth 22
cover: mode cover
cover: depth 26

[engines]
prove: abc pdr
kind: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices
timely: smtbmc yices

[script]
kind: read_slang -D FORMAL -f files.f --top fv_twheel
prove: read_slang -D FORMAL -f files.f --top fv_twheel
bmc: read_slang -D FORMAL -f files.f --top fv_twheel
timely: read_slang -D FORMAL -D FV_TWHEEL_READY -f files.f --top fv_twheel
cover: read_slang -D FORMAL -D FV_TWHEEL_READY -f files.f --top fv_twheel
prep -top fv_twheel
# The smt2 writer reports a false loop through the wheel's tables unless they are flops
memory_map -formal

[files]
../../rtl/vg_pkg.sv
../../rtl/vg_fifo.sv
../../rtl/vg_ram_1r1w.sv
../../rtl/vg_twheel_timebase.sv
../../rtl/vg_twheel_tables.sv
../../rtl/vg_twheel_lists.sv
../../rtl/vg_twheel_bank.sv
../../rtl/vg_twheel.sv
fv_twheel.sv

[file files.f]
vg_pkg.sv
vg_fifo.sv
vg_ram_1r1w.sv
vg_twheel_timebase.sv
vg_twheel_tables.sv
vg_twheel_lists.sv
vg_twheel_bank.sv
vg_twheel.sv
fv_twheel.sv
