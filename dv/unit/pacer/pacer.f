+incdir+rtl
rtl/vg_pkg.sv
rtl/vg_pacer_pkg.sv
rtl/vg_fifo.sv
rtl/vg_ram_1r1w.sv
rtl/macro/fakeregfile_128x64.sv
rtl/vg_pacer_report.sv
rtl/vg_pacer_sched.sv
rtl/vg_pacer_list.sv
rtl/vg_pacer_fine_family.sv
rtl/vg_pacer_fine.sv
rtl/vg_pacer_coarse.sv
rtl/vg_pacer_chase.sv
rtl/vg_pacer_elig.sv
rtl/vg_pacer_near.sv
rtl/vg_pacer_charge.sv
rtl/vg_pacer_queue.sv
rtl/vg_pacer_class.sv
rtl/vg_pacer_head.sv
rtl/vg_pacer_wait.sv
rtl/vg_pacer_destroy.sv
rtl/vg_pacer.sv
dv/unit/pacer/tb_pacer.sv
