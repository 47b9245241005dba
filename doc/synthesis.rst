=========
Synthesis
=========

``make synth`` synthesizes every unit on its own and then the full-size top (8,192 QPs, the
ASAP7 build with the register-file macros) at the ASAP7 slow corner against a 3.0 ns clock.
Each netlist is then timed for hold at the fast corner. The results of one top go to
``build/synth/<top>/``, and a table of all of them is printed at the end and kept in
``build/synth/summary.txt``. The whole run took 14 minutes on 8 shared cores with
``make -j4 synth SYNTH_THREADS=2``, the full-size top 9 to 13 of them, so no reduced-size top
is needed for synthesis, but the run stays out of CI.
The tools that run each step are listed in ``tools/``.

What is run
===========

Every run reads the ASAP7 build list (``rtl/vg_top_asap7.f``). It defines ``VG_ASAP7``, so
``VG_CFG_DEFAULT`` is ``VG_CFG_ASAP7`` with ``ram_macro`` set, and every table over 4,096
bits is tiled on ``fakeregfile_128x64`` macros by ``vg_ram_1r1w``. A unit is synthesized as
a top with its default parameters, which is the same configuration. The top and the units
share one constraints file, ``syn/vg_top.sdc``.

.. list-table::
   :header-rows: 1

   * - item
     - setting
   * - standard cells
     - ASAP7 7.5-track RVT, NLDM, SS corner (the platform's WC libraries), with the platform's
       list of cells not to use
   * - macro
     - the platform's ``fakeregfile_128x64`` Liberty and LEF, which have a single corner
   * - wires
     - the platform's layer RC values and LEF
   * - hold corner
     - the FF libraries of the same cells, the same macro Liberty
   * - clock ``clk`` on ``clk_i``
     - 3,000 ps, 100 ps uncertainty for setup and hold
   * - data inputs
     - 900 ps maximum and 50 ps minimum input delay from outside the block, the budgets of
       the layout notes (Budgets between units) between units, driven by
       ``BUFx2_ASAP7_75t_R``
   * - outputs
     - the same delays as output delays, 2 fF load
   * - ``rst_ni``
     - a false path at the top, where it is synchronized, and in a unit 800 ps maximum and
       50 ps minimum input delay, as the synchronizer's output

Two settings differ from a plain run. Synthesis builds the buffer trees of wide nets into
the netlist rather than leaving them to placement, so that a timing report of the netlist
itself means something. It also builds flop arrays over 4,096 bits instead of stopping, and
the table lists each one, because the plan puts every table of that size on macros.

Reading the table
=================

.. list-table::
   :header-rows: 1

   * - column
     - meaning
   * - cells, registers, macros, area
     - of the flattened netlist, macros included in cells and area (um2)
   * - setup
     - worst setup slack of the netlist over all paths, with ideal clocks and wire loads
       from fan-out, before layout sizes any cell
   * - failing ends
     - endpoints with negative setup slack in that report
   * - reg-to-reg
     - the same over paths between registers and macros only
   * - in top
     - worst setup slack at the unit's own registers and macros in the full top run
   * - estimate
     - the slack that synthesis expects after layout, counting wires, the clock tree, port
       buffers and the sizing that layout will do
   * - hold
     - worst hold slack at the fast corner, ideal clocks, no wires

A unit run gives each port 900 ps of the period on the far side. That is pessimistic for a
unit input that comes straight from a register in another unit, such as ``glob_i`` of the
timing wheel, so a negative ``setup`` with a positive ``reg-to-reg`` and ``in top`` is a
budget question and not a failing path. The ``in top`` column is the one to judge a unit by.

The hold figures are negative everywhere because the 100 ps uncertainty applies to hold as
well and no clock tree exists yet. Every register-to-register path shorter than that fails.
The router pads these paths, so the figure is kept only to compare against the one after
layout.

Results
=======

The pacer alone
---------------

``make synth SYNTH_TOPS=vg_pacer`` on the RTL with the class heads presented from registers,
the wait for every owed report and the destroy that stops no mover gives -140.9 ps at 10
endpoints, from a head's negative-correction flag in the charge unit
(``u_charge.neg_live``) into the head register, and an estimate after layout of +19.4 ps
(552,642 cells, 73,838 registers, 626 macros). The heads from registers alone, before that
merge, gave -47.8 ps at 18 endpoints against -179.7 ps on the RTL before them. Runs of one
RTL spread by about 100 ps, so each figure is one sample.

``make synth SYNTH_TOPS=vg_top`` on the same RTL puts the pacer at -115.3 ps at 50
endpoints, from the class heads' release turn into the wait buffer's arrival allowance
(``u_head.rel_turn`` to ``u_wait.arrival_allowance``). Every other unit is positive: np
+91.5, recip +113.1, wheel +150.1, rpalu +157.0, txacct +384.4, arbiter +425.6, stats +607.3,
evpipe +1,171.2, csr +1,240.1 and ctx +1,696.7 ps. The estimate after layout is +35.8 ps, and
the top has 828,771 cells, 130,878 registers and 1,002 macros. The rows below are of earlier
RTL.

Latest runs of the full top
---------------------------

``make synth SYNTH_TOPS=vg_top`` on the RTL of this release misses 3.0 ns by 75.7 ps at 26
endpoints. The arbiter is at -75.7 ps (one class's deficit into another's in the decision
after a prompt take) and the pacer at -25.9 ps (a class head's departure into its own
update). The other units are reciprocal +70.2, wheel +171.9, reaction datapath +228.0,
notification point +308.7, byte counter +320.6, statistics +558.9, event pipeline +1,154.3,
csr +1,280.9 and ctx +1,931.7 ps. The estimate after layout is +11.5 ps, hold before layout
-98.3 ps, and the top has 1,076,037 cells, 166,716 registers and 1,006 macros.

The pacer's gain comes from four changes: each class head registers its slot test a cycle
ahead from every value its departure can take, the queues register their empty and full
flags and pick the prefetch front from a one-hot pointer, the charge unit registers its ring
test and the amount a correction adds, and the wait buffer forms every class's allowance
beside the release pick and selects one through an AND-OR. Synthesis folds eight
subtractors behind a plain select back into one after it, so the select is written as an
AND-OR. Before that last change the pacer was at -175.4 ps, from the release pick into the
wait buffer, with the arbiter at +55.3 ps on the same arbiter RTL, and the pacer alone at
-147.2 ps at 173 endpoints.

``make synth SYNTH_TOPS=vg_top`` on commit 94cd0c5 puts the pacer at -156.1 ps, from a class
head's register back into its head through the charge unit's gap, with 92 endpoints failing
over the top. The other units are the wheel -78.8 (a bank's node hit into its cursor), the
arbiter -34.5 (one class's deficit into another's in the decision after a prompt take),
reciprocal +86.9, reaction datapath +110.3, byte counter +285.6, notification point +327.2,
statistics +511.4, event pipeline +1,034.8, csr +1,286.7 and ctx +1,696.9 ps. The estimate
after layout is +14.5 ps, hold before layout -98.3 ps, and the top has 1,051,142 cells,
166,743 registers and 1,006 macros. Two earlier runs on the same pacer RTL gave the pacer
-116.0 ps (the prefetch queue's read pick, eight entries deep, into a head's near departure)
and -188.8 ps (the charge unit's negative correction into the head), and the wheel's RTL has
not changed since a run that left it at +69.3 ps, so the spread between runs is as large as
the misses. On commit 30f4d37 the pacer was at -104.6 ps at 78 endpoints, from the report
path's issue stage into a class head's ``report_hold``, and on commit 3d3472b at -138.1 ps at
141 endpoints from ``ring_count`` to ``report_hold``.

These runs of ``make synth SYNTH_TOPS=vg_top`` were made after the pacer's head loop was
narrowed to 35 bits and its return path gained the wait buffer (see the pacer's unit notes,
section Timing). The last row is the RTL before the heads from registers. The table further below is of the earlier RTL and was not run again.

.. list-table::
   :header-rows: 1

   * - RTL
     - worst setup slack in the top
     - estimate after layout
     - cells, registers, macros
   * - narrow head loop, before the wait buffer
     - +55.2 ps, no failing endpoint, worst path in the pacer's late correction of a class
       head (``ring_late_match`` into ``pf_item``)
     - -44.4 ps, timebase nanoseconds into ``u_fine.lagging_o``
     - not recorded
   * - narrow loop and wait buffer
     - -29.2 ps at 7 endpoints (total -116.2 ps). Pacer -29.2 ps (``u_fine.claim_slot`` into
       ``u_fine.lagging_o``, the walk-lag subtract), then -21.9 ps on a class head's late
       correction (``pf_late_match`` into ``pf_item``) and -1.4 ps into ``adj_held_amount``.
       Reaction datapath -13.3 ps (``stage1_q`` into ``stage2_q``, the hyper step). Every
       other unit positive, the least the wheel at +48.9 ps and the notification point at
       +64.9 ps.
     - -177.0 ps, timebase nanoseconds into ``u_fine.lagging_o``
     - 754,084 cells, 134,735 registers, 1,098 macros
   * - walk lag subtracted over two cycles, hyper step from two-bit digits
     - -54.4 ps at 15 endpoints (total -515.4 ps), all in the pacer, from the ring read of
       class 3's queue into its gap register (``u_queue.ring_rd`` into ``gap``). Reaction
       datapath +194.4 ps, wheel +2.5 ps (timebase fraction into ``ns_q``), notification
       point +118.4 ps, every other unit above +300 ps.
     - +74.1 ps, claim pointer into a fine family's flag read (``u_fine.claim_slot`` into
       ``flag_rd``)
     - 739,720 cells, 134,878 registers, 1,098 macros
   * - as above, with the destroy rework, the schedule pipeline's new issue share and the
       class heads' charge register
     - -120.2 ps at 95 endpoints (total -5,687.0 ps), all in the pacer, the worst from the
       ring read of class 7's queue into the charge unit's gap register (``u_queue.ring_rd``
       into ``u_charge.gap``). Arbiter +69.0 ps (a class head into the deficits), reaction
       datapath +66.6 ps, reciprocal +100.0 ps, wheel +158.2 ps, notification point
       +202.2 ps, every other unit above +240 ps.
     - +110.1 ps, timebase nanoseconds into a fine family's flag read
     - 795,348 cells, 138,150 registers, 1,098 macros

The RTL of the second row was run twice, and that of the third with two and with three
threads, and both gave the same figures each time. The difference between the two rows
therefore comes from the RTL and not from the run. The class-head path that fails in the
third row did not change and was not among the 200 worst endpoints of the second row (all
above +121.9 ps), so it moved by at least 176 ps with its own logic unchanged.

In the third row, no register of the walk-lag subtract or of the hyper step is among the 200
worst endpoints (the 200th at +57.9 ps). The pacer's unit notes (Timing, Walk lag) describe
the lag subtract and what its extra cycle changes. The hyper step of the reaction datapath
was a 4 x 24-bit multiply that synthesis built as one ripple chain of full adders. Its four
bits are now taken as two digits that each pick 0, 1, 2 or 3 times ``r_hai``, with the triple
formed in stage 1, so one 28-bit add follows the selects.

In the last row the pacer's figure is set by the gap register that moved into the class
heads' charge unit, reached from the ring read of the class's queue. This path was not traced
further. The pacer-alone run of the same logic gave -50.9 ps (the pacer's
unit notes, Timing, Charge register). The pacer's one-cycle re-grant loop, which failed by 80.9
to 120.9 ps in the runs below, has no failing path in any of these runs. Registering the timebase at the pacer's input, which would have
taken its wire off ``lagging_o``, was built and taken out again because it broke a soak test's
grant-gap check.

Earlier full run
----------------

The figures below come from one ``make synth`` run of every unit and the full-size top, on
the RTL before the narrow head loop (slacks in ps, area in um2). Every unit meets 3.0 ns inside the
top except the pacer, which misses it by 120.9 ps at 23 endpoints. The in-top slacks move by
up to 100 ps from one run to the next because synthesis spends its effort on the whole
netlist. An earlier run of the full top measured the pacer at -80.9 ps, so our best in-top
figure for the pacer is -80.9 ps.

.. list-table::
   :header-rows: 1

   * - top
     - cells
     - registers
     - macros
     - area
     - setup
     - failing ends
     - reg-to-reg
     - in top
     - estimate
     - hold
   * - ``vg_csr``
     - 16,203
     - 4,275
     - 0
     - 2,743
     - 848.6
     - 0
     - 1,218.7
     - 1,232.9
     - 549.6
     - -76.7
   * - ``vg_ctx``
     - 5,896
     - 182
     - 192
     - 53,661
     - 1,080.2
     - 0
     - 2,063.7
     - 1,571.0
     - 841.5
     - -71.4
   * - ``vg_evpipe``
     - 19,729
     - 5,562
     - 0
     - 2,893
     - 124.6
     - 0
     - 1,178.0
     - 1,077.9
     - 21.7
     - -83.6
   * - ``vg_rpalu``
     - 5,336
     - 1,058
     - 0
     - 808
     - 169.6
     - 0
     - 419.7
     - 164.4
     - 135.1
     - -83.6
   * - ``vg_recip``
     - 3,144
     - 600
     - 0
     - 457
     - 367.4
     - 0
     - 454.8
     - 111.0
     - 396.5
     - -73.2
   * - ``vg_twheel``
     - 154,940
     - 27,190
     - 96
     - 48,580
     - -80.4
     - 28
     - 92.8
     - 157.8
     - 3.6
     - -85.3
   * - ``vg_txacct``
     - 4,491
     - 727
     - 48
     - 13,877
     - 36.9
     - 0
     - 180.4
     - 483.3
     - 67.6
     - -109.6
   * - ``vg_np``
     - 8,970
     - 1,708
     - 40
     - 12,350
     - -90.5
     - 2
     - -90.5
     - 26.1
     - 55.5
     - -83.6
   * - ``vg_pacer``
     - 339,999
     - 53,694
     - 706
     - 243,185
     - -89.7
     - 54
     - -89.7
     - -120.9
     - -114.3
     - -88.1
   * - ``vg_txarb``
     - 3,917
     - 353
     - 0
     - 546
     - 315.3
     - 0
     - 774.5
     - 254.6
     - 270.0
     - -83.6
   * - ``vg_stats``
     - 56,653
     - 16,133
     - 0
     - 9,832
     - 430.3
     - 0
     - 430.3
     - 562.2
     - 54.7
     - -83.6
   * - ``vg_top``
     - 614,127
     - 110,617
     - 1,082
     - 388,455
     - -120.9
     - 23
     - -120.9
     - -
     - -13.7
     - -98.5

The pacer's failing paths are all in the class head's re-grant loop of ``vg_pacer_class``,
from the head register through the floor compare and the selected sum back into the head
register (``head``). The loop forms both candidate sums beside the compare on hand-built
carry trees and takes the class mode and static interval from registers. That brought the
unit's own register-to-register figure from -259.3 ps in the first run to between -48.3 and
-208.7 ps from run to run (-89.7 ps in this one). Synthesis rebuilds part of the carry trees
as ripple chains, and the one-cycle re-grant leaves no room for another stage in the loop.

The top's estimate after layout is -13.7 ps, on the correction added to queued entries
(``adj_snoop_amount_o`` into ``pf_item`` of a class head), a wide add in one cycle. The pacer
alone estimates -114.3 ps on the same add into a ring entry (``ring_item``). In earlier runs
the top's estimate was on the timebase's nanoseconds into the fine calendar's lateness flag
(-121.2 ps), which registering ``now_ns`` at the pacer's input would remove.

A unit run gives each port 900 ps of the period on the far side, so the negative ``setup``
figure of the wheel (from ``glob_i`` into the timebase) is a path through a port, which the
``in top`` column times from its real registers. The notification point alone misses by
90.5 ps between two of its registers (``select_q`` to ``decide_q``) in this run, and reached
+172.7 ps in the run before with the same RTL. Inside the top it is at +26.1 ps.

Timer deadlines grew from 13 to 18 bits, which lengthens the wheel's stage-2 decisions. In
``make synth SYNTH_TOPS="vg_twheel vg_top"`` with two threads, the tree just before that
change put the wheel at +89.9 ps inside the top. With the wider deadlines it came to -63.2 ps,
on a forwarded node's deadline through the placement into the next-pointer write, and one run
built the timebase's 72-bit step sum as a ripple chain at -132.6 ps. The node's deadline tests
now run on each forwarding candidate ahead of the select, and the step sum is split at bit 32
with a separate increment above. In the run of the table the wheel is at +157.8 ps inside the
top.

Macros and large flop arrays
============================

The top holds 1,082 macros. The largest tables on them are the context table (192 macros),
the pacer's schedule and payload tables (128 each) and the byte counter's count table.

No flop array over 4,096 bits remains in the timing wheel. Each bank keeps ``list_head_q`` and
``list_tail_q`` in flops, 256 by 11 bits each (2,816 bits), because every slot's append tail
is read at once. These eight arrays hold 22,528 bits of the wheel's 27,190 registers.

The pacer keeps one flop array over 4,096 bits, its location table (``u_destroy.loc``, 16,384
bits), because up to three movers write it in one cycle for different QPs and a register-file
macro has one write port. In ``pacer_throughput_class`` three writes fell in one cycle in
95,222 of 130,069 cycles, counted on an instrumented copy of the design. Moving it would need
per-list entry and exit tables for every QP. The coarse level's sub-list heads (15,360 bits)
now sit on two macros. The class heads' ring and prefetch arrays are under 4,096 bits each.

What was not run
================

- Equivalence of the full-size netlist against the RTL.
- Layout of the full-size top. The layout size is laid out by ``make pnr`` (see the layout
  document).
- Setup at the fast corner, and any corner of the macro other than its single Liberty.
- Recovery and removal of the internal reset, whose net is not buffered before placement.
- Other threshold voltages and a power estimate.

Running it
==========

``make synth`` runs only the tops whose sources, file list, constraints or scripts changed
since their last run started, and a top that fails to read or synthesize is shown in the table with
its first error. Independent tops can run side by side with ``make -j3 synth``. These
variables change the run:

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - use
   * - ``SYNTH_FILELIST``
     - ``rtl/vg_top_asap7.f``
     - the build list that every top reads
   * - ``SYNTH_UNITS``
     - the eleven units of ``vg_top``
     - units to synthesize on their own
   * - ``SYNTH_TOPS``
     - the units and ``vg_top``
     - every top of the table
   * - ``SYNTH_THREADS``
     - 4
     - threads of one synthesis run
   * - ``SYNTH_DIR``
     - ``build/synth``
     - where the results go

Each folder ``build/synth/<top>/`` holds the netlist (``netlist.v``), the log, the cell list,
the memories that were built from flops, the setup paths and endpoints, the estimate, the
hold paths and endpoints, and ``summary.txt``, from which the table is made.
