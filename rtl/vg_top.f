// verdigris-cc RTL, behavioral tables
rtl/vg_pkg.sv
rtl/vg_fifo.sv
rtl/vg_ram_1r1w.sv
rtl/vg_rst_sync.sv
rtl/vg_csr.sv
rtl/vg_stats.sv
rtl/vg_ctx.sv
rtl/vg_evpipe.sv
rtl/vg_rpalu.sv
rtl/vg_recip.sv
rtl/vg_twheel.sv
rtl/vg_txacct.sv
rtl/vg_np.sv
rtl/vg_txarb.sv
rtl/vg_pacer.sv
rtl/vg_top.sv
