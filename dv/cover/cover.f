dv/cover/vg_top_cover.sv
dv/cover/vg_csr_cover.sv
dv/cover/vg_csr_axil_cover.sv
dv/cover/vg_evpipe_cover.sv
dv/cover/vg_rpalu_cover.sv
dv/cover/vg_np_cover.sv
dv/cover/vg_pacer_cover.sv
dv/cover/vg_pacer_class_cover.sv
dv/cover/vg_txarb_cover.sv
