+incdir+rtl
rtl/vg_pkg.sv
rtl/vg_fifo.sv
rtl/vg_ram_1r1w.sv
rtl/vg_twheel_timebase.sv
rtl/vg_twheel_tables.sv
rtl/vg_twheel_lists.sv
rtl/vg_twheel_bank.sv
rtl/vg_twheel.sv
dv/unit/twheel/tb_twheel.sv
