=========================
Timebase and timing wheel
=========================

``vg_twheel`` keeps the block's time and one timer node per QP. The event pipeline arms a
node with the nearer of the QP's K and T deadlines, and the wheel sends a timer event
(QPN, generation) back once that deadline has passed. The unit is split into the timebase,
one bank per group of QPs with its tables and slot lists, and the top, which routes arms and
merges the banks' events.

Structure
=========

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``vg_twheel``
     - arm routing by QPN, the merge of the banks' events, the output register,
       ``arm_ready_o``
   * - ``vg_twheel_timebase``
     - nanosecond and microsecond time, the load and its division by 1,000
   * - ``vg_twheel_bank``
     - one bank: arm, relink and event FIFOs, issue and walk share, the walk position, the
       deadline tests and the decision of each operation
   * - ``vg_twheel_tables``
     - node, next and prev tables of a bank, the node table's reset sweep and the forwarding of
       the last three writes
   * - ``vg_twheel_lists``
     - slot-list heads, tails and valid bits of a bank, the append rotation, the placement's
       candidate slots and the list updates of an unlink and a link


Timebase
========

Every cycle the timebase adds ``TB_INC`` (8.24 ns) to a 48-bit nanosecond count with a 24-bit
fraction. The step reaches only the low 32 bits (the fraction and 8 bits of nanoseconds), so
the 40 bits above take its carry through an increment of their own and a select. The whole
microseconds (``now_us``) are kept beside it with a running remainder: the remainder gets the
same increment, and when it reaches 1,000 ns we subtract 1,000 and count one microsecond. Because ``TB_INC`` is below 256 ns there is at most one step per
cycle, and ``now_us`` changes in the same cycle as the nanosecond count crosses the
microsecond.

A load sets the nanoseconds to the new value with a zero fraction at once. ``now_us`` then
needs the value divided by 1,000, which we do by long division, one quotient bit per cycle
(48 cycles). During the division ``now_us`` holds its old value and the remainder collects
the time that passes. At the end ``now_us`` takes the quotient and the remainder gets the
division remainder added, so it is up to about 13,500 ns, and the normal step drains it at
one microsecond per cycle. At 333 MHz ``now_us`` is exact again about 50 cycles after the
load. The cycle after the quotient is written, every bank moves its walk to the new time.

``now_us`` counts microseconds since the last load without wrapping at 2^48 ns, so it does
not jump when the nanoseconds wrap (after 78 hours). The wheel therefore sees time move
one microsecond at a time, except at a load.


Wheel structure
===============

The QPs are split over ``wheel_banks`` banks by their low QPN bits (bank = QPN mod 4 at full
size, so bank 2 holds QPs 2, 6, 10 and so on). Each bank has its own tables, lists, FIFOs and
walk, and works at one operation per cycle.

.. list-table:: Storage of one bank (full size)
   :header-rows: 1

   * - storage
     - kind
     - entries x bits
     - contents
   * - node
     - ``vg_ram_1r1w``
     - 2,048 x 51
     - armed, linked, pending, generation, deadline, deadline it is linked at, list
   * - next
     - ``vg_ram_1r1w``
     - 2,048 x 11
     - next node in the list
   * - prev
     - ``vg_ram_1r1w``
     - 2,048 x 11
     - previous node in the list
   * - list heads, tails, valid
     - flops
     - 256 x 23
     - 2 levels x 64 slots x 2 sub-lists
   * - append rotation
     - flops
     - 128 x 1
     - next sub-list to append to, per slot
   * - arm, relink, event FIFOs
     - ``vg_fifo``
     - 4 each
     -

Level 0 has 64 slots of 1 us and holds deadlines less than 64 us ahead of the walk. Level 1
has 64 slots of 64 us and holds the rest, up to 4,095 us ahead. Deadlines are 18-bit
microseconds, and a deadline has passed when ``(now_us - deadline) mod 2^18 < 2^17``. The
wheel needs only 4,096 us of range for deadlines ahead, but the walk can trail ``now_us`` by
far more while the event pipeline holds the output (see `Trailing walk`_), and the event
pipeline compares the same deadlines when it applies an event that may have waited up to
51.2 ms.

Every slot list is split into ``wheel_sublists`` (2) sub-lists. A link appends to the sub-list
given by the slot's rotation counter, and the walk pops the sub-lists in turn. A pop cannot
know the next head until the next pointer comes back from the table two cycles later, so one
sub-list can be popped only every third cycle, and two of them let the walk pop in two cycles
of three. The four banks walk at once, so together they can surface 2.7 nodes per cycle, far
more than the one event per cycle that leaves the wheel.

The list heads and tails are flops rather than RAM. An unlink then needs no table read to find
out whether the node is at an end of its list (we compare with the head and tail), and the
next and prev entries of list ends are never read, so those tables need no reset sweep. Each
bank holds two arrays of 256 x 11 bits (2,816 bits each), below the 4,096 bits above which a
table goes on macros, and about 6 kbit of list flops in all. Synthesis of the wheel alone
(``make synth SYNTH_TOPS=vg_twheel``) lists no flop array over 4,096 bits and counts 27,190
registers and 96 macros, with +62.4 ps of setup slack between registers at the slow corner.

An earlier version had four sub-lists, for a walk that pops every cycle, and 12 kbit of list
flops per bank (two arrays of 5,632 bits), which gave 50,873 registers and +16.9 ps in the same
synthesis run. With two sub-lists the load test below measures a worst lateness of 0.74 us
instead of 0.65 us, because a burst of due nodes in one slot takes half as long again to pop.

Placement
---------

The walk has a position ``cur`` (a microsecond, modulo 2^18) that follows ``now_us``. A node
with deadline *d* is linked according to the first row that applies:

.. list-table::
   :header-rows: 1

   * - condition
     - list
   * - *d* has passed
     - level 0, slot ``cur mod 64``
   * - ``d - cur`` below 64
     - level 0, slot ``d mod 64``
   * - otherwise
     - level 1, slot ``(cur / 64 + b) mod 64`` with ``b = d / 64 - cur / 64``, at most 63

The limit on *b* keeps a node out of the level-1 slot of the current 64 us block, which has
already been cascaded. This only happens while the walk trails ``now_us``, and such a node
surfaces early and is linked again.

Walk
----

The walk works on one list at a time. When ``cur`` enters a new 64 us block it first cascades
that block's level-1 slot, then walks level-0 slot ``cur mod 64``. Each popped node is checked
against ``now_us``. If its deadline has passed, the node is unlinked and disarmed and its timer
event is pushed to the bank's event FIFO. Otherwise it is linked again by the placement rule,
which also covers cascaded nodes and nodes whose deadline was moved later while they were
linked. When the list is empty the walk goes to the next list, and it advances ``cur`` only
while ``cur`` is behind ``now_us``. It never advances in a cycle in which the last stage links a
node into the current list.

For example, with K = T = 55 us, a CNP at 56 us finds the node linked at 110 us and only writes
the new deadline 111 us. At 110 us the node surfaces, is not due and is linked into slot 111,
where it surfaces again one microsecond later and sends its event.


Operations and pipeline
=======================

Every bank has one pipeline. Stage 0 picks an operation in the order relink, arm, pop, except
on the walk's turn (see `Walk share`_), and reads the node, next and prev tables at its
node. Stage 2 gets the table data, forwards the
last three writes over it, makes every decision, updates the list flops and pushes to the
event or relink FIFO. Stage 3 writes the tables.

Stage 2 is the long one, so some of its work is arranged to keep the deadline arithmetic and
the wide flop muxes out of series:

* A node write always goes to the node of its own operation, so stage 1 already compares the
  node with the two older writes and registers the one that matches, and compares it with the
  operation in stage 2 for the newest write. Stage 2 only muxes the newest write, the
  registered match and the table data, with the select of each in one flop.
* The deadline tests of the node (whether its deadline has passed, whether an arm moves it
  earlier than where it is linked, and the placement of its deadline) run on each of those
  three candidates beside the mux, and the results are selected with the same flops. An
  assertion checks them against the same tests on the muxed node.
* The placement reads the append tail and valid of four candidate slots in parallel: level 0
  at ``cur mod 64``, level 0 at ``d mod 64``, level 1 at ``(d / 64) mod 64`` and level 1 at
  ``(cur / 64 - 1) mod 64``. The last is what the limit on *b* gives, and without the limit
  the level-1 slot is just ``(d / 64) mod 64``. The deadline tests only pick one of the four.
* Stage 0 reads the heads of both sub-lists of the current slot and then picks one by the
  rotation.

.. list-table:: Pipeline
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - 0
     - issue
     - choose the operation, pop its FIFO, read node, next and prev
   * - 1
     - read
     - table read in flight, match the node against the two older node writes
   * - 2
     - decide
     - forward, test the deadline, place, unlink and link in the list flops, push the event
   * - 3
     - write
     - write node, next and prev (at most one entry each)

An arm for the node of QP *q* does one of these, depending on the node it reads:

* node not linked: link it at the new deadline;
* node linked at a deadline no later than the new one: write the new deadline only;
* node linked at a later deadline: unlink it, mark it pending and push its index to the relink
  FIFO (a disarm unlinks it and clears armed instead);
* node pending: write the new deadline, which the relink will use.

A relink links a pending node at its deadline if it is still armed. The unlink and the link
are two operations because each one can write an interior next and prev entry, and each table
takes one write per cycle. A pop unlinks the head of a list, which touches only the flops, so
it can link the node again in the same operation.

.. list-table:: Table operations per wheel operation (R read, W write)
   :header-rows: 1

   * - operation
     - node
     - next
     - prev
     - list flops
   * - arm, link
     - R W
     - R, W if the list is not empty
     - R, W if the list is not empty
     - tail, and head if empty
   * - arm, later deadline
     - R W
     - R
     - R
     - none
   * - arm earlier, or disarm (unlink)
     - R W
     - R, W if interior
     - R, W if interior
     - head or tail if at an end
   * - relink
     - R W
     - R, W if the list is not empty
     - R, W if the list is not empty
     - tail, and head if empty
   * - pop, event
     - R W
     - R
     - R
     - head
   * - pop, linked again
     - R W
     - R, W if the list is not empty
     - R, W if the list is not empty
     - head of one list, tail of another

Every operation is one cycle of the bank's pipeline and uses at most one read and one write of
each table, so the table ports are never the limit; the number of operations is.


Load and lateness
=================

Take the worst case of the plan: K = T = 55 us and a CNP every 56 us on all 8,192 QPs. Per QP
and 56 us the wheel sees the re-arm after the timer event (a link), the CNP's arm (a later
deadline), the surfacing at 110 us (linked again) and the surfacing at 111 us (the event). That
is four operations per QP per 56 us, so one bank with 2,048 QPs needs

   4 x 2,048 / 56 us = 146 M operations/s, or 0.44 of its 333 M cycles/s.

Arms take 73 M/s (22%) and pops the other 73 M/s. No node is ever more than 64 us ahead, so
nothing cascades. The events leave at 146 M/s over all banks, 44% of the output. Each table
therefore sees 0.44 reads and at most 0.44 writes per cycle, and the event output 0.44
events per cycle.

At that load a slot holds about 37 due nodes and 37 early ones per bank. They are popped at up
to two in three cycles in the cycles the arms leave free, which takes about 150 cycles
(0.5 us), so the walk stays in the microsecond that ``now_us`` is in. An event is then late
only by the walk within its microsecond and by the wait at the output, which takes one event
per cycle from all banks. We state the bound as follows: with ``timer_ready_i`` high and the
load of every bank within one operation per cycle over each microsecond, an event is
presented at ``timer_o`` at most 4 us after ``now_us`` reaches its deadline.

.. list-table:: Lateness at the wheel (8,192 QPs, CNPs every 56 us, arms from one queue at up
   to one per cycle)
   :header-rows: 1

   * - ``timer_ready_i``
     - worst
     - mean
     - measured by
   * - always high, 400 us
     - 0.74 us
     - 0.40 us
     - ``twheel_load``
   * - high in nine cycles of ten, 200 us
     - 0.78 us
     - 0.43 us
     - ``twheel_load``

Beyond that load the walk falls behind and events come late, but never early and never twice:
a node is checked against ``now_us`` when it surfaces and is unlinked when it sends its event.

Walk share
----------

Arms go ahead of the walk, so that the event pipeline's arms are taken at one per cycle. On
its own that rule starves a walk for as long as arms keep coming into its bank. We therefore
give the walk a share. ``walk_wait_q`` counts the cycles since the bank's last pop, up to
``WALK_SHARE - 1`` (3). Once it is there and the walk can pop (a sub-list of the current slot
is not empty and has no pop in flight, the event FIFO has room for every pop in flight, and
``cur`` is not ahead of ``now_us``), stage 0 issues the pop ahead of relinks and arms. A walk
with work therefore gets at least one operation in every four cycles, and arms into one bank
at one per cycle are taken at three in four while the walk has nodes to surface.

The turn depends on the event FIFO's room like every other pop, so arms still never wait on
the output, and the event pipeline can always place the arms of the timer events it applies.

Under any arms, with ``timer_ready_i`` taking an event in every cycle in which one is
presented, an event is presented at most

   4 us + (12 x num_qp / wheel_banks + 2 x num_qp) cycles

after ``now_us`` reaches its deadline (4 us + 40,960 cycles at full size). Before the node's
pop, its bank pops at most three times each of its nodes (an early surfacing, a cascade and
one more surfacing from the tail of the current slot), at one in four cycles. Each bank puts
at most two events per node ahead of it at the output, which takes the banks in turn. The
flood test of this unit sends arms into bank 0 at one per cycle for 200 us while eight QPs of
the bank fall due every 3 us and 512 others are moved later before they fall due, so their
nodes surface and are linked again. It measures a worst lateness of 3.44 us, from a burst of
512 surfacings in two microseconds, with 0.857 arms taken per cycle (``twheel_flood``).


Arm and output flow control
===========================

``arm_ready_o`` is the AND of the four banks' arm FIFOs, so it never depends on the arm's QPN.
It is low during the reset sweep of the node tables (2,048 cycles at full size, fewer than the
context sweep) and otherwise only while a bank's arm FIFO is full. That needs arms faster than
the bank takes them, which happens when relinks (one per arm that moves a deadline earlier)
or the walk's turns take the slots. Arms wait at most for the relinks already queued or in
flight and for the turns among them, so ``arm_ready_o`` is never low for more than 8 cycles in
a row after the sweep, which is asserted. The flood test, with half of its arms moving a
deadline earlier, measures at most 5.

The walk pops only while its event FIFO has room for every pop in flight, so it pauses when the
output is full and an event is never dropped. Arms do not depend on the output at all.

The top merges the banks round robin into one output register, which drives ``timer_valid_o``
and ``timer_o``. A bank's event is popped when it is loaded into the register, and the register
loads whenever it is empty or its event is taken in that cycle, so one event still leaves per
cycle while ``timer_ready_i`` stays high. The round robin starts after the bank it last loaded.
Every event reaches the port one cycle after it leaves its bank's FIFO. That cycle is well
inside the 4 us of the lateness bounds above.

We keep the register because of the layout. The round-robin pick, the bank select and the
FIFO's read select are about 520 ps of logic, and behind up to 326 ps of clock tree they do
not reach the port within the budget of ``timer_o`` at the slow corner.

Trailing walk
-------------

When the event pipeline takes timer events slowly (one per 1,025 cycles while the CNP FIFO is
half full), a bank whose event FIFO is full stops at the first due node of its current slot,
and ``cur`` falls behind ``now_us`` for as long as that lasts, up to the 51.2 ms of the
event pipeline's bound at full size. The walk and the pop test stay right while ``cur``
trails by less than 2^17 us. Arms meanwhile are placed against the trailing ``cur``: a
deadline that has passed goes to the current slot, and one more than 4,032 us ahead of
``cur`` goes to the last level-1 slot and is cascaded again each time the walk passes it, so
it never surfaces early. Once the output drains, the walk catches up at up to one microsecond
per cycle through empty slots.


Hazards
=======

.. list-table::
   :header-rows: 1

   * - case
     - resolution
   * - an operation reads a node, next or prev entry written by one of the three operations
       ahead of it
     - stage 2 forwards from the three last writes, newest first (the node table's two
       older writes are matched in stage 1)
   * - a pop reads a list head that an older operation changes in the meantime
     - stage 2 compares the head again, and a pop whose head moved does nothing; the walk
       tries the list again
   * - a pop takes the only node of a list and links it back into the same list
     - the link treats the list as empty. Only a pop unlinks and links in one operation, and it
       takes the head, so the tail it links behind is never the node it unlinks.
   * - two pops of one sub-list
     - a sub-list with a pop in stages 1 or 2 is not chosen
   * - an arm with an earlier deadline or a disarm arrives while the node is linked
     - unlinked at once; the link follows from the relink FIFO, and arms meanwhile only
       change the pending node's deadline
   * - a node is due while the walk is about to leave the current slot
     - the walk does not advance in a cycle that links into the current list
   * - a node more than 4,032 us ahead of a trailing walk
     - placed at most 63 level-1 slots ahead, surfaces early and is linked again
   * - the timebase is loaded
     - every bank sets ``cur`` to the new ``now_us`` and cascades first; nodes still linked
       surface within 4,096 us and are checked against the new time
   * - an event waits at the output when the QP is armed again
     - the node is already unlinked, so the arm links it again and a second event follows;
       the event pipeline finds no passed deadline for the first one and re-arms
