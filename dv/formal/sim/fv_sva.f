+incdir+rtl
rtl/vg_pkg.sv
rtl/vg_fifo.sv
rtl/vg_ram_1r1w.sv
rtl/vg_ctx.sv
rtl/vg_evpipe_issue.sv
rtl/vg_evpipe_rules.sv
rtl/vg_evpipe_side.sv
rtl/vg_evpipe.sv
rtl/vg_rpalu.sv
rtl/vg_pacer_pkg.sv
rtl/vg_pacer_chase.sv
rtl/vg_pacer_near.sv
rtl/vg_pacer_charge.sv
rtl/vg_pacer_queue.sv
rtl/vg_pacer_class.sv
rtl/vg_pacer_coarse.sv
rtl/vg_pacer_destroy.sv
rtl/vg_pacer_elig.sv
rtl/vg_pacer_fine_family.sv
rtl/vg_pacer_fine.sv
rtl/vg_pacer_list.sv
rtl/vg_pacer_head.sv
rtl/vg_pacer_wait.sv
rtl/vg_pacer_report.sv
rtl/vg_pacer_sched.sv
rtl/vg_pacer.sv
rtl/vg_txarb.sv
rtl/vg_np_queue.sv
rtl/vg_np.sv
rtl/vg_twheel_timebase.sv
rtl/vg_twheel_tables.sv
rtl/vg_twheel_lists.sv
rtl/vg_twheel_bank.sv
rtl/vg_twheel.sv
dv/formal/vg_txarb_sva.sv
dv/formal/vg_np_sva.sv
dv/formal/vg_twheel_sva.sv
dv/formal/vg_evpipe_sva.sv
dv/formal/fv_calendar_model.sv
dv/formal/vg_calendar_sva.sv
dv/formal/sim/tb_fv_sva.sv
