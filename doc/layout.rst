======
Layout
======

``make pnr`` takes every unit of the top from RTL to a routed layout in ASAP7 at 333 MHz and
then checks the result. It runs outside CI. For each unit, synthesis builds the netlist, and
the router places, builds the clock tree, repairs timing and routes it under the stock
OpenROAD flow scripts for the asap7 platform. The equivalence checker then proves each routed
netlist equal to its RTL. The top is synthesized whole, one top-level test runs on its
netlist, and the same netlist is taken through reset from unknown state. A table at the end
reads the reports and fails the run if any figure misses. The tools that run each step are
listed in ``tools/``.

Layout size
===========

The full-size top holds about 768,000 cells, far more than the flow can place and route in
the time a release run may take. We therefore lay out the top at a reduced size from the same
RTL and the same constraints. The configuration ``VG_CFG_LAYOUT`` in ``vg_pkg`` is the ASAP7
build with 512 QPs in place of 8,192. Every other field is as at full size, so every unit is
there with the same banks, wheel and calendar slots, sub-lists, queues and pipelines, and every
table over 4,096 bits sits on ``fakeregfile_128x64`` macros as in the full build. The build
list ``rtl/vg_top_layout.f`` defines ``VG_LAYOUT`` on top of the ASAP7 build, which makes
``VG_CFG_LAYOUT`` the default configuration.

Fewer QPs shrink the per-QP tables, which are mostly on macros, and leave the logic that
does not scale with the QP count. The layout size therefore still holds 511,166 cells, 104,105
registers and 156 macros (``make pnr-top``). Most of it is the pacer's class heads and the
timing wheel's slot lists, whose flop arrays (``list_head_q`` and ``list_tail_q`` in each
bank) keep their full count of entries, so a smaller QP count would not make the layout much
smaller. The whole top did not fit one layout run (see the first attempt under Results), so
each unit is laid out alone, from the same configuration, the same constraints and one
``pnr/config.mk``.

The wheel and the pacer
-----------------------

These two units are far past 40,000 cells at the layout size: ``vg_twheel`` has 131,811
cells and 25,533 registers with 4 macros, and ``vg_pacer`` 207,192 cells and 36,028 registers
with 136 macros (``make pnr-unit-vg_twheel`` and ``make pnr-unit-vg_pacer``, in
``synth/<unit>/summary.txt``). Since then the calendar's slot words lost their lap tags and
the fine level gained a second insert family, which brings the pacer to 246,837 cells,
41,069 registers and 107 macros (``make pnr-synth PNR_TOP=vg_pacer``), laid out as given
under Unit by unit below. The counts below are read from the names of the registers in
the synthesized netlists. The kit's flip-flops have an inverted output only, so most registers
also bring an inverter (the wheel has 30,411 of the smallest one).

.. list-table::
   :header-rows: 1

   * - ``vg_twheel`` registers
     - count
     - what sets the count
   * - slot-list heads and tails (``list_head_q``, ``list_tail_q``)
     - 14,336
     - 4 banks x 256 lists (2 levels x 64 slots x 2 sub-lists) x 7-bit node index x 2
   * - next and prev tables
     - 7,168
     - 4 banks x 2 tables x 128 nodes x 7 bits. At 896 bits each they are below the macro
       threshold at 512 QPs, while at full size they sit on macros.
   * - list valid and append sub-list
     - 1,536
     - one bit per list, one sub-list index per slot
   * - FIFOs, pipeline, node forwarding and the timebase
     - about 2,500
     - fixed

The logic is mostly the access to the head and tail arrays. Every list can be written in the
cycle (258 write ports each), and the placement reads the append tail of all 128 slots of a
bank at once, so the tail array has 130 read ports. Synthesis puts about 58% of the wheel's
gates on ``list_tail_q`` and 39% on ``list_head_q`` (its own rough count while it maps).

.. list-table::
   :header-rows: 1

   * - ``vg_pacer`` registers
     - count
     - what sets the count
   * - class heads (``u_head.g_class``)
     - 18,176
     - 8 classes, each with a ring of 4 entries (904 bits), a prefetch queue of 4 entries
       (860 bits), the head and its gap and threshold registers
   * - return FIFO and release registers of the head unit
     - 2,628
     - 12 x 117 bits, and 8 x 153 bits
   * - coarse calendar list tails and valid bits
     - 3,584
     - 256 lists x 13-bit QPN, and one bit per list
   * - fine calendar written map (``word_written``)
     - 2,048
     - one bit per slot of the fine calendar (2,048 slots)
   * - destroy locations, eligible-list heads and tails
     - 1,856
     - fixed
   * - schedule pipeline, FIFOs and the rest
     - about 7,700
     - fixed

Each queued entry in a class head carries a 13-bit QPN, a 64-bit departure, a 40-bit seen
count, the length and interval and a precomputed 64-bit gap, and it is patched in place by the
length, adjustment and interval updates. Every entry therefore has three QPN compares and, for
the adjustment, a 64-bit and a 40-bit adder. By synthesis's rough count, 56% of the pacer's
gates are in the 8 class heads. None of this depends on the QP count, because the QPN is 13
bits at every size and the per-QP tables are on macros at both sizes.

Of the configuration's fields, only ``num_qp`` is a pure size, and it shrinks the wheel alone.
At 64 QPs the wheel's node index is 4 bits wide, which takes its head and tail arrays to 8,192
registers and its next and prev tables to 512, while the pacer stays as it is. The other fields
that would shrink these units change what the design does:

- ``wheel_slots`` sets the wheel's reach (64 slots of 1 us and 64 of 64 us cover 4,095 us, the
  longest timer), so fewer slots would leave timers that the wheel cannot hold.
- ``cal_fine_slots`` and ``cal_coarse_slots`` set the calendar's reach in the same way.
- ``prefetch_depth`` of 4 would halve the prefetch queues, but a class taken several times in
  a row then runs out of queued QPs while its next QPs wait on the eligible list, and QPs of
  the class no longer take turns under full load (see the pacer notes, Open issues).
- The 8 classes are fixed by the interface.

A configuration that keeps every unit, bank, sub-list and pipeline therefore leaves the pacer
at about 200,000 cells, and one that does not is no longer a reduced size of the same design.
What keeps the design the same is a layout one level down: ``vg_pacer_head`` (the class heads,
about 60% of the pacer) as a block of its own, placed as a macro in the rest of the pacer, and
the wheel's four banks as blocks of about 33,000 cells each.

Flow
====

.. list-table::
   :header-rows: 1

   * - step
     - what it does
     - results in ``build/pnr/``
   * - synthesis
     - each unit and the top from the layout build list at the slow corner, as ``make
       synth`` does, with the inner stages kept for the equivalence check
     - ``synth/<unit>/``
   * - layout
     - the stock flow on ``pnr/config.mk`` for each unit, from its synthesized netlist to
       the final layout, its netlist and its reports
     - ``flow/<unit>/`` (``flow.log``, and ``results``, ``reports`` and ``logs`` of the
       flow)
   * - equivalence
     - each routed netlist against its RTL, guided by the synthesis stages
     - ``equiv/<unit>/``
   * - top-level test
     - ``top_cnp_port`` (seed 19) of the top-level testbench on the synthesized top
     - ``gate/``
   * - reset from X
     - the synthesized top from unknown state through reset and the reset sweep
     - ``reset/``
   * - table
     - ``pnr/pnr_table.py`` reads the results above
     - ``summary.txt``

The layout keeps to the flow's own variables. The settings that differ from the flow's
defaults are these:

.. list-table::
   :header-rows: 1

   * - setting
     - value
     - reason
   * - constraints
     - ``syn/vg_top.sdc``, shared with synthesis
     - one clock of 3.0 ns with 100 ps of uncertainty for setup and hold. Ports to and from
       outside the block have separate maximum (900 ps) and minimum (50 ps) delays, and the
       nets between units have the budgets below. The top's ``rst_ni`` is a false path
       because it is synchronized inside, while a unit's ``rst_ni`` is timed as a registered
       output (see Budgets between units). The port delays are taken against a port clock
       whose latency (50 ps fast, 100 ps slow) stands for the clock tree of the flops beyond
       the ports.
   * - macros
     - ``fakeregfile_128x64`` through ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, a halo of
       2 um, no GDS of their own
     - the platform's register-file macro, which has one Liberty corner
   * - corners
     - ``CORNER = WC``, ``CORNERS = WC BC``
     - setup and hold are repaired and reported at the slow and the fast corner
   * - floorplan
     - 40% core utilization, aspect ratio 1, placement density 0.55
     - room for the buffers that the resets and wide selects need
   * - floorplan repair
     - ``REMOVE_ABC_BUFFERS = 1``
     - the internal reset drives every register and is unbuffered until placement, so the
       timing repair before placement would spend its time on recovery checks that fail by
       far. Placement buffers the net, and repair runs from there on.
   * - ``TNS_END_PERCENT``
     - 100
     - every failing endpoint is repaired, not only the worst share
   * - ``POST_CTS_TCL``
     - ``pnr/hold_repair.tcl``
     - a second hold repair after the clock tree with no buffer limit short of the instance
       count. The 100 ps uncertainty applies to hold, so at the fast corner nearly every
       register-to-register path needs delay cells, and the flow's own repair stops at a
       fifth of the instance count.
   * - ``HOLD_SLACK_MARGIN`` for the units in the Results table
     - 5 ps for every hold repair, 9 ps in ``vg_evpipe`` and ``vg_txarb``
     - the repairs work on estimated wires. On the extracted wires after the route
       ``vg_evpipe`` missed hold at BC by 1.4 ps without a margin and by 1.2 ps with 5 ps,
       and at 15 ps its second repair ran out of buffers. ``vg_txarb`` missed by 0.7 ps with
       5 ps.
   * - ``PLACE_PINS_ARGS`` for ``vg_txarb`` and ``vg_evpipe``
     - ``-min_distance 1 -min_distance_in_tracks``, pins on every track
     - these units have more ports than the edges of their cores hold at the default spacing
       of two tracks (2,293 ports for 1,560 places on ``vg_txarb``, 3,526 for 3,464 on
       ``vg_evpipe``)
   * - ``MACRO_PLACEMENT_TCL`` for ``vg_ctx``, ``vg_np``, ``vg_txacct``, ``vg_twheel`` and
       ``vg_pacer``
     - ``pnr/macro_columns.tcl``
     - see Macro placement below
   * - ``POST_MACRO_PLACE_TCL`` for ``vg_pacer``
     - ``pnr/macro_snap.tcl``
     - moves each macro by less than a track, so that its pins sit on M4 tracks and halfway
       between two M5 tracks, as the columns place them (see Supply stripes of the macro)
   * - ``MAX_ROUTING_LAYER`` for ``vg_pacer``
     - M9, in place of the platform's M7
     - the power grid uses M1, M2, M5 and M6 only, so M8 and M9 add free tracks above the
       macros and the cells, and the clock tree gets shorter on them. The wheel stays at M7,
       where it closes
   * - ``DETAILED_ROUTE_END_ITERATION`` for ``vg_pacer``
     - 24
     - caps each call of the router, so that a run that does not converge still ends with its
       reports
   * - ``CORE_UTILIZATION`` for ``vg_ctx``
     - 25%
     - room for a wide channel beside each of its 12 macros, as it has few cells
   * - ``POST_DETAIL_ROUTE_TCL`` for ``vg_ctx`` and ``vg_pacer``
     - ``pnr/reroute.tcl``, a second call of the router from the wires of the first
     - on ``vg_ctx`` the first call stops with about 40 violations at the macro pins, and the
       second clears them. The pacer keeps it in case its first call leaves some.
   * - ``POST_FINAL_REPORT_TCL``
     - ``pnr/final_report.tcl``
     - worst setup and hold slack and total negative slack at each corner with the worst
       path, and the signal nets with and without wires, in ``6_layout.rpt``
   * - ``POST_CTS_TCL``
     - ``pnr/hold_repair.tcl``
     - a second hold repair after the clock tree, which may add as many buffers as there are
       instances, because the flow's own repair stops at a fifth of that. It repairs to
       ``HOLD_SLACK_MARGIN`` where a unit sets one.
   * - ``HOLD_SLACK_MARGIN`` for ``vg_twheel`` and ``vg_pacer``
     - 15 ps
     - the routed wires took up to 4 ps of hold slack from the wheel's ends that the repairs
       had left at zero, and 13 ps from one of the pacer's (``build/pnr_d2`` below), which
       was routed with 10 ps

The netlist goes into the flow as its synthesis result, so the flow's own synthesis does not
run.

Budgets between units
---------------------

Each unit is closed alone, so a path between two units is split into two checks, one in each
unit. Every net between units has an arrival time at the receiving port. The receiver takes
it as the input delay of that port, and the sender must drive the net 100 ps earlier, which
is left for the top's wires, so it takes the period less the arrival plus 100 ps as its output
delay. Both shares and the wire then add up to the 3,000 ps period. Take ``take_tc`` as an
example: the pacer drives ``head_o`` by 820 ps, the arbiter has until 1,620 ps to turn it into
``take_tc_o``, and the pacer has the 1,280 ps from 1,720 ps to the next edge to use
``take_tc_i``.

Registered outputs arrive at 800 ps. Where a unit passes a net on without a register, the
net that leaves it arrives later, by the time the unit needs plus the 250 ps that each check
loses to the port clock's uncertainty, its skew and the wire. These are the nets that differ
from 800 ps:

.. list-table::
   :header-rows: 1

   * - net (sender to receiver)
     - arrival
     - combinational path that sets it
   * - ``out_o``, ``out_valid_o`` (``vg_rpalu`` to ``vg_evpipe``)
     - 480 ps
     - the reaction loop through ``vg_evpipe`` back into ``vg_rpalu``
   * - ``alu_o``, ``alu_valid_o`` (``vg_evpipe`` to ``vg_rpalu``)
     - 1,420 ps
     - ``alu_i`` to ``alu_o`` in ``vg_evpipe``
   * - ``cnp_o``, ``cnp_valid_o`` (``vg_np`` to ``vg_txarb``)
     - 1,250 ps
     - ``glob_i`` to ``cnp_o`` in ``vg_np``
   * - ``cnp_ready_o``, ``cnp_valid_o`` (``vg_txarb`` to ``vg_np``)
     - 1,750 ps
     - ``cnp_i`` to ``cnp_ready_o`` in ``vg_txarb``
   * - ``head_o``, ``head_valid_o`` (``vg_pacer`` to ``vg_txarb``)
     - 920 ps
     - the pacer's due test after ``head_near``, on the grant loop
   * - ``take_o``, ``take_tc_o`` (``vg_txarb`` to ``vg_pacer``)
     - 1,720 ps
     - ``head_valid_i`` to ``take_tc_o`` in ``vg_txarb``
   * - ``drained_o`` (``vg_evpipe`` to ``vg_csr``)
     - 1,200 ps
     - ``drain_req_i`` to ``drained_o`` in ``vg_evpipe``
   * - ``static_ready_o`` (``vg_recip`` to ``vg_csr``)
     - 1,300 ps
     - ``in_valid_i`` to ``static_ready_o`` in ``vg_recip``
   * - ``timer_o``, ``timer_valid_o`` (``vg_twheel`` to ``vg_evpipe``) and ``byte_o``,
       ``byte_valid_o`` (``vg_txacct`` to ``vg_evpipe``)
     - 1,000 ps
     - the read select of the sender's event FIFO, which the event pipeline registers at once

The arbiter's ``cnp_valid_o`` also leaves the block, and the budget of the net to
``vg_np``, the earlier of the two requirements, applies. The minimum delay stays 50 ps on every port. We found the combinational
paths by timing each synthesized unit from its inputs to its outputs. A new one that the table
does not list is timed against 800 ps at both ends, which leaves it no time at all, so it shows
up as a setup miss of that unit.

A unit's ``rst_ni`` is the output of the top's reset synchronizer, a register, so it takes
800 ps as its maximum and 50 ps as its minimum input delay like any registered net. The
router builds the reset's buffer tree inside the unit, and the final report gives recovery and
removal at the asynchronous pins at WC and BC. The top's own ``rst_ni`` stays a false path.

The run fails on any of these:

- a failed synthesis, a failed stage of the flow or a missing report, or a line of a report
  that the table cannot read
- negative setup, hold, recovery or removal slack at either corner, or no asynchronous pin
  timed
- a signal net without wires, or a router DRC violation
- an equivalence check that does not end in a proof (exit 0)
- a gate-level run that does not exit cleanly with ``TEST PASSED``, or that prints a failure
- any control output (every valid and ready, ``irq_o`` and ``trace_valid_o``) unknown from
  1 ns after ``rst_ni`` falls until 4 cycles per QP plus 1,000 cycles after it rises

Macro placement
---------------

The register-file macro has every signal pin on one edge, on every third M4 track, and its
own M4 supply stripes end just inside that edge. The macro placer turned some of these edges
towards another macro's edge or back a few um away, and there the router could not reach
every pin: ``vg_ctx`` kept 771 violations, ``vg_np`` 314 and ``vg_txacct`` 300, all at pin
edges. For these units ``pnr/macro_columns.tcl`` places the macros itself. Every macro keeps its pins to
the left, and the macros go in rows from the bottom of the core, in as few rows as leave
each macro a channel of standard-cell rows at least 15 um wide on its pin side. Positions
snap to 2.16 um, so the pins sit on M4 tracks, and then move half an M5 pitch (24 nm) to the
right. With the pins right under M5 tracks the router put vias onto them whose M4 ends ran
into the supply stripes; half a track off, it leads every pin out along M4 first.

That closed ``vg_np``. On ``vg_ctx``, with two or three macros stacked in each column, the
router's first call still stopped with 38 to 89 violations next to the pins, with channels
of 7 to 25 um, a quarter-track offset, staggered columns, a wider gap in the supply straps
or wires off the tracks. A second call from its wires cleared them. ``vg_txacct`` had
closed with the placer's own result at 23,533 cells. Once the wider epoch grew it to 31,013
cells, the placer left two pin edges 4 um apart, facing each other, so it takes the columns
too. ``vg_twheel`` did the same once its 18-bit deadlines grew it to 134,444 cells (467
violations at one macro's pin edge), and closes with the columns.

Supply stripes of the macro
---------------------------

The pacer did not close with the columns either, and the cause lies in the macro's abstract.
Its M4 supply stripes are 96 nm wide and start 48 nm inside the pin edge, 24 nm from the end
of each pin, while the technology asks 72 nm between an M4 shape of 25 nm width or more and
any other. Of the 210 signal pins, 78 lie alongside a stripe in this way (52 overlap its
height and 26 touch its edge). The router flags a wire that comes along M4 into one of
these pins. In the routes that passed, such a pin was entered by a via from the M5 track just
outside the pin edge, the one track that reaches it, and the last violations of the test
designs below were at places on that edge where the router counted more nets than tracks.
The pins' distance to the stripes is fixed by the abstract, so no macro place, halo or change
to the power grid removes it.

Every unit, the pacer included, is laid out on the platform's libraries and macro abstracts
exactly as shipped. A miss at the macro pins must therefore be closed in the RTL, the
floorplan or the flow settings. For a while the pacer's flow took a copy of the abstract
whose stripes start 72 nm from the pins, in which the 80 stripes that pass a pin lose 48 nm at
their pin end. The script that writes it, ``pnr/macro_abstract.py``, stays in the tree but
is no longer used, and no make target depends on it. The last commit at which the build used
it is 171706a.

The held-back stripes were tried first on two test designs of our own, outside the
repository, that put registers on every pin of the macros: six macros with little logic at the pacer's utilization and
density, and twelve macros with three stages of logic between them. Every run went to the end
of detailed routing. The counts are the violations after each call of the router.

.. list-table::
   :header-rows: 1

   * - design
     - macro places
     - abstract
     - router
     - violations
   * - six macros
     - the macro placer's
     - platform
     - plain
     - 1,289 when the count no longer fell, 450 at best
   * - six macros
     - columns
     - platform
     - plain, two seeds
     - 26 and 21, 23 after a second call
   * - six macros
     - columns
     - platform
     - tracks moved to the pins, two seeds
     - 0 and 0
   * - six macros
     - columns shifted to keep the M5 straps 2.7 um from every pin edge
     - platform
     - plain, tracks moved
     - 88, 99
   * - twelve macros
     - columns
     - platform
     - plain, tracks moved
     - 246, 246
   * - twelve macros
     - columns
     - platform
     - tracks moved, four calls
     - 246, 77, 40, 36
   * - twelve macros
     - columns
     - stripes held back
     - plain, two runs
     - 0 and 0 (36 and 17 s of routing), and 0 in a second call
   * - twelve macros
     - the macro placer's
     - stripes held back
     - plain
     - 0 (12 s)
   * - six macros
     - the macro placer's
     - stripes held back
     - plain
     - 0

On the platform's abstract, cutting the M6 straps for 2.5 um across each pin edge as well
left 89 violations on the shifted columns, and the spots that remained did not follow the
straps. The router's setting that moves tracks to crowded pins closed the small design but
not the one with logic between the macros. With the stripes held back, the router closed both
designs in its first call, with the columns or with the macro placer's own places.

Macros on the tracks
--------------------

The macro placer leaves each macro at any position, so its pins sit at a different place
against the M4 and M5 tracks in every macro. ``pnr/macro_snap.tcl`` moves each one by less
than a track after the placer, so that the pins sit on M4 tracks and halfway between two M5
tracks, as they do in the columns. We tried it on the platform's abstract with two more test
designs, outside the repository and built the same way: six macros whose inputs are each
driven by a register from another macro's outputs, and twelve macros with an XOR, a NAND and
an inverter in front of each of those registers. Every run used the placer's places with a
5 um halo unless the table says otherwise, 40% utilization and the settings of
``pnr/config.mk``, and went to the end of detailed routing. The counts are the violations
after each call of the router.

.. list-table::
   :header-rows: 1

   * - design
     - macro places
     - router
     - violations
   * - six macros
     - the macro placer's
     - plain, or with vias held inside the M4 pins, or up to M9
     - 1,577 (766 at best), the same with the vias held inside, 1,540 (776 at best) up to M9
   * - six macros
     - snapped
     - plain
     - 0, after 8 passes
   * - twelve macros
     - the macro placer's
     - plain
     - 1,719 (1,066 at best)
   * - twelve macros
     - snapped
     - plain
     - 147
   * - twelve macros
     - snapped, 2 um of cell rows kept clear on each pin side
     - plain
     - 177
   * - twelve macros
     - snapped, 10 um halo
     - plain
     - 244
   * - twelve macros
     - snapped
     - two calls
     - 147, 47 (16 at best)
   * - twelve macros
     - snapped
     - up to M9, two calls
     - 80, 0

Snapping is what matters. It took the twelve macros from over a thousand violations to 147
in the first call. Those left sat at the pin edges of the macros in the middle of the core,
most of them M4 end-of-line and spacing faults between a pin's wire and the stripe beside
it. With M8 and M9 open to the router the first call left 80 and the second call none. Holding
vias inside the M4 pins changed no count, and a wider halo or a clear strip beside the pins
left more violations than the snap alone.

Gate-level runs
===============

Both runs use the platform's RVT cell models with timing checks off and our own model of the
register-file macro (``rtl/macro/fakeregfile_128x64.sv``), because the platform's model has
one address. The netlist's top module is renamed ``vg_top_netlist``, and
``dv/gate/vg_top_gate.sv`` wraps it in a ``vg_top`` with the RTL's parameters, so the
top-level testbench builds unchanged. The wrapper stops if the testbench asks for another
configuration than the one the netlist was built with.

Everything starts unknown in these runs, the macro contents included. ``tb_gate_reset``
holds every input idle, drives ``rst_ni`` low 100 ps into the run for 8 cycles and then runs
on through the reset sweep of every table.

The equivalence check
=====================

The reference is the RTL as written by synthesis's reader, and the routed netlist is compared
register by register in replace mode, with the macros compared at their pins. The netlist must
agree with the reference whatever an unknown of the reference holds (``golden_x: free``).
Where the reader reports an unknown (x, z, an undriven net, or a case that synthesis may
complete), ``tools/pnr_equiv.sh`` stops with exit 3 and lists the findings in
``unknowns.txt``, unless the allowance list ``pnr/equiv_allow.txt`` (``PNR_EQUIV_ALLOW`` of the
Makefile) names the unit with its reason. Only then may the unknown match any value
(``golden_x: dont_care``); the pass line says so and ``allowance.txt`` holds the reason. A unit
not in the list has no allowance.

The reader leaves an x in two patterns. A register that takes different values in two or more
arms and holds its value otherwise gets a load enable, and in front of it a select whose
default arm is x, which the enable never passes. An index whose width reaches past the end of
a table reads x there, even behind a range check. Neither can reach an output, but the proof
could only pass them by letting the x match any value. These were the unknowns of four units:

.. list-table::
   :header-rows: 1

   * - unit
     - source of the unknown
     - change
   * - ``vg_csr``
     - unused select arms in front of ``commit_status_q``, ``drain_req_q`` and ``static_tc_q``
       (``vg_csr``) and ``live_q`` (``vg_csr_cmd``)
     - each takes one assignment under one enable: the status when the commit ends, the drain
       request from the commit state (high exactly in ``COMMIT_DRAIN``, asserted), the class
       count wrapping after the last class (0 outside ``COMMIT_STATIC``, asserted), the live
       count +1 or -1
   * - ``vg_evpipe``, ``vg_txacct``, ``vg_twheel``
     - the unused select arm in front of ``count`` in ``vg_fifo``
     - the count takes +1 or -1 whenever push and pop differ
   * - ``vg_stats``
     - the read of ``drop_snap_q`` (10 entries) and ``class_snap_q`` (14) with the 4-bit
       ``rd_index``
     - the read goes through copies padded with zeros to 16 entries; the range checks stay
   * - ``vg_twheel``
     - the append valid bit of each slot (``append_valid`` in ``vg_twheel_lists``). The
       reader cuts ``list_valid_q`` down to the bits that the slot can reach but keeps the
       whole index, so the index can run past the end of the part that is left
     - the slot's own sub-list bits are taken first, and the sub-list index picks one
   * - ``vg_np``
     - the default arm of the select in front of ``ctl_valid_q``, which the load enable never
       passes, and the count of the CNP queue (``vg_np_queue``), written as in ``vg_fifo``
     - ``ctl_valid_q`` is loaded from one expression, and the count as in ``vg_fifo``

The references of these six units now hold no unknown, and their routed netlists are proved
with ``golden_x: free`` (Results). Every changed path of the first four keeps more than
890 ps of setup slack in the synthesized netlists of ``make pnr-synth`` at the slow corner,
against the same paths of the RTL before (in brackets): the statistics read +1,329.7 ps
(+1,327.5), ``live_q`` +896.0 ps (+895.9, the worst path of ``vg_csr`` both times),
``commit_status_q``, ``drain_req_q`` and ``static_tc_q`` +1,817.9, +1,870.3 and +1,812.3 ps
(+1,882.0, +1,531.8 and +1,208.4), and the FIFO counts of ``vg_evpipe`` and ``vg_txacct``
+1,454.5 and +1,687.9 ps (+1,349.6 and +1,697.0). ``vg_rpalu``, ``vg_recip``, ``vg_txarb``
and ``vg_ctx`` had no unknown. The list keeps one allowance, for ``vg_pacer``. Its reference
at the layout size had unknowns of both patterns. The set and clear selects in front of
``prep_busy`` (``u_coarse``), ``claim_slot`` (``u_fine``) and ``unlink_busy``
(``vg_pacer_list``, in both fine families, the coarse level and the eligible level) are gone,
since each of these registers now takes one assignment under one enable. The reads past the
end of two FIFOs remain: the 12-entry return FIFO of ``u_head``, whose 4-bit pointer wraps at
11, and the 6-entry divert FIFO of each fine family, whose 3-bit pointer wraps at 5. We checked
this with the reference writer's findings on the RTL at the layout size. The one routed pacer
netlist (see Unit by unit) is of the RTL before these fixes and was proved with the allowance.

Results
=======

Units
-----

Each unit below was laid out alone with the settings above, the budgets between units and
the unit's reset timed for recovery and removal, by ``make PNR_DIR=build/pnr PNR_CORES=2
SYNTH_THREADS=2 pnr-unit-<unit>``, two at a time, and read with ``pnr/pnr_table.py``. Every
row but ``vg_txarb`` and ``vg_twheel`` is of the RTL of commit f3e733d, which holds the
arbiter with the fill-in class and the latest notification point and event pipeline. The
``vg_txarb`` row is of commit 94cd0c5, the arbiter with prompt grants (``make PNR_CORES=2
SYNTH_THREADS=2 pnr-unit-vg_txarb`` with ``PNR_DIR`` outside the tree). The ``vg_twheel`` row is of commit 5a3e955, whose timer outputs come from a
register (``make PNR_DIR=build/pnr_wheel PNR_CORES=2 SYNTH_THREADS=2 pnr-unit-vg_twheel``).
Slacks are in ps. Recovery and removal are
timed from ``rst_ni`` to the asynchronous pins of the unit's registers.

.. list-table::
   :header-rows: 1

   * - unit
     - cells after synthesis
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - WC recovery
     - WC removal
     - BC recovery
     - BC removal
     - signal nets, all routed
     - DRC
     - equivalence
   * - ``vg_csr``
     - 16,219
     - +62.8
     - +82.8
     - +349.2
     - +8.0
     - +1,478.3
     - +112.7
     - +1,755.7
     - +40.3
     - 41,357
     - 0
     - proved
   * - ``vg_ctx``
     - 924 and 12 macros
     - +58.0
     - +37.7
     - +358.0
     - +12.6
     - +1,220.0
     - +163.2
     - +1,611.9
     - +80.3
     - 5,135
     - 0
     - proved
   * - ``vg_evpipe``
     - 19,574
     - +4.6
     - +61.0
     - +82.7
     - +1.1
     - +1,736.4
     - +117.4
     - +1,881.1
     - +50.9
     - 56,524
     - 0
     - proved
   * - ``vg_np``
     - 21,280 and 2 macros
     - +34.5
     - +63.0
     - +122.9
     - +7.8
     - +1,635.3
     - +139.6
     - +1,830.4
     - +60.8
     - 47,711
     - 0
     - proved
   * - ``vg_recip``
     - 3,154
     - +121.1
     - +54.9
     - +188.9
     - +6.1
     - +1,917.3
     - +54.9
     - +1,962.5
     - +22.5
     - 6,872
     - 0
     - proved
   * - ``vg_rpalu``
     - 5,425
     - +8.7
     - +49.6
     - +170.1
     - -11.4
     - +1,924.5
     - +49.6
     - +1,964.2
     - +19.8
     - 11,465
     - 0
     - proved
   * - ``vg_stats``
     - 56,567
     - +243.8
     - +94.0
     - +434.0
     - +1.3
     - +900.1
     - +195.9
     - +1,478.6
     - +86.1
     - 139,796
     - 0
     - proved
   * - ``vg_twheel``
     - 135,324 and 4 macros
     - +11.7
     - +23.2
     - +308.5
     - +3.4
     - +1,163.2
     - +315.8
     - +1,622.4
     - +132.7
     - 267,592
     - 0
     - proved
   * - ``vg_txacct``
     - 31,004 and 2 macros
     - +129.8
     - +51.5
     - +399.4
     - +7.9
     - +1,548.2
     - +127.9
     - +1,791.8
     - +56.7
     - 69,976
     - 0
     - proved
   * - ``vg_txarb``
     - 12,987
     - +37.1
     - +65.4
     - +128.0
     - +6.8
     - +1,705.9
     - +93.7
     - +1,858.8
     - +43.6
     - 17,802
     - 0
     - proved

Every unit in the table but ``vg_rpalu`` and ``vg_twheel`` closes. Setup, hold, recovery and removal are met
at both corners, every signal net is routed, the router leaves no DRC violation, and the
equivalence checker proves each routed netlist equal to its RTL (exit 0). Recovery has at
least 900 ps to spare, because ``rst_ni`` arrives at 800 ps and the reset's buffer
tree inside a unit takes a few hundred. Removal is the tighter check at BC (19.8 ps on
``vg_rpalu``), since the minimum input delay of 50 ps starts ahead of the unit's own clock
tree, and the hold repairs pad the reset net as they pad data.

Under the budgets the worst setup path at WC of every unit but ``vg_stats`` starts or ends at
a port between units. In ``vg_txarb`` it is ``cnp_i`` to ``take_o`` (+37.1 ps), and the
worst path into a register runs from ``head_i`` into a deficit (+166.4 ps). In ``vg_evpipe`` it runs
from the read pointer of its rate FIFO to ``rate_o`` (+4.6 ps), in ``vg_np`` from
``cnp_ready_i`` into the CNP queue (+34.5 ps), and in ``vg_rpalu`` to ``out_o``, a registered
output that must reach the port by 380 ps (+8.7 ps).

In ``vg_twheel`` the worst path runs from the reset sweep pointer of bank 0
(``g_bank[0].u_bank.u_tables.sweep_ptr_q``) to ``arm_ready_o`` (+11.7 ps). That port is the
AND of the four banks' arm FIFO room and sweep ends, formed after their registers, so it
crosses the whole unit. The timer outputs come from the merge's output register and must
reach the port by 850 ps. They keep +315.6 ps at WC and +102.0 ps of hold at BC. The clock
tree has 25,856 sinks, 213 to 325 ps of latency and 111 ps of skew.

Three units needed a second attempt, each with its first figure below. The budgets of the
nets concerned were then split again, which leaves the sum at the period:

.. list-table::
   :header-rows: 1

   * - unit
     - first attempt
     - change
     - second attempt
   * - ``vg_np``
     - WC setup -42.7, BC hold -13.0, both from ``glob_i`` to ``cnp_o`` (``cnp_o`` at
       1,100 ps, the arbiter's answer at 1,700 ps)
     - ``cnp_o`` at 1,250 ps and the answer at 1,750 ps
     - closed (table)
   * - ``vg_txacct``
     - WC setup -32.4 from the event FIFO's read pointer to ``byte_o`` (800 ps)
     - ``byte_o`` at 1,000 ps, which the event pipeline registers after a few gates
     - closed (table)
   * - ``vg_rpalu``
     - WC setup -13.9 on ``out_valid_o`` and BC hold -31.4 on ``out_o`` (outputs at 400 ps,
       ``alu_o`` at 1,400 ps)
     - outputs at 480 ps and ``alu_o`` at 1,420 ps, from the 90 ps that the event pipeline
       had left on ``alu_i`` to ``alu_o`` and the 28 ps at the unit's own inputs
     - WC setup +8.7, BC hold -11.4 (table), a miss

``vg_txarb`` also missed hold at BC by 0.7 ps once (``builder_ready_q`` to ``cnp_ready_o``)
and closed with a hold margin of 9 ps (``HOLD_SLACK_MARGIN``). Its row is of a later run,
after the grant loop gave the pacer 200 ps of the 284.1 ps that the arbiter had left from
``head_valid_i`` to ``take_tc_o`` (heads at 920 ps and take at 1,720 ps, from 800 ps and
1,800 ps).

The miss of ``vg_rpalu`` comes from the reaction loop, which runs from its output registers
through ``alu_i`` to ``alu_o`` of the event pipeline and back into its own first stage
without a register in the event pipeline. The three checks on that loop each lose 250 ps to
the port clock's uncertainty, its skew and the wire, and together they had about 100 ps to
spare. The registered outputs of ``vg_rpalu`` then have a window too narrow for the hold
cells that BC asks of them: setup at WC needs them at the port by 380 ps, and the repair
cannot add delay there without breaking it. A register at ``alu_o`` in the event pipeline, or
at ``in_i`` of ``vg_rpalu``, would remove the loop from the budgets at the cost of a cycle in
the reaction path.

The wheel serves ``timer_valid_o`` and ``timer_o`` from an output register, so no path
runs from its bank select and event FIFO read select to the port. Laid out on that RTL and
routed up to M7 it closes, with ``timer_o`` at +315.6 ps and the least WC setup slack
(+11.7 ps) from a bank's sweep pointer to ``arm_ready_o``, which is the AND of the four
banks' readies formed after their registers. On the RTL before the output register
(commit 171706a) the wheel missed WC setup at ``timer_o`` by 62.2 ps routed up to M7 and by
44.2 ps routed up to M9, behind clock trees of 196 to 326 ps and 114 to 237 ps. The
register run routed up to M9 missed by 68.0 ps at 17 ends, from ``glob_i`` into the
timebase and at ``arm_ready_o``, because the shorter tree moves the inputs' capture
earlier, so the wheel stays at M7. Every routed netlist of the wheel is proved equal to its
RTL with ``golden_x: free``.

The pacer on the platform's abstract
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both runs of the pacer below are of the RTL of commit 171706a, from one synthesis (552,919
cells, 99,843 registers and 99 macros, -155.4 ps of setup at 1,770 ends before layout, from
``u_sched.u_ins_fifo.rd_ptr[2]`` to ``u_coarse.slot_sub[34]``, and -241.1 ps by the estimate
of the layout from ``now_dep[20]`` to ``head_valid_o[5]``). Each was started with ``make
PNR_DIR=<folder> PNR_CORES=2 SYNTH_THREADS=2 pnr-unit-vg_pacer`` in a copy of the tree at its
settings commit, the two at once. Both take the platform's abstract, the placer's macro
places with a 5 um halo, the snap onto the tracks, the second call of the router and at most
24 passes in each call. The second run also routes up to M9. Neither got through detailed
routing, so the pacer has no routed figures under the budgets and misses.

.. list-table::
   :header-rows: 1

   * - ``vg_pacer``, RTL of commit 171706a
     - ``build/pnr_pacer_a``, settings of commit 0bb7c78
     - ``build/pnr_pacer_b``, settings of commit 8153dff
   * - macros
     - 96 of 99 moved by the snap
     - 97 of 99 moved by the snap
   * - utilization
     - 40% at the floorplan, 48% after the clock tree, 62% after the global route
     - 40% at the floorplan, 47% after the clock tree
   * - setup at WC after placement (ideal clock)
     - -441.8
     - -384.2
   * - clock tree (100,041 sinks)
     - 437.8 to 648.8 ps, 210.9 ps of skew
     - 176.1 to 371.8 ps, 195.7 ps of skew
   * - after the clock tree
     - setup -831.5. The flow's hold repair stopped at its limit of 133,164 buffers, and the
       second repair added 443,411.
     - setup -633.7. The flow's hold repair stopped at its limit of 131,668 buffers, and the
       second repair added 351,470.
   * - global route
     - 41,977 tracks of overflow at first, 23 at the end. 26,205 more hold buffers. Setup
       -794.6 (total -51,153.5) from ``now_dep[21]`` to ``head_valid_o[5]``, and -2.3 between
       registers (``take_tc_i[1]`` to ``head[117]`` of class head 4). Hold at BC +15.0.
     - 9,276 tracks of overflow at first, 1 at the end. The hold repair after it added 59,209
       buffers, and its setup repair had the worst end at -96.2 on ``head_valid_o[7]`` when
       the stage was killed.
   * - detailed route, violations after each pass
     - 75,601, 17,422, 8,724, 10,262, 7,515. Of the last 7,515, 6,133 were spacing to fixed
       M4 shapes at the pin edges of the macros.
     - not reached
   * - where it ended
     - stopped by us in its sixth pass (6 min of detailed routing), because its memory
       (11 GB) and that of the second run would not both fit the machine
     - the global route was killed by a signal from outside the run (signal 9) after 22 min,
       with the machine out of memory (9.4 GB at its peak). Restarted from the clock tree's
       result with the same settings, it was killed the same way twice more, after 16 and
       5 min, the last time at 03:10, too late for another start.
   * - wall time
     - floorplan and macros 2 min, placement 8 min, clock tree and repairs 16 min, global
       route 12 min
     - floorplan and macros 1 min, placement 8 min, clock tree and repairs 9 min

Both runs show the pacer far from setup closure before the route. Its worst ends are the
heads, formed after the registers (``now_dep`` to ``head_valid_o``), and M9 shortens the tree
by about 270 ps without closing them. On the platform's abstract the snap did not bring the
pacer's route near closure as it did the test designs: the first run still had 7,515
violations after five passes, most at the macro pin edges. Whether M9 helps the pacer's route
as it helped the twelve macros is untried, since the second run never reached detailed
routing.

The pacer with a 10 um halo
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most of the violations left at the macro pin edges were M4 spacing and end-of-line faults
between the macros' pin shapes and wires squeezed past them, so we widened the halo around
each macro from 5 um to 10 um (``pnr/config.mk``). On the RTL of commit 3d3472b, routed up to
M9 with 4 cores, the 5 um halo left 517 violations and one unrouted net after the second call
of the router, and the 10 um halo left 14 with every net routed (``make PNR_DIR=build/pnr_halo
pnr-unit-vg_pacer`` with the halo set in a copy of the settings). The run of this release's
RTL of commit 30f4d37 with the halo in the settings routed clean but missed setup by far,
and so does the pacer RTL of commit 94524b3 (the prompt count and the deeper prefetch queues;
commit 94cd0c5 leaves the pacer unchanged):

.. list-table::
   :header-rows: 1

   * - figure
     - ``vg_pacer``, commit 94524b3
     - ``vg_pacer``, commit 30f4d37
   * - command
     - ``make PNR_CORES=4 SYNTH_THREADS=4 pnr-unit-vg_pacer``, ``PNR_DIR`` outside the tree
     - ``make PNR_DIR=build/pnr_final PNR_CORES=6 SYNTH_THREADS=6 pnr-unit-vg_pacer``
   * - route
     - 1,269,646 nets routed, none unrouted, no router violation
     - 1,190,107 nets routed, none unrouted, no router violation
   * - WC setup
     - -815.1 ps (total -263,927.5), ``now_dep[33]`` to ``head_valid_o[4]``; -427.4 ps from
       a class parameter input into ``report_hold`` of class head 7
     - -713.1 ps (total -90,255.3), ``now_dep[33]`` to ``head_valid_o[0]``; between
       registers -425.7 ps, ``now_dep[31]`` to ``report_hold`` of class head 0
   * - WC hold
     - -10.0 ps, a register-file read of the report path's interval table
     - -10.8 ps, the same read
   * - BC setup and hold
     - -65.1 ps and -18.4 ps
     - -2.8 ps and -34.3 ps
   * - recovery and removal
     - -3.9 (the reset into ``now_dep``) and +311.9 ps at WC, +1,078.1 and +113.6 ps at BC
     - +394.6 and +245.9 ps at WC, +1,260.0 and +75.4 ps at BC
   * - equivalence
     - no answer within the 3,600 s budget (exit 2, 2,008 registers without a partner when
       it stopped), with tests, synthesis and CI running beside it; not a pass
     - routed netlist proved equal to the RTL under the pacer's allowance (exit 0)

The pacer's worst ends are still its heads, whose due test runs after the registers
(``now_dep`` to ``head_valid_o``), and the report hold fed from the same timebase copy.
Registering the due test would take them off the grant loop at the cost of a cycle, and has
not been done.

``vg_pacer`` has no closed layout under these constraints. Its figures under Unit by
unit below are of the old ones, with 900 ps on every port and the reset untimed.
Synthesis of it at the layout size with the budgets gives these figures before layout:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - setup before layout
     - worst path
   * - ``vg_pacer``
     - 419,933 and 99 macros
     - -37.0 (2 ends), and -148.1 by the estimate of the layout
     - ``head_near`` of class head 3 to ``head_valid_o[3]``, which must reach the port by
       820 ps, and by the estimate ``now_dep[21]`` to ``head_valid_o[0]``

The pacer's ``head_valid_o`` is formed from ``head_near`` and ``now_dep`` after the
registers, so the head is not presented straight from a flop. At 800 ps for the heads and
1,800 ps for the take the pacer missed by 119.6 ps at ``head_valid_o`` and by 76.4 ps from
``take_tc_i`` into ``report_hold``. The arbiter had 284.1 ps to spare on the loop, so the
heads now arrive at 920 ps and the take at 1,720 ps, and the take side of the pacer keeps
+24.9 ps. The heads still miss, and a register after the due test would take them off the
loop.

No unit's proof lets an unknown of the reference match any value. Only ``vg_pacer`` is named
in the allowance list (see The equivalence check).

On the RTL of commit 94cd0c5 the top at the layout size has 944,809 cells, 177,428 registers
and 119 macros, with -22.9 ps of setup before layout at 2 ends, from one class's deficit to
another's in the arbiter's decision after a prompt take, and its netlist passes the
gate-level test (the CNP request 7 cycles after the mark) and the reset check (every control
output known over 3,055 cycles, ready in cycle 10). On commit 30f4d37 it had 901,762 cells and
-17.5 ps on the pacer's pending-correction loop.
The paragraph that follows is of the earlier run.

The top itself is synthesized whole at the layout size on the RTL of commit f3e733d
(``make PNR_DIR=build/pnr SYNTH_THREADS=2 pnr-top``): 716,517 cells, 141,529 registers and 119 macros. Its worst setup
slack before layout is -44.2 ps at 22 ends, and both of its worst paths cross units, where
the budgets split them. One runs from ``u_csr.active_glob_q`` to the timebase of the wheel
(``u_twheel.u_timebase.ns_q[39]``), the other from ``u_txarb.deficit_q`` through the grant into
a class head of the pacer (-26.7 ps at ``report_hold``). ``top_cnp_port`` passes on its
netlist (CNP request accepted 7 cycles after the mark), and the netlist leaves reset from
unknown state with every control output known over 3,055 cycles, ready 10 cycles into the
run.

The pacer does not close, so ``make pnr`` fails on its row.

Open items:

- ``vg_rpalu``: BC hold -11.4 ps on its outputs, from the reaction loop through the event
  pipeline
- ``vg_pacer``: ``head_valid_o`` misses its 820 ps budget (by 794.6 ps after the global route
  in the first run), and no layout on the platform's abstract has got through detailed routing
- ``vg_pacer`` keeps an allowance in ``pnr/equiv_allow.txt``
- the BC hold slacks are a few ps, so small changes in the RTL or the wires can turn them
  negative

First attempt: the whole top
----------------------------

The first attempt laid the top out whole, before the port clock, the second hold repair and
the per-unit settings were in place. It did not close. It missed hold after the clock tree
was built, and its run did not finish detailed routing in the time available, so no routed
netlist of the whole top exists. The run used the netlist of ``make pnr-synth``, built from
the RTL before
the latest rework of the pacer's head loop, the wheel's sub-lists and the arbiter. Synthesis
of the current RTL at the layout size gives 493,390 cells, 100,868 registers and 156 macros
(116,158 um2), with a worst setup slack of -61.7 ps at 57 endpoints before layout, from
``adj_held_amount`` to ``lowered_floor`` in a pacer class head. Slacks are in ps.

.. list-table::
   :header-rows: 1

   * - item
     - figure
     - where it was read
   * - cells, registers, macros after synthesis of the RTL that was laid out
     - 621,058, 123,273, 154 (133,855 um2)
     - ``make pnr-synth``, ``synth/vg_top/summary.txt``
   * - worst setup slack of the netlist before layout (SS, ideal clock)
     - -246.4, in the pacer's class heads
     - the same
   * - core area and utilization
     - 336,730 um2 at 40%
     - ``2_1_floorplan.log``
   * - tie cells added at the floorplan
     - 40,057 high and 2,106 low
     - ``2_1_floorplan.log``
   * - worst setup slack after placement (ideal clock)
     - +138.0, no failing endpoint
     - ``3_detailed_place.rpt``
   * - worst setup slack after the clock tree and its repair
     - +0.2, no failing endpoint
     - ``4_cts_final.rpt``
   * - hold after the clock tree
     - 121,016 failing endpoints before repair; after 144,150 hold buffers (+8.7% area) the
       repair stopped at its buffer limit with -352.8 worst and -3,982,681 total, worst at
       ``u_stats.paused_q[0]`` from ``pfc_pause_i``
     - ``4_1_cts.log``
   * - global route
     - 250,916 tracks of overflow at the first pass, and 6,040 tracks on 4,890 edges at the
       end, all with free tracks, which the router accepts
     - ``5_1_grt.log``
   * - worst setup slack after the global route and its repair
     - +124.8, no failing endpoint
     - ``5_global_route.rpt``
   * - hold after the global route
     - 97,277 failing endpoints; after 173,403 more hold buffers (+8.4%) the repair stopped
       at its limit with -51.3 worst and -2,101,237 total, worst at
       ``u_evpipe.u_issue.u_cfg_fifo.mem[1][112]``
     - ``5_1_grt.log``
   * - reset removal after the global route (BC)
     - -1.5, ``u_rst_sync.sync_q[1]`` to the set pin of ``u_csr.active_prm_q[442]``
     - ``5_global_route.rpt``
   * - equivalence of the synthesized netlist with the RTL
     - no answer (exit 2) when its budget of 3,600 s ran out, on 2 threads, 9.9 GB peak
     - ``tools/pnr_equiv.sh`` on ``synth/vg_top``
   * - top-level test ``top_cnp_port`` on the synthesized netlist
     - pass, CNP request 7 cycles after the mark, 2 min 21 s, and again on the netlist of
       the current RTL in 1 min 13 s
     - ``make pnr-gate``
   * - reset from unknown state, synthesized netlist
     - pass, 3,055 cycles with every control output known, ready 10 cycles into the run,
       on the netlists of both RTL versions
     - ``tb_gate_reset`` on ``synth/vg_top``
   * - reset from unknown state, netlist after the clock tree (with its hold buffers and
       tie cells)
     - pass, the same figures, 2 min 22 s
     - ``tb_gate_reset`` on a netlist written from ``4_cts.odb``

The stages took these wall times on 4 threads of a shared machine: synthesis about 13 min,
floorplan and macro placement 4 min, global placement 19 min, resizing 6.5 min, detailed
placement 9 min, the clock tree with its repair 33 min (hold repair 23 min of it) and the
global route with its repair 49 min (15 min of repair). Detailed routing was stopped after
about 13 min of routing, in its fifth iteration, with 17,145 DRC violations left (118,972
after the first pass, then 36,081, 22,793, 22,038 and 17,145), read from ``5_2_route.log``.

The failing hold has two causes in the constraints, and both are left as they are because
they are the constraints' own figures. The clock uncertainty of 100 ps applies to hold as well
as setup. At the fast corner nearly every register-to-register path is shorter than that, so
almost every register needs a hold buffer. The minimum input delay of 50 ps is counted from
the ideal clock at the port, while the registers see about 345 ps of clock tree, so every
registered input needs several hundred ps of buffers. The repair hits its limit of buffers
before it gets there.

A unit layout from the same configuration and constraints, ``make pnr-synth pnr-layout
pnr-equiv PNR_TOP=vg_rpalu``, ran through every stage in 14 min on 2 threads and shows the same
hold problem at a size where the other checks complete.

.. list-table::
   :header-rows: 1

   * - ``vg_rpalu``
     - WC
     - BC
   * - setup slack, tns
     - +36.9, 0
     - +1,061.2, 0
   * - hold slack, tns
     - -48.0, -7,203.9
     - -76.9, -18,424.1
   * - worst hold path
     - ``stage1_q[0]`` to ``stage2_q[204]``
     - ``stage1_q[255]`` to ``stage2_q[229]``

Its 8,073 signal nets are all routed with no DRC violation, and its routed netlist is proved
equal to the RTL (exit 0, registers free, golden unknowns as don't-care).

Unit by unit, the wheel and the pacer
-------------------------------------

Both units were laid out alone from the layout configuration with ``make PNR_CORES=3
pnr-unit-vg_twheel`` and ``pnr-unit-vg_pacer``, with the SDC of the ports' own clock
(``clk_io``, 50 ps and 100 ps of source latency). The machine was shared, so the wall times
below are long for 3 threads. These runs used the RTL of commit 8372321, before the 18-bit
timer deadlines, the 8-bit byte epoch and the latest pacer fixes, and none of them had the
budgets between units or a timed reset. The wheel's last run, on the RTL with its slot lists
in a module of their own and a hold margin of 15 ps, closed at 133,042 cells with +12.2 ps of
WC setup (``glob_i`` to ``ns_q[47]``), +23.2 WC hold, +1,027.2 BC setup and +3.2 BC hold,
263,665 nets routed with no DRC violation, and a proof with ``golden_x: free``
(``make PNR_DIR=build/pnr PNR_CORES=3 SYNTH_THREADS=3 pnr-unit-vg_twheel``). The pacer's runs
on later RTL follow its earlier runs below. The wheel's layout under the budgets between units
is in the table under Units.

The wheel closes. Its second run, with the settings above, has every figure met, and the
equivalence checker proves its routed netlist equal to the RTL (exit 0, registers free, golden
unknowns as don't-care). The job chose don't-care for the wheel, because the reader's findings
for it named an unknown from an index and one from a constant. Both are traced and removed
under The equivalence check.

The first run, without the hold margin, ended with -3.7 ps of hold at BC (-57.1 total) from
``g_bank[1].u_bank.u_relink_fifo.mem[1][0]`` to ``g_bank[1].u_bank.s1_q[26]``, and was
otherwise the same.

.. list-table::
   :header-rows: 1

   * - ``vg_twheel``, second run
     - figure
     - where it was read
   * - core and utilization
     - 49,678 um2, 41% at the floorplan, 59.6% after the hold cells
     - ``2_1_floorplan.log``, ``4_1_cts.log``
   * - clock tree
     - 25,541 sinks, 224 to 349 ps, 124 ps of skew
     - ``4_1_cts.log``
   * - hold after the clock tree
     - 25,514 failing ends, -318.7 ps worst at first (``u_timebase.div_dividend_q[17]``, an
       input path); +10.0 after 29,156 buffers from the flow's repair and 72,876 from the
       second one
     - ``4_1_cts.log``
   * - global route
     - 1 track of overflow left after 5,601 at the first pass, 145 more hold buffers
     - ``5_1_grt.log``
   * - detailed route
     - 19,065 violations after the first pass, 0 after the eighth
     - ``5_2_route.log``
   * - slack WC setup, WC hold
     - +34.5 (``glob_i[0]`` to ``u_timebase.ns_q[47]``), +16.1
     - ``6_layout.rpt``
   * - slack BC setup, BC hold
     - +1,041.4, +4.9
     - ``6_layout.rpt``
   * - signal nets
     - 242,261 routed, 0 without wires, no DRC violation
     - ``6_layout.rpt``, ``5_route_drc.rpt``
   * - equivalence of the routed netlist
     - proved, exit 0
     - ``equiv/vg_twheel``
   * - wall time of the stages
     - floorplan 1.5 min, placement 12 min, clock tree and repairs 17 min, global route
       5 min, detailed route 5 min, finish 2.5 min
     - ``flow.log``

The pacer's runs on the RTL of commit 8372321 did not close. Its first run reached detailed routing with setup and hold met
after the global route, but the router did not bring its violations down: 47,706 after the
first pass, 6,293 at best, and 18,635 when it stopped because the count no longer fell. Nearly
all of them were at the pin edges of macros with 2.1 um to their neighbour (see the halo in
the settings table). Two more runs tried to shorten its clock tree and were stopped after the
tree was built, because the tree came out no better: a placement density of 0.45 with a 5 um
halo gave 429 to 673 ps and 243 ps of skew, and a core at 50% utilization gave 409 to 681 ps and
272 ps.

A fourth run with the 5 um halo and the hold margin in both repairs (``PNR_DIR=build/pnr_d``)
got no further. It closed hold after the clock tree (+4.0 ps, after 56,000 buffers from the
flow's repair and 126,000 from the second one) and after the global route (+10.0 ps), with setup
at +4.3 ps, and its global route left 277 tracks of overflow instead of 1,103. Its detailed
route came down from 40,117 violations after the first pass to 4,064 at best, and stopped with
11,320 because the count no longer fell. Of the 9,722 left after the fifth pass, 9,472 were
again at the pin edges of macros, although no macro had less than 5 um to the next one there, so
the channel is not the whole cause. In the first run the router named those places as pins
hemmed in by obstructions or supply wires. The cause turned out to be the macro's abstract
(see Supply stripes of the macro).

.. list-table::
   :header-rows: 1

   * - ``vg_pacer``, first run
     - figure
     - where it was read
   * - cells, registers, macros after synthesis
     - 207,192, 36,028, 136; -127.9 ps of setup before layout, from ``gap`` to ``ring_item``
       in a class head
     - ``synth/vg_pacer/summary.txt``
   * - core and utilization
     - 169,138 um2 at 40%, 42% after placement, 51% after the hold cells
     - ``2_1_floorplan.log``, ``4_1_cts.log``, ``5_1_grt.log``
   * - setup after placement (ideal clock)
     - +49.5
     - ``3_detailed_place.rpt``
   * - clock tree
     - 36,300 sinks, 408 to 644 ps, 236 ps of skew, 8 to 16 levels, up to 143 ps of slew at a
       register
     - ``4_1_cts.log``
   * - hold after the clock tree
     - 35,451 failing ends, -623.3 ps worst at first (``now_prev[0]``, from ``now_frac_i``);
       the flow's repair stopped at its limit of 49,819 buffers with -318 ps; the second
       repair added 111,000 more and left -5.1 ps at 12 ends and setup at -0.2 ps at one macro
       pin
     - ``4_1_cts.log``
   * - global route
     - 1,103 tracks of overflow on 1,055 edges left after 183,152 at the first pass, all with
       free tracks; 25,864 more hold buffers for the 10 ps margin; setup +6.1, hold +8.6
     - ``5_1_grt.log``, ``5_global_route.rpt``
   * - detailed route
     - 47,706 violations after the first pass, 6,293 at best and 18,635 at the end, nearly
       all spacing on M4 at the pin edges of macros; the router stopped as the count no
       longer fell
     - ``5_2_route.log``
   * - wall time of the stages
     - floorplan and macro placement 2.5 min, placement 13 min, clock tree and repairs 55 min
       (31 min in the flow's repair), global route 9 min
     - ``flow.log``

The settings changed while this run was going: its clock tree was built and repaired without
the hold margin, and its global route repaired to 10 ps.

One more run, on the current RTL with the macro columns of ``vg_twheel`` and 8 threads, went
through the clock tree and the global route with setup and hold met at 52% utilization, but
its detailed route still stood at 20,239 violations after the third pass (30,243, 23,925,
26,211, 20,239), most of them spacing to fixed shapes on M4 beside the macros, and was
stopped. The count after three passes says little, though. On the platform's abstract the
test designs under Supply stripes of the macro stood at 770 to 2,070 violations after their
third pass and ended with 21 to 246.

The runs on the RTL of commit d782929, before the pacer's wait buffer and narrow head loop, are
in the table below. Each was started with ``make
pnr-unit-vg_pacer PNR_CORES=3 SYNTH_THREADS=3 PNR_DIR=<folder>`` from one synthesis (246,837
cells, 41,069 registers, 107 macros, -170.7 ps of setup before layout from
``adj_held_amount[0]`` to ``head[119]`` of class head 3, in ``synth/vg_pacer/summary.txt``),
one at a time. The first run had the settings of the earlier runs. It was stopped in its
clock-tree stage once the test designs had pointed to a fix, so that a run with the fix could
reach detailed routing in time. The second run, with the macro columns and the router moving
tracks to the pins, was stopped in its global route once the test designs had shown that the
stripes were the cause. The third run, with the columns and the stripes held back, failed in
its global route, because the columns leave too few tracks across them. The fourth run has
the settings of ``pnr/config.mk`` with a hold margin of 10 ps, and a fifth one
(``build/pnr_e``) the same with 15 ps.

.. list-table::
   :header-rows: 1

   * - ``vg_pacer``, RTL of commit d782929
     - ``build/pnr_a``
     - ``build/pnr_b``
     - ``build/pnr_c``
     - ``build/pnr_d2``
   * - macro places, abstract
     - the placer's with a 5 um halo, platform's
     - columns (7 rows of 16, 16.9 um channels), platform's
     - as ``pnr_b``, stripes held back
     - the placer's with a 5 um halo, stripes held back
   * - core
     - 163,021 um2 at 40%
     - the same
     - the same
     - the same
   * - setup after placement (ideal clock, WC), worst and total
     - -42.2, -741.9
     - -248.3, -9,903.6
     - -295.0, -10,092.6
     - -37.9, -621.4
   * - clock tree (41,283 sinks)
     - 434.0 to 651.6 ps, 217.6 ps of skew, 8 to 15 levels
     - 314.6 to 643.8 ps, 329.2 ps, 6 to 14 levels
     - 370.2 to 649.0 ps, 278.8 ps, 7 to 15 levels
     - 372.4 to 594.3 ps, 221.9 ps, 7 to 14 levels
   * - hold after the clock tree
     - 40,627 failing ends, -633.9 worst at first (``now_prev[0]``); the flow's repair
       stopped at its limit of 62,651 buffers with -564.1
     - 40,759 ends, -596.9; 56,874 buffers from the flow's repair, 142,140 from the second;
       +2.4, with setup at -0.6 at one end (``floor_dep[375]``), 52.8% utilization
     - 40,682 ends, -624.0; 63,543 buffers from the flow's repair (its limit), 139,101 from
       the second; +3.1, with setup at -12.7 at 3 ends (``floor_dep[46]``), 52.7%
     - 40,510 ends, -576.2; 62,796 buffers from the flow's repair, which reached its limit,
       122,224 from the second; +3.8, with setup at -20.0 at 7 ends (``wen_in`` of a macro in
       ``u_coarse.u_list``), 52.0%
   * - global route
     - not reached
     - 392,013 tracks of overflow at first, 198,940 after the first extra pass, stopped
     - 396,016 tracks at first, 117,480 after 14 extra passes, and the stage failed. 7,606
       nets must cross the strip from x 149.9 to 194.9 um below y 189.2 um, which has 6,077
       tracks.
     - 70,683 tracks of overflow at first, 117 on 117 edges after 9 extra passes, all with
       free tracks; setup +64.8 and hold +10.0 after the repair, with 12,125 more hold
       buffers, 52.6% utilization
   * - detailed route
     - not reached
     - not reached
     - not reached
     - 29,467 violations after the first pass, then 5,391, 1,458, 651, 413, 111 and 0; the
       second call found none. 490,917 signal nets routed, 0 without wires
   * - where it ended
     - stopped by us in the clock-tree stage, in the flow's hold repair
     - stopped by us in the global route
     - global-route error
     - finished; WC setup +17.8 (``now_ns_i[29]`` to ``floor_dep[446]``), WC hold +2.8,
       BC setup +576.7, BC hold -3.2 (total -4.9) from ``rd_data_o[8]`` of a next table
       to ``unlink_where[8]`` in ``u_fine.g_family[0].u_list``. The routed netlist is
       proved equal to the RTL (exit 0 in 9 min, registers free, the 107 macros compared at
       their pins, golden unknowns as don't-care under the pacer's allowance)
   * - wall time
     - floorplan and macros 2.3 min, placement 12 min
     - floorplan and macros 1.1 min, placement 10 min, clock tree and repairs 17.6 min
     - floorplan and macros 0.7 min, placement 3 min, clock tree and repairs 11.4 min,
       global route 10.2 min
     - floorplan and macros 1 min, placement 4 min, clock tree and repairs 12.6 min, global
       route 5.1 min, detailed route 2.2 min, finish 1.3 min

Slacks are in ps and are read from ``3_detailed_place.rpt``, ``4_1_cts.log``,
``5_1_grt.log``, ``5_2_route.log``, ``5_route_drc.rpt`` and ``6_layout.rpt`` of each run.
The figures of ``pnr_a`` for the macros and the clock tree are those of the earlier settings
on the new netlist, and they match the earlier runs. The tree is as deep as before, and the
flow's hold repair runs out of buffers again.

With the stripes held back, the fourth run is the first to route the pacer with no
violation, in two minutes of detailed routing. Setup is met at both corners and hold at WC,
but hold at BC misses by 3.2 ps (4.9 ps in all), although the repair after the global route
left every end at +10.0 ps or more. The routed and extracted wires took 13 ps from that path,
more than the 4 ps they took from the wheel's ends, so the pacer needs a larger hold margin,
as the wheel does at 15 ps.

The fifth run, with 15 ps, has the same placement as the fourth. After its clock tree it had
setup at +1.3 ps and hold at +4.3 ps with 133,147 buffers from the second repair and 4,887
more after it, at 52.7% utilization (``4_1_cts.log``). The run was then ended by a
termination signal from outside it, before its global route started, so it gives no routed
figures. The same run was started again in ``build/pnr_e2`` (log in
``build/pnr_e2/flow/vg_pacer/flow.log``) and was in its placement when these notes were
written. Until it finishes, the 15 ps margin is untried on a routed pacer.

A sixth run, on the RTL with the destroy rework, the two-cycle walk-lag subtract and the
15 ps margin (``make pnr-unit-vg_pacer PNR_DIR=build/pnr``, before the class heads' charge
register and the schedule pipeline's new share), routed every one of its 674,244 nets with no
DRC violation at 57% utilization, but missed timing: WC setup -23.8 ps, WC hold -83.8 ps, BC
setup +552.8 ps and BC hold -97.2 ps (``6_layout.rpt``). Its routed netlist was proved equal to
the RTL under the pacer's allowance. Its worst paths run from the
timebase input ``now_ns_i`` through a class head's due test to ``head_valid_o``, an input to
output path that neither clock tree helps, and from ``now_ns_i`` into a class head register.
Both hold repairs reported that the failing ends lacked the setup slack to take hold cells,
and making room for the cells took the worst setup slack from +0.5 ps to -38.1 ps
(``flow.log``). The path from ``now_ns_i`` to ``head_valid_o`` was not among the worst paths of
the earlier runs, and which change of the RTL made it the worst was not traced. Registering
the due test, or the timebase where it enters the class heads, would take it off the ports.

The clock tree is the pacer's weak point. It is twice as deep as the wheel's and ends about
500 ps later than the 100 ps that the SDC gives the ports' own clock. Every input therefore
needs about 500 ps of hold cells at the fast corner, and the hold cells on ``now_ns_i`` and
``now_frac_i`` take setup slack from the same inputs' path into the floor registers
(``now_frac_i[0]`` to ``floor_dep[124]``, -36 ps after the flow's repair), which already uses
70% of the period beside the port delays. The router warns about the gap between the two
clocks.

Open items for these two units:

- the pacer's timing after routing: 3.2 ps short of hold at BC with the 10 ps margin on the
  older RTL (the best run), and -23.8 ps setup and -97.2 ps hold on the sixth run, from the
  timebase input through a class head to ``head_valid_o``
- the pacer's route on the platform's abstract, which no run has closed (see Results)
- the latency of the ports' clock against the pacer's tree of about 600 ps, which is a
  question for the constraints. If the ports' clock is given the unit's own tree latency, the
  path from ``now_frac_i`` into ``floor_dep`` loses those 500 ps of setup and must be
  registered at the input first.
- the x findings of the wheel's reference for the equivalence check

Running it
==========

``make pnr`` redoes only the steps whose inputs changed: synthesis when the sources, build
list, constraints or synthesis scripts change, and a unit's layout when its netlist, the
constraints, ``pnr/config.mk`` or a hook in ``pnr/`` change. The
checks and the table always run. Each step can also be run alone, for one unit with ``PNR_TOP=<unit>``:

.. list-table::
   :header-rows: 1

   * - target
     - step
   * - ``make pnr-unit-<unit>``
     - synthesis, layout and equivalence of one unit
   * - ``make pnr-top``
     - synthesis of the top, the top-level test and the reset run on its netlist
   * - ``make pnr-synth``
     - synthesis of ``PNR_TOP`` at the layout size
   * - ``make pnr-layout``
     - the layout of ``PNR_TOP``
   * - ``make pnr-equiv``
     - the equivalence check of the routed netlist of ``PNR_TOP``
   * - ``make pnr-gate``
     - the top-level test on the synthesized top
   * - ``make pnr-reset``
     - the synthesized top through reset from unknown state

``PNR_CORES`` (4 by default) sets the threads of the flow, ``PNR_TEST`` and
``PNR_TEST_SEED`` the top-level test, and ``PNR_DIR`` the results folder. ``make -jN pnr``
lays out N units at once.
