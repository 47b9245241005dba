[tasks]
bmc
grants
reach_take
reach_regrant
reach_unlimited
reach_wait
reach_pause
prove

[options]
bmc: mode bmc
bmc: depth 21
bmc: aigsmt none
grants: mode bmc
grants: depth 24
grants: aigsmt none
reach_take: mode bmc
reach_take: depth 24
reach_take: aigsmt none
reach_regrant: mode bmc
reach_regrant: depth 24
reach_regrant: aigsmt none
reach_unlimited: mode bmc
reach_unlimited: depth 24
reach_unlimited: aigsmt none
reach_wait: mode bmc
reach_wait: depth 24
reach_wait: aigsmt none
reach_pause: mode bmc
reach_pause: depth 24
reach_pause: aigsmt none
prove: mode prove

[engines]
bmc: abc bmc3
grants: abc bmc3
reach_take: abc bmc3
reach_regrant: abc bmc3
reach_unlimited: abc bmc3
reach_wait: abc bmc3
reach_pause: abc bmc3
prove: abc pdr

[script]
bmc: read_slang -D FORMAL -f files.f --top fv_calendar
grants: read_slang -D FORMAL -f files.f --top fv_calendar
prove: read_slang -D FORMAL -f files.f --top fv_calendar
reach_take: read_slang -D FORMAL -D FV_REACH=0 -f files.f --top fv_calendar
reach_regrant: read_slang -D FORMAL -D FV_REACH=1 -f files.f --top fv_calendar
reach_unlimited: read_slang -D FORMAL -D FV_REACH=2 -f files.f --top fv_calendar
reach_wait: read_slang -D FORMAL -D FV_REACH=3 -f files.f --top fv_calendar
reach_pause: read_slang -D FORMAL -D FV_REACH=4 -f files.f --top fv_calendar
prep -top fv_calendar
memory_map -formal
setundef -zero -init
[files]
../../rtl/vg_pkg.sv
../../rtl/vg_fifo.sv
../../rtl/vg_ram_1r1w.sv
../../rtl/vg_pacer_pkg.sv
../../rtl/vg_pacer_chase.sv
../../rtl/vg_pacer_near.sv
../../rtl/vg_pacer_charge.sv
../../rtl/vg_pacer_queue.sv
../../rtl/vg_pacer_class.sv
../../rtl/vg_pacer_coarse.sv
../../rtl/vg_pacer_destroy.sv
../../rtl/vg_pacer_elig.sv
../../rtl/vg_pacer_fine_family.sv
../../rtl/vg_pacer_fine.sv
../../rtl/vg_pacer_list.sv
../../rtl/vg_pacer_head.sv
../../rtl/vg_pacer_wait.sv
../../rtl/vg_pacer_report.sv
../../rtl/vg_pacer_sched.sv
../../rtl/vg_pacer.sv
../../rtl/vg_txarb.sv
fv_calendar_model.sv
fv_calendar.sv

[file files.f]
vg_pkg.sv
vg_fifo.sv
vg_ram_1r1w.sv
vg_pacer_pkg.sv
vg_pacer_chase.sv
vg_pacer_near.sv
vg_pacer_charge.sv
vg_pacer_queue.sv
vg_pacer_class.sv
vg_pacer_coarse.sv
vg_pacer_destroy.sv
vg_pacer_elig.sv
vg_pacer_fine_family.sv
vg_pacer_fine.sv
vg_pacer_list.sv
vg_pacer_head.sv
vg_pacer_wait.sv
vg_pacer_report.sv
vg_pacer_sched.sv
vg_pacer.sv
vg_txarb.sv
fv_calendar_model.sv
fv_calendar.sv
