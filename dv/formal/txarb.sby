[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL vg_pkg.sv vg_txarb.sv fv_txarb.sv --top fv_txarb
bmc: read_slang -D FORMAL vg_pkg.sv vg_txarb.sv fv_txarb.sv --top fv_txarb
cover: read_slang -D FORMAL vg_pkg.sv vg_txarb.sv fv_txarb.sv --top fv_txarb
prep -top fv_txarb

[files]
../../rtl/vg_pkg.sv
../../rtl/vg_txarb.sv
fv_txarb.sv
