+incdir+rtl
rtl/vg_pkg.sv
rtl/vg_fifo.sv
rtl/vg_ram_1r1w.sv
rtl/vg_txarb.sv
rtl/vg_np.sv
rtl/vg_twheel_timebase.sv
rtl/vg_twheel_tables.sv
rtl/vg_twheel_bank.sv
rtl/vg_twheel.sv
dv/formal/vg_txarb_sva.sv
dv/formal/vg_np_sva.sv
dv/formal/vg_twheel_sva.sv
dv/formal/sim/tb_fv_sva.sv
