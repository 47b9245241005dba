[tasks]
prove_drain
prove_spacing
kind_drain
kind_spacing
drain
spacing
cover

[options]
prove_drain: mode prove
prove_spacing: mode prove
kind_drain: mode prove
kind_drain: depth 16
kind_spacing: mode prove
kind_spacing: depth 16
drain: mode bmc
drain: depth 22
spacing: mode bmc
spacing: depth 19
cover: mode cover
cover: depth 26

[engines]
prove_drain: abc pdr
prove_spacing: abc pdr
kind_drain: smtbmc yices
kind_spacing: smtbmc yices
cover: smtbmc yices
drain: smtbmc yices
spacing: smtbmc yices

[script]
prove_spacing: read_slang -D FORMAL -f files.f --top fv_np
kind_spacing: read_slang -D FORMAL -f files.f --top fv_np
kind_drain: read_slang -D FORMAL -D FV_NP_DRAIN -f files.f --top fv_np
prove_drain: read_slang -D FORMAL -D FV_NP_DRAIN -f files.f --top fv_np
drain: read_slang -D FORMAL -D FV_NP_DRAIN -f files.f --top fv_np
spacing: read_slang -D FORMAL -f files.f --top fv_np
cover: read_slang -D FORMAL -f files.f --top fv_np
prep -top fv_np

[files]
../../rtl/vg_pkg.sv
../../rtl/vg_fifo.sv
../../rtl/vg_ram_1r1w.sv
../../rtl/vg_np_queue.sv
../../rtl/vg_np.sv
fv_np.sv

[file files.f]
vg_pkg.sv
vg_fifo.sv
vg_ram_1r1w.sv
vg_np_queue.sv
vg_np.sv
fv_np.sv
