rtl/vg_pkg.sv
rtl/vg_ram_1r1w.sv
rtl/vg_np_queue.sv
rtl/vg_np.sv
dv/unit/np/tb_np.sv
