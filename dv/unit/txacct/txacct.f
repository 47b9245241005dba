rtl/vg_pkg.sv
rtl/vg_fifo.sv
rtl/vg_ram_1r1w.sv
rtl/vg_txacct.sv
dv/unit/txacct/tb_txacct.sv
