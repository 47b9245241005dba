rtl/vg_pkg.sv
rtl/vg_fifo.sv
rtl/vg_ram_1r1w.sv
rtl/macro/fakeregfile_128x64.sv
dv/unit/shared/tb_shared.sv
