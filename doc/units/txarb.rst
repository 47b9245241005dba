=================================
Transmit arbiter (``vg_txarb``)
=================================

``vg_txarb`` gives one transmit opportunity per cycle either to the CNP request from the
notification point or to the head of one traffic class. The pacer offers one head per class
(``head_valid_i``, ``head_i``). The arbiter keeps a registered selected class and presents
that class's head as the grant, so a class can be granted in consecutive cycles while the
pacer shows its next head in the cycle after each take.

Registered state
================

.. list-table::
   :header-rows: 1

   * - register
     - meaning
   * - ``sel_valid_q``, ``sel_q``
     - selected class
   * - ``deficit_q[c]``
     - byte deficit of class *c*, 22 bits signed
   * - ``pause_q``
     - ``pfc_i`` one cycle late
   * - ``builder_ready_q``
     - ``cnp_ready_i`` one cycle late
   * - ``grant_wait_q``
     - a grant was presented and not accepted in the previous cycle

Each cycle
==========

The CNP request passes when ``cnp_valid_i`` is high, its class is not paused in
``pause_q``, ``builder_ready_q`` is high and ``grant_wait_q`` is low. It then goes straight
to ``cnp_valid_o``, and ``cnp_ready_o`` is ``cnp_ready_i`` under the same conditions.

Otherwise the grant is presented if the selected class is valid, has a head and is not
paused. ``take_o`` is the grant handshake and ``take_tc_o`` is ``sel_q``.

At the clock edge the selection and deficits move on:

* a grant was presented and not taken: everything is held, except that a class with no head
  loses its deficit;
* otherwise a decision is made, with the taken grant's length charged to its class if there
  was a take.

The decision keeps the selected class while it still has a head, is not paused and its
deficit is above zero. Otherwise the classes that have a head and are not paused are looked
at in round-robin order starting after ``sel_q``, so the old class comes last. Each visit
adds ``weight`` x 4,096 to a deficit. A class whose deficit is still not positive after one
visit needs more rounds, and when every class is in that state we do all the rounds in one
cycle. The first class in order that needs the fewest rounds is selected, classes before it
get that many visits and classes after it one fewer. Deficits lie between -16,383 and
255 x 4,096, so four rounds always suffice.

Example: weights 1 and 2, both classes backlogged with 4,194-byte packets. Class 0 gets
4,096, sends one packet and ends at -98. Class 1 gets 8,192, sends two packets and ends at
-196. On the next visit class 0 starts from 3,998, and so on. A single backlogged class with
16,383-byte packets at weight 1 is granted every cycle, because the one-cycle multi-round
credit never leaves an empty cycle.

The decision is computed for both outcomes of ``gnt_ready_i`` and picked at the end, so the
transport's ready only drives a final multiplexer. No combinational path runs from
``gnt_ready_i`` or ``cnp_ready_i`` to ``gnt_valid_o`` or ``cnp_valid_o``.

Statistics
==========

``stat_grants_o`` and ``stat_grant_bytes_o`` are registered one cycle after the take, by
the granted class.

Timing
======

Synthesis at the ASAP7 slow corner met 3.0 ns at about 10,000 cells. The deficit adders
(four multiples of the quantum per class and the charged selected class) are most of the
area.
