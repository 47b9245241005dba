=========
Synthesis
=========

``make synth`` synthesizes every unit on its own and then the full-size top (8,192 QPs, the
ASAP7 build with the register-file macros) at the ASAP7 slow corner against a 3.0 ns clock.
Each netlist is then timed for hold at the fast corner. The results of one top go to
``build/synth/<top>/``, and a table of all of them is printed at the end and kept in
``build/synth/summary.txt``. The whole run takes about 10 minutes on 8 shared cores and the
full-size top 4 to 5 of them, so no reduced-size top is needed, but the run stays out of CI.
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
     - 900 ps maximum and 50 ps minimum input delay, driven by ``BUFx2_ASAP7_75t_R``
   * - outputs
     - 900 ps maximum and 50 ps minimum output delay, 2 fF load
   * - ``rst_ni``
     - false path, because it is synchronized inside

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

The first full run of the build list gave the figures below (slacks in ps, area in um2). The
pacer was still being edited during that run. Since then the arbiter's deficit path and the
wheel bank's list update were reworked; later runs of the arbiter and the full top measured
the arbiter at +269.3 ps and the wheel at +55.0 ps inside the top, with the top's worst
paths in the pacer (-132.8 ps) and the reaction datapath (-36.4 ps). The wheel's row comes
from a later run of that unit alone, after its list arrays were halved (before, the same
unit run gave 293,617 cells, 50,873 registers and +16.9 ps register to register); its
``in top`` figure is still the one of the first run. Rerun ``make synth`` for current
figures.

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
     - 16,217
     - 4,275
     - 0
     - 2,747
     - 874.6
     - 0
     - 1,495.6
     - 1,236.9
     - 704.7
     - -63.1
   * - ``vg_ctx``
     - 5,463
     - 168
     - 192
     - 53,595
     - 1,078.8
     - 0
     - 1,804.0
     - 1,709.4
     - 1,011.7
     - -68.1
   * - ``vg_evpipe``
     - 18,625
     - 5,282
     - 0
     - 2,739
     - 166.8
     - 0
     - 1,095.3
     - 1,113.8
     - 29.6
     - -71.8
   * - ``vg_rpalu``
     - 4,273
     - 709
     - 0
     - 626
     - -157.8
     - 37
     - 46.9
     - 76.5
     - 1.0
     - -78.3
   * - ``vg_recip``
     - 3,144
     - 600
     - 0
     - 457
     - 287.9
     - 0
     - 428.7
     - 99.6
     - 458.2
     - -71.8
   * - ``vg_twheel``
     - 154,717
     - 27,085
     - 96
     - 48,469
     - -289.2
     - 40
     - 253.3
     - 10.7
     - 73.3
     - -85.3
   * - ``vg_txacct``
     - 3,727
     - 579
     - 40
     - 11,553
     - 159.7
     - 0
     - 189.2
     - 352.6
     - 45.6
     - -69.2
   * - ``vg_np``
     - 8,370
     - 1,653
     - 32
     - 10,063
     - 218.3
     - 0
     - 279.9
     - 233.4
     - 163.8
     - -69.3
   * - ``vg_pacer``
     - 356,628
     - 62,631
     - 704
     - 245,483
     - -414.0
     - 3,343
     - -259.3
     - -47.3
     - -163.6
     - -71.8
   * - ``vg_txarb``
     - 10,293
     - 209
     - 0
     - 1,215
     - 32.3
     - 0
     - 229.9
     - -211.4
     - 17.2
     - -58.6
   * - ``vg_stats``
     - 56,677
     - 16,133
     - 0
     - 9,834
     - 449.0
     - 0
     - 449.0
     - 323.6
     - 72.7
     - -63.1
   * - ``vg_top``
     - 767,856
     - 144,167
     - 1,064
     - 406,196
     - -211.4
     - 157
     - -211.4
     - -211.4
     - 10.5
     - -83.9

The estimate meets the clock for the top by 11 ps, but the pacer on its own misses it by
164 ps, from ``u_sched.adj_snoop_cls_o[1]`` to ``u_head.g_class[6].u_class.ring_item[818]``.
The top netlist misses the clock by 211 ps at 157 endpoints, in two groups:

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - endpoints
     - worst path from
     - worst path to
     - other endpoints
   * - ``vg_txarb``
     - -211.4
     - 149
     - ``u_csr.active_prm_q[2]``
     - ``u_txarb.deficit_q[29]``
     - ``deficit_q`` and ``sel_q`` from the pacer class heads
   * - ``vg_pacer``
     - -47.3
     - 8
     - ``u_pacer.u_head.g_class[5].u_class.head[40]``
     - ``u_pacer.u_head.g_class[5].u_class.head[102]``
     -

The arbiter paths end in the deficit update, which adds the granted class's quantum, derived
from the active class parameters, and takes off the head's packet length in the same cycle
as the selection. The pacer path is the next departure of a class head (``dep_next`` in
``vg_pacer_class``), a 64-bit compare with the floor, a select and a 64-bit add of the gap in
one cycle. That is more than the two 32-bit adds a stage may hold.

The in-top slacks move by up to 200 ps from one run to the next while the pacer changes,
because synthesis spends its effort on the whole netlist. In the three runs before this one
the timing wheel failed by 148 to 201 ps from ``s2_q`` of a bank to ``next_wr1_q`` and into
the 512-entry ``list_head_q`` flop array, and the arbiter by 5 to 167 ps on the same paths
as above, so both should be treated as open.

Macros and large flop arrays
============================

The top holds 1,064 macros, 292,800 um2 or 72% of its area. The plan expected a few
hundred.

.. list-table::
   :header-rows: 1

   * - unit
     - macros
     - largest tables (macros)
   * - ``vg_pacer``
     - 704
     - ``u_sched.u_sched`` and ``u_elig.u_pay`` (128 each), ``u_coarse.u_next`` (64),
       ``u_fine.u_word_walk`` and ``u_fine.u_word_append`` (48 each)
   * - ``vg_ctx``
     - 192
     - ``u_ram`` (192)
   * - ``vg_twheel``
     - 96
     - ``u_node_ram`` (16 in each of 4 banks)
   * - ``vg_txacct``
     - 40
     - ``u_count_ram`` (32), ``u_epoch_ram`` (8)
   * - ``vg_np``
     - 32
     - ``u_table`` (32)

The timing wheel keeps ``list_head_q`` and ``list_tail_q`` of every bank in flops, 256 by
11 bits each (2,816 bits), with up to four read ports for the heads and many for the tails,
since every slot's append tail is read at once. No flop array of the wheel is over 4,096 bits.
These eight arrays hold 22,528 bits of the wheel's 27,085 registers.

What was not run
================

- Equivalence of the netlists against the RTL.
- Layout, so no timing with real wires, a clock tree or hold repair.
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
