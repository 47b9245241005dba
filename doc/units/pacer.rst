=====
Pacer
=====

The pacer decides when each backlogged QP may send its next packet and offers one head per
class to the arbiter. Every QP has a departure time *d* (48-bit ns and a 16-bit fraction)
in the schedule table. A backlogged QP sits in exactly one place at a time: a fine calendar
slot, a coarse calendar slot, an eligible list, or the flops of its class's head unit. The
walk moves QPs whose 16 ns slot has fully passed onto per-class eligible lists, a pop engine
fills each class's prefetch queue, and the class head register presents the QP at the front.
When a QP leaves its head register after a grant, it first waits in the return path for the
report of that grant, so that the report's correction is part of its new *d*. It then goes
back through the schedule pipeline, which writes *d* and places the QP in the calendar again.

Structure
=========

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``vg_pacer``
     - wiring, reset sweep of the created flags, hold of creates and destroys the sweep has
       not reached, ``now - allowance`` per class, static intervals, routing of ``ivl_i``
       (rate, create, destroy, static)
   * - ``vg_pacer_report``
     - input queue of reports, creates and destroys, head-length read-modify-write, the
       interval copy read at acceptance, drops, corrections offered to the return path,
       activations and the remaining corrections toward the schedule pipeline, length updates
       toward queued entries, the list of positive corrections not yet applied
   * - ``vg_pacer_sched``
     - schedule pipeline, sole owner of the schedule table
   * - ``vg_pacer_fine``
     - fine calendar level: routing of each entry to a family, to the coarse level or straight
       to the eligible lists, the walk's claim pointer, and the merge of the four queues toward
       the eligible lists
   * - ``vg_pacer_fine_family``
     - one family of fine slot lists (schedule inserts or cascades): slot words and flags,
       append stage, the family's walk cursors and its queues toward the eligible lists (two
       instances in ``vg_pacer_fine``)
   * - ``vg_pacer_coarse``
     - coarse calendar level and its cascade into the fine level's cascade family
   * - ``vg_pacer_list``
     - next table of one family of lists and the links written at an append, and for the
       eligible lists the prev table and the destroy unlink (one instance in each fine family,
       the coarse level and the eligible level)
   * - ``vg_pacer_chase``
     - cursor engine that walks several linked sub-lists at one entry per cycle (used by the
       walk of each fine family and by the cascade)
   * - ``vg_pacer_elig``
     - eligible lists, pop engine, departure copy, interval and head-length copies read at pop
   * - ``vg_pacer_head``
     - the eight class head units and the return path to the schedule pipeline (release
       registers and charge stages)
   * - ``vg_pacer_wait``
     - wait buffer of the return path, where a QP waits for the report of its last grant
   * - ``vg_pacer_class``
     - head register of one class and its re-grant loop (one instance per class in
       ``vg_pacer_head``)
   * - ``vg_pacer_near``
     - narrow departure arithmetic of the re-grant loop (in ``vg_pacer_class``)
   * - ``vg_pacer_charge``
     - gap of a class head, the charge of its next take and its pending correction (in
       ``vg_pacer_class``)
   * - ``vg_pacer_queue``
     - prefetch queue and ring of one class, with the length, interval and correction updates
       of the queued entries (in ``vg_pacer_class``)
   * - ``vg_pacer_destroy``
     - place table, stale marks and destroy sequencer

Every list that must deliver an entry per cycle (fine slots, coarse slots, eligible lists) is
split into ``CFG.sublists`` sub-lists that are appended in rotation and walked by separate
cursors, because a chain can only advance once per two-cycle table read.

Normal operation
================

Departure times
---------------

At a grant of length L the next departure is::

   d' = max(d, now - allowance) + L x ivl

``ivl`` is the QP's own interval (DCQCN), the class static interval (static) or zero
(unlimited). The product is one 16x16-class multiply followed by a shift of ``exp - 24`` into
departure units. We work it out in three places:

* in the head register at the take, with the gap already multiplied out (re-grant loop);
* in the return path when a QP leaves its head register, once the report of its last grant
  has been folded in, with the multiply and the add in four stages after the wait buffer;
* in the schedule pipeline at activation, where an empty QP that becomes backlogged gets
  ``d = max(d, now - allowance)``.

In an unlimited class the schedule pipeline sets *d* to ``now - allowance`` at every return and
activation. Otherwise a lead kept from an earlier paced mode would hold the QP back once its
class is paced again. With the destroy and wait changes of the design review (rows 20, 22 and
24) but without this rule, ``top_soak_1`` and ``top_soak_3`` failed their grant-gap checks
that way: a QP of a class switched from unlimited to DCQCN was placed at a departure 13 us
ahead and granted about 3,000 cycles after it was due.

The timebase is registered where it enters the pacer, and the floor ``now - allowance`` of
each class is registered beside it from the same input value. The whole pacer therefore sees
``now`` one cycle late, and a take compares against the floor of that same ``now``.

Waiting for the report
----------------------

The transport sends a report after every grant, and its ``adj`` corrects the length that an
earlier grant was charged. When a QP leaves its head register while reports of its grants are
still owed, we hold it in the wait buffer of the return path until the last of them has passed
the report check. Every report of the QP that meets it on the way is folded, and the QP's last
grant is charged ``L`` plus the sum of the folded corrections::

   d' = max(d, now - allowance) + (L + adj_1 + ... + adj_n) x ivl

The corrections then never reach the schedule pipeline, and each lands in the departure of the
grant it belongs to. Take ``top_tx_alt_class_late``: 32 QPs of one class at 12.5 Gb/s send
162- and 4,194-byte packets in turn, and each report comes 60 cycles after its grant. After a
162-byte grant the QP is due again in 104 ns, well before the report passes the check (about
190 ns), so its next grant is charged the stale length and the report after that one carries
a correction of -4,032 or +4,032 bytes. When only the first report was folded and a QP waited
only when its departure lay 384 ns ahead, these corrections met their QPs in calendar slots,
and the worst window of every QP was 31.8% to 31.9% off. With every owed report folded the
worst window is 0.18% off, and 324 grants in the run are charged a stale length (3,506
before).

A per-QP running total charged at the next take was tried in an earlier version of this
design. Charged at the next take, a correction lands one grant late, and a 100 us window that
holds only a few grants sees a whole packet's correction in the wrong gap (49.6% off at 1 Gb/s
in ``top_tx_adj_negative``). The wait keeps each correction in the gap of its own grant.

The head unit counts what a QP owes. For each class it notes the QP of the last take and the
number of its takes whose reports have not passed the check (``owed``, three bits,
saturating). A take of that QP adds one, a take of another QP restarts the count at one, and a
checked report for the QP takes one off. A report with ``len`` = 0 clears the count, because
the transport sends no report for a grant it drops. The count goes with the QP into its release
register and on into the buffer, and every fold there takes one off in the same way. A report
that belongs to an earlier visit of the QP can therefore end a wait one report early. Its own
correction is still folded, and the report it stood in for takes the schedule pipeline later,
which is exact in the books.

We fold a report wherever it meets its QP between the class head and the buffer's read stage:

* in the release register or the entry behind it, or in the cycle the QP enters them from
  the head register;
* in the arrival register of the buffer, which then stores the QP even when it would have
  passed straight on;
* in any entry of the buffer, waiting or not, except the entry being read in that cycle.

The buffer has ``WAIT_DEPTH`` = 64 entries in flops, 217 bits each (about 13,900 flops). An
entry holds the QP, ``base``, L, the interval, the seen total, the owed count and the sum of
the folded corrections, the stamp of its take, the cycle its wait runs out, its deadline,
whether a report has extended the wait, and a flag that says whether it still waits. We kept
the depth of the buffer that folded one report. On that version, with 40-cycle report delays
at the load of ``top_tx_adj_slow_class``, the buffer held 43 entries at most in the second
half of the run, and with 32 entries 1,151 QPs found it full and every rate tier fell far short
(the 1 Gb/s QPs by 96%). The wait now also holds QPs whose departure is near, which can only
add entries, and the deadline ends their waits within 176 ns of the departure. We have not
measured the occupancy of this version, so a smaller buffer is not argued here.

The sum is 16 bits wide, which holds two corrections of any size. A fold that would leave its
range is refused, and that report goes to the schedule pipeline instead.

A QP waits when it owes a report, its class is paced, the buffer has fewer than 60 entries in
use and its deadline has not passed. The wait ends at the first of:

* the check of the last owed report;
* ``WAIT_CYCLES`` = 96 cycles after the take, or ``WAIT_QUEUED_CYCLES`` = 64 cycles after a
  report of the QP accepted at the port while it waits, once per wait, which covers a report
  held in the input queue behind activations;
* the deadline, a few slots after the QP's departure.

The deadline keeps the wait from costing rate. It is the departure at ``L``, bounded from below
with the top four bits of the mantissa (at most 12.5% of the gap short) and in whole slots,
plus the class allowance less ``WAIT_SPARE_SLOTS`` = 4 slots, but no more than
``WAIT_LATE_SLOTS`` = 11 slots (176 ns). The four spare slots cover the way from the buffer
back to a head register (about 18 cycles), so a QP held to its deadline is still presented
inside its allowance and the floor gives it the time back at its next grant. At the reset
allowance of 256 ns the cap is what sets the deadline. It also bounds how long a due QP waits,
which the grant-gap rule of the interface specification (section Grants) counts from 64 cycles
after the QP is due. The deadline also
ends a wait that a queued report has extended. A QP whose deadline has passed when it arrives
does not wait at all. Its departure has passed as well, so the schedule pipeline puts it
straight on its eligible list. The buffer keeps 12 bits of the deadline slot, and a deadline
more than 1,024 slots ahead is stored as 1,024 slots, which the 96-cycle limit always reaches
first.

Entries whose wait has ended leave in rotation, one per cycle, ahead of the QPs that pass
straight on, as before. Two other settings were tried and not kept. A deadline of at most 9
slots with 5 spare made ``top_soak_1`` and ``top_soak_2`` fail their check that a loaded
unlimited class never goes two cycles without a grant. Letting the two streams take turns at
the leave port then passed ``top_soak_2``, but it halves the rotation's share while most
arrivals wait, and ``top_tx_adj_slow_class`` lost up to 5.9% at 10 Gb/s with it.

The head unit copies the buffer's 8-bit cycle stamp into the release entry at a take, or from
the class's note of its last take when a kept QP leaves later. A report accepted while its QP
is still in its head or release register extends no wait, and must reach the check within
96 cycles of the take, which it does unless the input queue holds it for about 90 cycles. In
``pacer_destroy_wait_late`` every report comes 93 cycles after its grant and 24 destroys stop
the schedule pipeline. The test checks every report that falls under the rule of the interface
specification (Backlog reports) at its check.

``top_tx_adj_slow_class_late`` is outside the report contract. Its transport reports every head
at 4,194 bytes and sends 162-byte packets, so every grant is corrected by -4,032 bytes, 40
cycles late. At 10 Gb/s the charged departure lies 3.3 us ahead, so each QP waits the whole
43 cycles for its report and comes back about 20 cycles after it. The QP is granted every 63
cycles against a gap of 43 and gets 6.85 Gb/s, as before.

Corrections through the schedule pipeline
-----------------------------------------

A correction reaches the schedule pipeline only when it does not meet its QP on the way back:
the QP is queued or in its head register, its wait has ended and it has left the buffer, or
the fold would leave the sum's range. There it is multiplied by the interval that the QP had
when its report was accepted. For an idle QP the amount is added to *d*. For a queued QP it
is added to a pending total in the schedule entry and to the departure copy read at the pop,
and it is sent to the pop stages and the head unit, which add it to the QP's *d* wherever the
QP is.
Every queued entry carries the total it has seen. When the QP comes back from its head
register, the schedule pipeline adds the part it has not seen (pending total less seen), so
each correction lands exactly once even when it crosses the QP on its way back. The head
register handles a correction for its QP as described under Corrections in the head. A QP
that leaves with a correction not yet charged carries it unseen, so the return applies it,
and such a QP does not go to the ring.

The report path reads the interval from its own copy of the interval table in the cycle it
accepts the report, and the interval travels with the correction through the input queue and
the activation FIFO. We do not read it in the schedule pipeline, because a correction can
wait there for many cycles and a rate rise that arrives meanwhile would shorten it, while the
reference departure *D* charges ``adj`` at the largest interval since the previous grant.
For example, in one run of ``pacer_proof_random`` QP 2 of class 0 reported empty with
+4,032 bytes one cycle before a rate rise. Charged at the new, shorter interval the
correction was worth 137 ns instead of about 1,045 ns, and the QP was granted 710.8 ns
before its departure. A simulation check in ``vg_pacer_report`` compares the interval that each correction carries
with a copy of the table taken at acceptance.

A correction can wait behind other activations and corrections for the time the interface
specification gives under Backlog reports, and a QP that sends short packets can be due again
well inside that time. For a negative correction that only costs the QP the chance of an
earlier grant. A large positive one would be overtaken by a grant that comes too early, which
is one whole packet early in the window rate (0.8% at 40 Gb/s with 162- and 4,194-byte
packets, ``top_tx_adj_positive``). So the report path lists every positive correction from
report stage 1 until one cycle after the schedule pipeline has sent it on, in a ring of 16
entries plus the two report stages, with its bytes. A head register does not present its QP
while the QP is on the list with a correction that may reach 128 ns at the QP's interval.
The head tests this without a multiply: with the mantissa at its top, ``adj x ivl`` is below
2^(msb + exp - 23) ns, where msb is the highest set bit of ``adj`` and exp the interval's
exponent, so a bit of ``adj`` at position 31 - exp or above may be large. A listed
correction is then at least 64 ns, and one that is not listed is below 128 ns. The
corrections leave the schedule pipeline in the order they entered the ring, so the ring frees
its oldest entry each time. A correction folded in the return path never enters the ring,
because it would never reach the schedule pipeline to free its entry. While such a report is
listed in the two report stages, its QP is in the return path, so the listing holds back no
head register.

The pending total and every amount sent on are 56-bit signed departure units. A single
correction can be as large as 16,383 bytes at the longest interval (31.25 kb/s), about 4.3 s
or 2^48 units. A 40-bit total holds only 8.4 ms, which a correction of 16,383 bytes passes at
any rate below about 15.6 Mb/s, and the wrapped amount moves the QP the wrong way
(``pacer_adj_slow``).

Issue share of the schedule pipeline
------------------------------------

Creates and destroys always issue first. When returning QPs and reports (activations and
corrections) both wait, a three-bit count of issued operations picks the winner. Reports go
first at counts 0, 3 and 6. When the report at the front is a correction and the report
issued before it was a correction too, they go first at counts 0, 2, 3, 4 and 6 instead.
Returns always have counts 1, 5 and 7, so they get at least three slots in eight and never
wait more than three slots in a row, and a report waits at most three slots for its turn.
The interface specification gives the bounds this leads to.

The share has to serve two loads that pull opposite ways. At a cold start of 8,192 backlogged
QPs (``top_tx_throughput_dcqcn``) the reports that follow the first grants queue in the
transport behind the 8,192 activations. Their head lengths are stale by the time they arrive,
so nearly every one is a correction that costs a slot. The report port takes one report per
cycle, the same as the grant rate, so this queue only shrinks while the corrections take
slots from the returns. With one slot in four for reports the queue grew for as long as we
ran the test. In ``pacer_share``, on the other hand, the transport floods one class with
activations of empty QPs (its corrections are mostly folded in the wait buffer). Each
activated QP has to go back through the return path before the class head can take the next
one. Once activations got one slot in two, they arrived faster than that class could take
them, and the first offer fell further behind as the test ran. We therefore hold activations
to three slots in eight and give the extra slots only to a run of corrections, which is what
the backlog after a cold start looks like.

We measured these shares with the rule changed in the RTL for each run. Only the last one is
in the repository. The grant rate and the reports waiting in the transport are those of the
window of ``top_tx_throughput_dcqcn``, and the worst first offer is that of ``pacer_share``
(limit 256 cycles).

.. list-table::
   :header-rows: 1

   * - reports go first
     - grants per cycle
     - reports waiting at the window's start and end
     - worst first offer (cycles)
   * - one slot in four
     - 0.7307
     - 23,690 and 43,637
     - 55
   * - three slots in eight
     - 0.6187
     - 12,209 and 21,284
     - 64
   * - one slot in two
     - 0.9741
     - 3,193 and 1,712
     - 4,570
   * - every slot
     - 0.9706
     - 1 and 1
     - 10,527
   * - three in eight, runs of corrections one in two
     - 0.8600
     - 8,755 and 2,264
     - 64
   * - three in eight, runs of corrections five in eight
     - 0.9024
     - 7,761 and 2,060
     - 64

Three further shares showed where the limits lie. Runs of corrections at three slots in four
gave no more than five in eight (0.9056). Raising activations to seven slots in sixteen, with
runs of corrections at fifteen in sixteen, gave 0.9696 and a worst first offer of 736 cycles.
Giving runs of either kind seven slots in eight gave 0.9846 with the queue drained before the
window, and a first offer of 593 cycles, because ``pacer_share`` sends its activations in
runs as well. Even with every report in time the test stays below one grant per cycle (0.9706
above, 0.9569 in ``top_tx_throughput_dcqcn_settled``), so the share cannot make it pass.

Calendar
--------

The fine level has ``CFG.cal_fine_slots`` slots of 16 ns (2,048, or 32.8 us). It holds two
families of sub-lists with the same layout. The insert family takes the schedule pipeline's
inserts and the cascade family takes the coarse level's cascades. Each family has its own slot
words, its own next and prev tables and its own append port, so a schedule insert and a
cascaded entry are placed in the same cycle and a cascade never holds up the schedule
pipeline. The two families share only the coarse level's append port. When a schedule insert
and a cascaded entry both go to the coarse level in one cycle, the insert goes first and the
cascade waits a cycle.

Each sub-list is a stack. An insert reads the slot word, pushes its QP in front of the next
sub-list in rotation and writes the word back. A slot word holds a valid bit and the front
QPN of each sub-list, 56 bits with four sub-lists. It is kept in two copies that are written
together: the insert copy, read by inserts, and the walk copy, read by the walk. A QP's own
next word holds its class and the QP behind it. The QP at the back of a sub-list names itself.
A push therefore writes only the new QP's next word, and the slot word holds neither a class
nor a tail. Entries of one slot and
sub-list leave newest first, which costs nothing because they all become due at the same slot
boundary.

A flop per slot and family says whether an insert has written the slot since the walk last
claimed it. The walk clears it when it claims the slot, and an insert or the walk that finds it
clear takes the word as empty. Words left from an earlier lap therefore need no lap tag, and
the words need no sweep after reset. A jump of the claim pointer after a timebase load clears
every flag.

The walk claims a slot once ``now`` has passed its end, reads both families' walk copies one
cycle later and queues up to two words per family. Each family has a cursor per sub-list, and
a cursor takes its sub-list of the oldest queued word of its family as soon as it is free. A
cursor reads the next word of each entry in turn and hands the entry out when the word is back,
so the walk reads one next word per entry. To keep one entry per cycle with room to catch up,
each family's next table is split into two banks by the lowest QPN bit. A cursor that goes on
to a next entry reads on one bank, and a cursor that starts a sub-list reads in the same cycle
on the other. The two walks and the two queues of entries that skip the slot lists are merged
onto the eligible lists' append port in rotation. A QP therefore never reaches the eligible
lists before its slot has fully passed.

Inserts whose slot has already passed, and every QP of an unlimited class, skip the slot lists
and go straight to the eligible lists. The fine ring covers the 2,048 slots from the walk's
claim pointer on, not from ``now``. An insert 2,048 or more slots past the claim pointer goes
to the coarse level even when it lies less than 32.8 us ahead of ``now``. Measured this way,
an insert never lands on a slot index that the walk has still to claim for an earlier lap,
where a lagging walk would release it 32.8 us early. In ``pacer_walk_lag_ring`` a crowd of
4,000 QPs whose departures close up keeps the walk up to 381 slots behind ``now`` while QPs
are placed 32.3 us ahead, and no QP leaves the calendar before its slot has passed.

A coarse slot spans half the fine ring (1,024 fine slots, 16.4 us), and there are
``CFG.cal_coarse_slots`` of them (64, about 1 ms). Coarse tails and valid bits are in flops,
so an append takes one cycle, and the heads are in a table with one entry per slot and
sub-list. Each coarse slot turns through its sub-lists on its own, so their lengths differ by
at most one. Coarse slot *j* is cascaded once the walk's claim pointer has reached the start of
slot *j* - 1, which is the first moment the fine ring covers all of *j*, and leaves half a ring
of lead time (16,384 ns, 5,456 cycles). No append can reach the slot in that time, because an
entry of slot *j* lies inside the fine ring by then and an entry beyond the horizon goes to
slot *j* - 1.

The cascade reads the slot's heads, one sub-list per cycle, and starts its cursors in cycle 6,
counted from the cycle of the first read. The chase serves a cursor that has a next entry
before one at its tail, so every next read starts early and the cursors hand out one entry per
cycle to the end of the slot. Each entry goes, with its slot from the coarse link word, to the
cascade family's append port. The last of n entries reaches that port in cycle n + 7, so a
cascade of n entries takes n + 8 cycles and fits its lead time for n up to 5,448. A simulation
check in ``vg_pacer_coarse`` holds every cascade to this figure, except one that the fine
level held back. In ``top_tx_throughput_dcqcn_settled``, with cascades of up to
1,612 entries, every cascade took exactly n + 8 cycles. An entry still beyond the ring
goes back to the last coarse slot of the horizon. That recirculation only happens beyond the
coarse horizon and does not touch the schedule pipeline.

A destroy never stops the walk or a cascade. It leaves a calendar entry of its QP where it
is and marks the QP stale in the place table of ``vg_pacer_destroy``. The cascade drops a stale
entry rather than hand it to the fine level, and the eligible lists' append drops one that the
walk brings. Either drop clears the mark. The calendar keeps no prev words, because nothing
unlinks from it. Every coarse slot is cascaded once per lap of the coarse ring, and an entry
beyond the horizon comes round at the last slot, so a stale entry is gone at most 64 coarse
slots (1,048,576 ns) after its destroy, as long as the walk keeps up with ``now``. For example,
a QP at 1 Gb/s with 4 KB packets that is destroyed just after its grant has its entry about
33 us ahead in a coarse slot. The cascade drops it 1 to 17 us later, when that slot is
cascaded, and a create of the same QPN completes then.

Eligible lists and prefetch
---------------------------

Each class has ``CFG.sublists`` doubly linked eligible sub-lists with heads and tails in
flops, so an append takes one cycle. The pop engine picks one class per cycle in rotation,
among classes with a free prefetch entry and a sub-list that is not waiting for a read, and
reads the next pointer, the departure copy, the interval and the head length of the popped QP.
A class whose prefetch queue is empty with no pop in flight goes before the others, because
its head is about to fall idle while a class with entries queued (or a paused class filling
its queue) can wait.
Two cycles later the entry is pushed into the class's prefetch queue. The credit loop (pop,
push, load, free) is four cycles, so four entries would cover one grant per cycle if the
class had every pop. It does not, because one pop per cycle serves all eight classes and a
class that still holds entries waits its turn in the rotation. Each queue therefore has
``CFG.prefetch_depth`` = 8 entries, and the pop engine fills them in the cycles in which it
would otherwise have nothing to do. A class taken five or six times in a row then still
finds its next QP queued (see Open issues). A popped QP whose head length has become zero
still goes through the prefetch queue and is sent back as idle by its head register.

The eligible lists are doubly linked, so a destroy takes its QP out of its list in one unlink
of five cycles. The first cycle reads the QP's next and prev words, which land in the third
and name the class and sub-list. The fifth mends the neighbours, or the list's head and tail
when the QP is at an end. Appends wait throughout. Pops wait in the first and third cycles,
when the unlink owns the next table's read port or its output, and in the fourth and fifth
only the list being mended waits. A pop of that list issued in the second cycle lands its new
head in the fourth, so the mend in the fifth still sees whether the QP has become the head.
From the flush until the destroy completes, the pop engine skips a sub-list whose head is the
destroyed QP, and a pop of that QP already in flight is not pushed into the prefetch queue.

Head loop
---------

The class head register holds the QP, its length, interval, the low bits of *d* and the gap
``L x ivl``. Prefetch entries carry a gap multiplied at push, so a freshly loaded QP can be
granted again in the next cycle. A QP is presented (``head_valid_o``) when its slot has
passed, or at once in an unlimited class. Once the arbiter shows it at the port
(``offer_i`` with ``take_tc_i`` naming the class), the head and its valid stay until a take,
a pause of the class or a destroy of the QP. A head that is valid but not shown, because
another class holds the port or its own class is paused, is judged again in every cycle, so
it drops when a length change or a mode change makes it not due. This keeps a QP that waited
at the head of an unlimited class from being granted early after the class is paced again,
and keeps a head that waited behind other classes from showing a length that a newer report
has replaced. Both outputs depend only on the head's own registers, so no input port of the
pacer reaches ``head_valid_o`` or ``head_o`` in the same cycle, and ``offer_i`` and ``take_i``
act at the clock edge. ``head_valid_o`` is the OR of the held flag with an AND of single-bit
registers and short tests of the head's length and pending correction, with no compare of
the departure with ``now`` in front of it (the registered slot test is described below).

.. list-table:: Re-grant of one QP at 400 Gb/s with 162-byte packets
   :header-rows: 1

   * - cycle
     - head register
     - arbiter
   * - T
     - presents q, slot of *d* has passed
     - take of class c
   * - T
     - forms ``d + gap`` and ``(now - allowance) + gap`` on the low 35 bits beside the
       compare of *d* with the floor, which picks one as ``d'``, and decides to keep q
       because no other QP of the class waits
     -
   * - T+1
     - holds ``d'``; presents q again if the slot of ``d'`` has passed
     - take
   * - T+2
     - same again
     -

A gap of 3.24 ns advances *d* slightly faster than the 3.003 ns clock, so q runs ahead of
``now`` and stops at each slot boundary until that slot has passed, which gives exactly the
configured rate. The take adds the charge register rather than the gap itself (see
Corrections in the head), which holds the gap plus any small positive correction waiting to
be charged. If the charge is not yet valid at the take (the interval has just changed), the
take stores ``base`` and adds the charge in a later cycle, and q is presented again only
after that.

The take path has to fit in one cycle together with the keep, ring and release decision
that follows it. The two sums and the compare with the floor run side by side, and the two
compares that decide whether the QP is near enough its schedule for the ring (one from *d*,
one from the floor) run beside them too. None of them is 64 bits wide. The head keeps only
the low 35 bits of *d* (19 bits of nanoseconds and the 16-bit fraction) in ``head_near``,
and ``vg_pacer_near`` does the loop's arithmetic on those bits with the low bits of the floor,
``now`` and the gap. Two times less than 2^18 ns (262 us) apart are ordered correctly by the
sign of the difference of their low bits, so the head keeps *d* within that distance of the
floor:

* In every cycle that nothing else writes ``head_near``, the head raises it to the floor. A
  QP waiting in its head, paused or alone and slow, therefore falls no further behind
  ``now`` than the allowance (at most 65,535 ns).
* A taken QP stays in the head only while its gap is below 2^16 ns, which covers 4 KB
  packets at 1 Gb/s. A QP is only taken once its slot has passed, so ``d'`` ends up less
  than 2^16 ns ahead of ``now``. A QP with a larger gap goes back to the schedule pipeline
  after every grant. Its way back takes about 18 cycles, far less than the gap, but a late
  correction then finds it in the calendar, the case described under Open issues. The
  window rate is specified from 1 Gb/s, where a 4 KB packet's gap (33.5 us) still lies
  inside the range.
* A correction is kept in the head only while the pending amount is smaller than 2^16 ns
  either way and *d* is less than 2^16 ns past the floor. Otherwise the QP leaves with the
  correction unseen and the fold in the schedule pipeline applies it. A pending amount
  added to ``head_near`` is clamped at the floor, so negative corrections back to back
  cannot walk *d* out of the range (design review, row 23, ``pacer_adj_burst``).
* A loaded departure more than 2^16 ns behind the floor is loaded at the floor, and one
  2^16 ns or more past the floor makes the QP far (``head_far``), described below.

*d* then stays within 2^18 ns of both the floor and ``now``, also across a change of the
allowance by up to 65,535 ns in one cycle.

A QP is presented when the slot of its own departure has passed. With an allowance below
one slot the floor can lie in the slot of ``now``, and a raised departure would wait for that
slot. The head therefore remembers that the slot of the QP's departure has passed
(``head_passed``) until a take, a positive correction or a deferred charge writes a new
departure, and a loaded departure close behind the floor keeps its own bits instead of being
raised at the load. A negative correction keeps the flag, because it only moves *d* earlier.

The slot test itself is registered (``slot_due``, which equals ``head_passed`` or the head's
slot against ``now``). In every cycle we compare each value that ``head_near`` can take next
(its own, the floor, the raised departure, both sums of a take, the sum of a correction and
the fronts of the prefetch queue and the ring) with the value ``now_dep`` takes next, which is
the registered timebase's own input, and the branches that write ``head_near`` and
``head_passed`` pick one result. A sum ``a + b`` is tested in one carry tree as
``{now, ones} - a - b``, whose upper bits are exactly the slot of ``now`` less the slot of
``a + b``, so no compare follows the sum. The presented head is the same in every cycle as
with the compare after the register, and ``p_slot_due`` checks the register against that
compare wherever a near QP is held.

A QP that leaves takes a full 64-bit departure to the release register or the ring. Its
upper 29 bits are those of the floor moved by the carry out of the low bits: the borrow of
``head_near - floor`` for *d*, and that borrow plus the carry of the sum for ``d'``. The full
departure is therefore a choice among the floor's upper bits and their increments, formed
beside the loop. For example, with the floor's low bits at 0x7_FFFF_FFF0 and its upper bits
at 0, a ``d'`` whose sum carried out with low bits 0x10 gets upper bits 1.

A take with a stale gap defers its charge. ``head_near`` holds ``max(d, floor)`` and
``add_pending`` is set, and the charge is added once it is valid and below 2^16 ns. Otherwise
the QP leaves with the granted length and the return path charges it. A deferred base is not
raised to the floor, because the charge must be added to the base of its own take.

A far QP keeps the departure it was loaded with in the head register. It is never due
outside an unlimited class, so it leaves as soon as the release register takes it, and the
calendar holds it until its slot. In an unlimited class it is presented and leaves at its
take, because ``d'`` would stay far. Once the floor passes a far departure the QP becomes
near, at the floor. Only the compare of the far departure with the floor is 64 bits wide,
and it feeds only the release and the far flag.

In simulation a 64-bit model of the head's departure takes every update that ``head_near``
takes. Assertions compare it with the rebuilt departure of a near head, with every ring entry
written and with every released base (``p_near_model``, ``p_ring_model``,
``p_release_model``). The model runs in every simulation of the pacer and is left out of
the proofs.

The gap register follows the head two cycles behind. The first stage forms two partial
products of the length with the halves of the mantissa, and the second adds them and
scales. ``gap_len`` and ``gap_ivl`` record what the gap was computed from, and the gap is
used only while they match the head (``gap_ok``). A gap loaded with its QP stays until the
pipeline has caught up with the new head. A second multiply of the same shape follows the
newest report for the head's QP from its issue into the report path (stage 0), in three
register stages (length, partial products, scaled gap), so its gap is ready in the cycle of
the report's length update (``gap_snoop``) and is kept a cycle longer for the cycle the length
becomes pending in the head (``gap_new``). The switch to that length then also switches the
gap, and the next take can charge it. A switch to the length the head already holds keeps
the gap it has. The second multiply takes the interval of whichever QP holds the head, so
for a QP loaded while its report is in those stages it pairs the QP's length with the
previous QP's interval. A switch to that product would leave the head without a valid gap, and the next
take would send the QP back through the schedule pipeline. ``p_switch_keeps_gap`` checks
the rule. The charge keeps the length and interval of the gap it was built on
and is used only while they match the head. The class mode and static interval are taken one
cycle late into ``mode_q`` and ``class_ivl_q``, because they come from the register block
and would otherwise sit in front of the multiply. A change of either marks every queued gap
of the class stale.

At a take, the head keeps its QP only while nothing else of the class waits (prefetch queue,
a ring entry whose slot has passed, or a non-empty eligible list). Otherwise the QP goes to the
ring, if its gap is below 32 ns, the ring has room and fewer than 19 other QPs of the class
wait, or
back to the schedule pipeline, and the next QP is loaded in the same cycle. Two refinements
keep the head from falling idle for a cycle:

* If nothing can be loaded in the take cycle (the prefetch queue and the ring are empty and
  the waiting QP is still on its way from the eligible list), the QP stays. Leaving would
  only leave the head empty for a cycle and then load the same QP from the ring. The kept QP
  owes its turn (``owes_turn``), so once the waiting QP can be loaded, in a cycle in which
  the arbiter does not show the head and the release register has room, the kept QP leaves
  and the waiting one is loaded. A kept QP that the arbiter shows before then is still
  granted again.
* A QP with a gap of 32 ns or more does not stay for a ring entry whose slot has not passed.
  It goes back to the schedule pipeline and the ring entry is loaded at once, since the slow
  QP would not be due in the next cycle anyway.

A QP that goes back to the schedule pipeline enters its class's release register. The eight
release registers are drained into the wait buffer one a cycle in rotation, and each has a
second entry behind it, so a class taken on two cycles in a row can hand over both QPs while
the rotation serves other classes. If both entries are still full at a take, the QP goes to
the ring instead (``ring_spare``), even when the class is crowded and even when its gap is
32 ns or more, and the next QP is loaded in the same cycle. The entry counts the QPs ahead of
it as any ring entry does, so the QP still takes its turn. A gap of 32 ns or more does not
fit the entry's gap field and is stored as not valid, and the head works it out again after
the load, as for a stale gap. This needs a ring entry free, a charge that fits the head, no
correction held and a count of QPs ahead that fits the entry's field, which holds as many
bits as the class's count of waiting QPs.

Only when the ring cannot take it does the QP stay in the head for that cycle, with its
grant charged as for a kept QP. It is then marked leaving (``leaving``), which makes it not
due, and it leaves in the first cycle its release register has room, with the next QP loaded
in the same cycle. Presenting it again instead would grant it ahead of the QPs waiting in its
class. A head that would leave without a take (a stuck QP, an empty one, or one not due while
a candidate waits) is marked in the same way when the register is busy.

For example, class 3 is taken in cycles 100, 101 and 102 while the rotation serves four
other classes. QP A enters the release register in 100 and QP B the entry behind it in 101.
In 102 both are still full, so QP C goes to the ring with a count of the QPs waiting ahead of
it, and the next QP of the class is loaded in the same cycle. Had the ring been full, QP C
would have stayed in the head, not shown in 103, and left in the cycle the rotation picks
class 3.

At full backlog every take of a crowded class needs a way out of the head. The release
registers drain one QP a cycle over all classes, and the return path behind them waits on
the schedule pipeline whenever reports take its slots, so it cannot take a QP in every
cycle. In ``top_tx_turns_release_busy`` (20 QPs in each of eight classes) the rotation found
no room in the wait buffer in 1,215 of 100,000 cycles, and with only the release registers,
63,814 of 99,992 takes found both entries full. With the ring taking those QPs, 1,621 takes
went to the ring and 4 stayed in the head as leaving QPs (counted with a temporary probe in
the simulation, not kept).

A leaving QP remains possible when the ring is full or cannot hold the QP. Hiding every
such QP can leave the port idle while the return path is backed up, so the head unit lets
leaving QPs be presented when at most one other class showed a head
in the previous cycle, or when no class was taken in it (``leaving_shown``). A take removes
at most one head a cycle, so two heads shown in one cycle leave at least one for the next.
The second case covers heads that the arbiter cannot grant, such as those of a paused class,
which the head unit does not see. A leaving QP once shown stays valid until its next take
(``leaving_seen``), since the arbiter may have picked it. Such a QP can be granted again ahead of the QPs waiting in its class, as described under
Open issues. Both flags are registers, so ``head_valid_o`` still comes from registers.
``p_turn_owed`` checks that a QP kept at a take while another QP of its class waited to be
loaded is not shown again otherwise, and ``p_leave_at_room`` that a hidden leaving QP leaves
when its release register has room.

The registered selection of the arbiter turns every idle cycle of a head into a lost cycle of
the class. In the case of one 300 Gb/s QP among 81 QPs at 1 Gb/s with 162-byte packets, the
slow QPs fall due together once per 1.3 us and the fast one must catch up within the
allowance. Each idle cycle adds to its lag, and lag beyond the allowance is rate lost for
good.

A length update for the head's QP (report stage 3) is applied at once when the arbiter does
not show the head in that cycle (``snoop_switch``). Otherwise it is taken as pending and
applied at the next take, or in the next cycle in which the arbiter does not show the head.
The head may still present the old length in the first cycle it holds the pending length, and
from the second it presents nothing new until the length is applied. A head that waits behind
other classes therefore switches its length without falling idle. Taking the pending path
there would hold it for a cycle at every late report of its QP, and the reports of a class's
last turn arrive one every cycle or two, so the head would show nothing in every other cycle
and the arbiter would skip the class whenever its turn fell in such a cycle. A QP waiting
behind the kept QP would then lose a whole round of the port. A pending length, a deferred
charge or a correction being added in the same cycle leaves the update to the pending path.
A report that passes straight through the input queue is pending in the head four cycles
after its acceptance, so a new length applies to every grant presented from six cycles after
it. A report that waits in the input queue (behind a create or destroy, or while the
activation FIFO is nearly full) would arrive later than that. The report path therefore lists
every report from five cycles after its acceptance until its length is pending in a head
(the queue entries, report stages 1 and 2 and the length update, ``late_o``), and a head
whose QP has a listed report of another length presents nothing new (the late compares
into ``report_hold``). For example, a report that waits three cycles behind a
destroy reaches the head's pending register in cycle 7 after its acceptance, and the hold
covers cycles 6 and 7. Apart from that, a small change holds nothing back while it is in the
report path. The transport reports after every grant, so a QP granted on
consecutive cycles is charged the stale length for a few packets, and the difference arrives
later through ``adj``, which is charged as described below. A large change, whose bytes may
reach 128 ns at the head's interval by the test used for corrections below, holds a new
presentation from report stage 1 until the length is in place. Its correction would be large too, and a QP that shares its class leaves its head after the
grant, so the correction would meet it in the ring or the calendar. In
``top_tx_adj_positive`` (162- and 4,194-byte packets at 40 to 80 Gb/s) that hold keeps the
stale grants at 49. Without it there were 2,858, and the QPs that share their class with
seven 1 Gb/s QPs were 0.65% off at 50 Gb/s. Reports that repeat the current length, which is
the usual case, do not mark the queued gaps stale.

None of these holds compares anything with the report path in front of ``head_valid_o``. In
every cycle the head compares the report leaving the input queue, report stages 1 and 2 and
the positive corrections on their way (large ones hold the head as well, see below) with the
QP, length and interval it will hold in the next cycle, and registers the result
(``report_hold``). The report leaving the input queue is in stage 1 in the next cycle, so the
hold starts in the same cycle as when the compare sat in front of the output. The path from
the report port to that register is a port-to-register path. The pending length is compared
with the head's length the same way (``len_differs``, ``len_big``). For a head that loads a new
QP, the compare takes the loaded entry instead, and for a take that switches the length, the
new length. Each of these candidates (the head's own length, the pending length, the snooped
length, the front of the prefetch queue and the front of the ring) has its own compares, and
the take decision and ``load_ring`` only pick a result, because both are settled late in the
cycle.

Corrections in the head
-----------------------

A correction for the QP in the head register is snooped from the schedule pipeline and
added to one of two pending amounts by its sign, which ``vg_pacer_charge`` keeps with the gap
and the charge. What happens next depends on its sign and size:

* A positive pending amount below 128 ns is charged at the next take. The take adds the
  charge register to ``max(d, floor)``, and the charge holds the gap plus that amount. The
  head keeps presenting its QP meanwhile.
* A positive pending amount of 128 ns or more is added to ``head_near`` in the next cycle
  without a take, and the head presents nothing new until then, as a large correction on its
  way through the report path also holds it.
* The negative pending amount is added to ``head_near`` in the next cycle without a take,
  clamped at the floor, ahead of a positive one. It holds nothing back, since it only makes
  the QP due earlier. A take in between leaves it for the departure after that take.

The charge is worked out one cycle ahead, so the take adds two registers as it did with the
gap alone. In every cycle each outcome of the cycle (a take that charges, an add of a
pending amount, a length switch, nothing) has its charge and its pending amounts formed from
registers beside the others, and the take only picks one of them. ``charge_used`` records
the part of the positive pending amount that the charge holds, so a take that charges it
leaves the rest pending, and a correction snooped in the take's cycle joins the next charge.
Keeping the signs apart means the rest after a take is never negative, so the charge of the
rest is one sum with no choice on its sign. A
correction reaches the charge two cycles after its snoop, as it used to reach ``head_near``,
so a take from then on charges it in the departure that follows.

A correction charged one grant late moves a 100 us window by at most its own amount, so
128 ns is below the 0.5% tolerance of a window at every rate. A large one cannot wait: at
1 Gb/s with 4 KB packets a correction of -4,032 bytes is 32 us, and charged at the next take
it put whole packets into the wrong window (49.6% off in ``top_tx_adj_negative``). That is
why a negative correction moves the departure at once and a large positive one holds the
head. Take one QP at 400 Gb/s with 162- and 226-byte packets alternating
(``top_tx_alt_alone``). It is due every 1.1 to 1.5 cycles, so nearly every grant carries the
length before it, and its report corrects it by +64 or -64 bytes (about 1.3 ns) a few cycles
later. When the head held its QP for every length report and every positive correction on
its way, the QP was presented in 28,181 of 154,983 cycles it sat in its head and got
86.1 Gb/s. Now it is presented whenever its slot has passed.

The ring (19 entries per class) gives a fast QP a short way back. A ring entry records how
many QPs of its class were waiting ahead of it and is preferred over the prefetch queue only
after that many prefetch loads, so it takes its turn and does not jump the queue. The count
covers the eligible list, the prefetch queue and the QPs of the class on their way back
(``returning``). The eligible list counts a popped QP until it leaves the pop stages, in the
cycle the prefetch queue takes it, so no QP drops out of the count between the two. A QP that
leaves its head register with backlog adds one to ``returning``, and every append to the
class's eligible lists takes one off. Activations take it down too, and a QP that empties or
is destroyed on its way back leaves it one too high, so the count is not exact. Neither error
can stop a QP for long. A ring entry is still loaded whenever the prefetch queue is empty, and
for the keep decision a ring entry whose slot has passed counts as waiting whatever its count
says.

An unlimited QP that takes the long way through the schedule pipeline is granted again 20
cycles after its take at the earliest. When N QPs of a class take turns, each is granted once
in N cycles. Below 20 QPs, every QP except the one in the head must therefore wait in the
ring, and from 20 QPs on every QP can take the long way. A QP goes to the ring only while
fewer than 19 other QPs of its class wait, counting the ring entries (``CROWDED_AHEAD``, equal
to the ring's depth). A QP that is not crowded then always finds room in the ring, and a QP
that is crowded comes back before its next turn. The head registers this test a cycle ahead
from the counts of the next cycle (``p_crowded`` checks the register against the count), so
no adder sits in front of the take decision. A QP that finds its release register busy is
the exception and may go to the ring with more QPs ahead (see Head loop). The ring stores the
gap narrow (21 bits) and the count as wide as the class's count of waiting QPs (15 bits at full
size), and ``p_ring_narrow`` checks that both fit. Each entry holds 206 bits. The wider count
adds 1,520 flops over the eight rings and a 15-bit zero test in front of each entry's due
flag, on the way from the ring to the load.

Both the depth and the exact count are needed. With 16 entries, 18 unlimited QPs split into 16
that go round the ring every 18 grants and 2 that come back only after 20, and 447 of 2,983
runs of 18 grants missed a QP. With 19 entries but without the popped QPs in the count, a QP
that saw one or two QPs fewer than were waiting went to the ring, and its entry was loaded
ahead of them: 24 QPs got 124 to 126 grants each and 2,701 of 2,977 runs of 24 grants missed
one. Now 2 to 40, 48 and 64 unlimited QPs, 2 to 36, 48 and 64 static QPs at 400 Gb/s and 8
DCQCN QPs take turns in 3,000 cycles, and no run of as many grants as there are QPs misses a
QP.

While the walk lags more than two slots behind ``now``, QPs ahead of a ring entry may still
sit in passed slots that no count covers, so the ring is then open only to QPs within 64 ns
of their schedule.

Prompt count
------------

Each class head keeps a prompt count and drives ``head_prompt_o`` from a register that is set
while the count is above zero (interface specification, sections Pacer and Arbitration). When
a QP that waited reaches the prefetch queue from its eligible list, or falls due in the head
register or ring, the count is raised to the QPs the class holds in its prefetch queue, ring
and head register, itself included, if that is more than the count left. Every take of the
class counts one off, kept-head grants included. A QP kept in its head or ring ahead of its
departure is counted as well, which can only keep the class prompt longer.

A QP waited when one of the following happens in a paced class:

.. list-table::
   :header-rows: 1

   * - event
     - how the head sees it
   * - appended to an eligible list by a fine family's walk, or from the cascade family's
       straight path
     - ``list_prompt_i`` beside ``list_append_i``, from the queue that ``vg_pacer_fine``
       picks
   * - its slot passes in the head register after a cycle in which it had not
     - the passed flag rises without a take or departure change in between, or the QP is
       taken in that cycle
   * - its slot passes in the ring after its first cycle there
     - a waiting bit per ring entry, reported a cycle late if the entry is still queued

The insert family's straight path feeds QPs whose slot had passed when the schedule pipeline
placed them, so they set nothing, and neither does a QP of an unlimited class. Everything that
the coarse level cascades was placed ahead of its departure, so a cascade that arrives after
its slot still counts. A ring entry loaded into the head before its slot passes is left to the
head, which treats the load as a cycle in which the QP had not reached its slot.

A QP appended to its list is followed by one of two trackers (``prompt_pos``), its place in
the list, which every push to the prefetch queue moves up by one and which is clipped to the
list's length (a destroy can unlink entries ahead of it). Slow QPs of one class often fall
due together, so two are followed. A third waiting QP takes over the tracker of the one ahead
of it, whose place its own count then covers.

The count is set from registers only. An arrival or due event is registered together with its
target, and the count takes the larger of the target and what it has left in the next cycle,
so the flag rises three cycles after the event. The target is the QPs held in the cycle of
the push (or of the due event), with the arriving QP, less a take in that cycle that moved
its QP out and less the takes after it. A kept head granted again in the cycle of the push
stays ahead of the QP, so that take is not counted off. Counting it let the count reach zero
before the QP reached its head, and the QP then waited for its class's turn (65 cycles late
at 1 Gb/s beside eight busy classes, 0.54% on one window). Leaving every take of that cycle
uncounted instead kept classes prompt one take longer and broke the turn rule under load
(waits of 64 to 68 cycles in three seeds). Setting the count straight from the arrival compare put the wide list
compares in front of it (-195.9 ps into ``prompt_count`` in the pacer's synthesis). A QP
that leaves without a take (emptied or destroyed) is not counted off, and the count
then runs out at the class's next takes.

The class head asserts that the flag equals the count above zero, that the count leaves zero
only at an event, and that it moves only by a take otherwise. ``pacer_prompt`` checks the flag
against the waits of the testbench's model (Unit testbenches, section Pacer).

Runs without a grant
--------------------

A QP reaches its head register some cycles after its slot has passed, and a class that has
nothing else due shows no head in the meantime. From the cycle in which ``now`` passes the
end of the slot, the walk claims the slot, reads its words two cycles later, and a cursor
reads the entry's next word and hands it out two cycles after that. The merge onto the
eligible append port can add up to three cycles, and then the pop, the push into the prefetch
queue and the load take four more before the head presents the QP. A QP that leaves its head
register due again comes back about 18 cycles later (see Pipelines). Most runs of more than
two cycles in the soak are this latency. A QP appended to an empty eligible list, for
example, is presented four cycles later. It costs no rate, because the floor
``now - allowance`` gives a late QP its time back at its next grant.

Once a class has held a due QP for some cycles, these are what still leave the port without a
grant:

.. list-table::
   :header-rows: 1

   * - cause
     - cycles
     - where
   * - the arbiter's selected class loses its head while another class shows one
     - 1
     - arbiter, which registers its selection
   * - the class's prefetch queue ran dry while QPs wait on its eligible list (after a run of
       grants to the class, or after a destroy)
     - up to 4 (pop, push, load, present)
     - pop engine
   * - a take with a stale gap after a length or interval change
     - 2
     - head register, whose gap follows the head two cycles behind
   * - a correction for the head's QP is held
     - 1
     - head register
   * - the head holds a QP that is not yet due (kept at a take when nothing could be loaded),
       a due QP has since reached the prefetch queue, and both release entries of the class
       are still full
     - until the return path picks the release register (up to 5 seen)
     - head register and return path
   * - the head holds a leaving QP (taken while both release entries of the class were full
       and the ring could not take it)
     - until the return path picks the release register, and one more for the load
     - head register and return path
   * - a report changes the head's length
     - about 4 from the cycle after the report leaves the input queue, more with reports back
       to back
     - head register (hold described under Head loop)
   * - a positive correction for the head's QP is on its way
     - until the schedule pipeline has sent it
     - head register
   * - a destroy of a QP on an eligible list
     - the unlink holds every pop for two cycles and the QP's list for two more, so a class
       whose prefetch queue runs dry meanwhile loses up to 4 cycles to the refill
     - eligible lists
   * - the walk lags behind ``now``
     - as long as the lag
     - walk

The bound in the interface specification (Grants) counts the first five. It excludes reports
and commands by their windows, and it allows for the walk by counting a QP as waiting only
once every QP that could be handed on ahead of it has had its turn.

Two causes were design faults and are gone. The arbiter dropped its selection in a cycle in
which no class had a head, so a head that came back in the next cycle waited one more cycle
for the registered decision. It now keeps the selection (Transmit arbiter, Each cycle). The
pop engine served classes in plain rotation, so a class whose prefetch queue had run dry
could wait up to seven cycles behind classes that were filling theirs, paused classes
included. It now serves a dry class first, so the refill takes at most the four cycles of
the table. The soak seldom showed the second case (four cycles in three seeds).

We counted runs in the three soak seeds with a monitor on the pacer's own state, which is not
kept in the repository. A cycle counted when the transport was ready, no CNP request was
presented, and an unpaused class held a QP that the pacer itself took as due: on an eligible
list, in a pop in flight, in the prefetch queue, or in the ring or head register with its
slot passed. "Aged" counts only QPs due for at least 8 cycles there, and "other" leaves out
runs in which a report hold or a destroy took part. The soak's traffic follows the block's
grants, so a seed does not replay the same traffic after a change, and the totals below move
with the traffic as much as with the RTL. The cause counts do not: cycles lost to the
dropped selection went from 2,078, 3,557 and 9,359 to 38, 17 and 28.

.. list-table:: Runs without a grant in ``top_soak_1`` to ``_3`` (runs over 2 cycles / longest)
   :header-rows: 1

   * - seed
     - RTL
     - counted cycles
     - cycles without a grant
     - DCQCN
     - static
     - unlimited
     - classes of mixed modes
     - aged, other, longest
   * - 101
     - before
     - 501,884
     - 26,798
     - 868 / 11
     - 48 / 9
     - 494 / 13
     - 324 / 33
     - 8
   * - 101
     - after
     - 520,352
     - 58,690
     - 3,273 / 11
     - 611 / 9
     - 86 / 9
     - 1,566 / 46
     - 4
   * - 102
     - before
     - 523,369
     - 42,882
     - 2,052 / 38
     - 109 / 9
     - 87 / 10
     - 589 / 31
     - 5
   * - 102
     - after
     - 531,348
     - 33,689
     - 1,062 / 24
     - 77 / 8
     - 134 / 10
     - 342 / 17
     - 4
   * - 103
     - before
     - 525,102
     - 78,034
     - 3,588 / 16
     - 1,012 / 23
     - 340 / 10
     - 2,579 / 34
     - 4
   * - 103
     - after
     - 511,733
     - 43,864
     - 2,289 / 19
     - 86 / 9
     - 273 / 9
     - 1,222 / 24
     - 6

The runs of 4 and 5 cycles in DCQCN classes are the latency above (a QP that reaches an
empty eligible list). The longest aged runs that were neither report holds nor destroys were
a dry prefetch queue refilled behind a lost arbiter cycle (4) and a head that could not hand
back its kept QP for five cycles (6). The longest runs overall came from destroys (46, 24 and
24 cycles after the change). The bound at the ports in the interface specification has not
been run as a check.

A correction reaches the prefetch and ring entries one cycle after its snoop, because an add
does not fit behind the fan-out of the snoop to every entry of every class. In the snoop's
cycle each class only finds the live, occupied entry that holds the QP (``pf_match``,
``ring_match``). In the next cycle one adder per class adds the registered amount
(``adj_late_amount``) to that entry's departure and seen total. An entry loaded in that cycle
takes the late correction into its pending amount together with any correction snooped in
the load cycle. An entry pushed in the snoop's own cycle is not matched, because the pop engine
has already added the correction, and a head with a correction pending for its QP, or one
arriving, does not go to the ring.

Tables
======

All per-QP tables except the destroy's place table are ``vg_ram_1r1w`` (two-cycle registered read,
a same-cycle read returns the old entry). A table read by two pipelines is kept in copies that
are written together. Every family of linked lists keeps its link tables in one
``vg_pacer_list``, which also writes the links at an append and, for the eligible lists, runs
the destroy unlink.

.. list-table::
   :header-rows: 1

   * - table
     - bits
     - written by
     - read by
     - per grant
     - per event
   * - schedule
     - 125: created, class, linked, *d* (64), pending correction (56)
     - schedule pipeline
     - schedule pipeline
     - 1 read, 1 write at the return
     - activation, correction, create, destroy: 1 read, 1 write each
   * - interval, copy A
     - 22
     - ``ivl_i`` (rate, create)
     - schedule pipeline
     - 1 read at the return (unused)
     - 1 write per rate change
   * - interval, copy B
     - 22
     - ``ivl_i``
     - pop engine
     - 1 read at the pop
     - 1 write per rate change
   * - created flags, report path and schedule pipeline copies
     - 1
     - creates and destroys, the reset sweep
     - report path check, schedule pipeline
     - none
     - report, create, destroy: 1 read in the report path; activation, correction, create,
       destroy: 1 read in the schedule pipeline; create, destroy: 1 write each
   * - head length, copies A, B, C
     - 18: created, class, length
     - report path
     - A report path, B schedule pipeline, C pop engine
     - B 1 read at the return, C 1 read at the pop
     - report, create, destroy: A 1 read, all 1 write
   * - departure copy
     - 120: *d* with the pending corrections (64), pending total (56)
     - schedule pipeline
     - pop engine
     - 1 write at the insert, 1 read at the pop
     - correction to a queued QP: 1 write
   * - fine slot word, insert and walk copies, one pair per family
     - 56 (four sub-lists of a valid bit and the front QPN)
     - the family's inserts
     - insert copy by inserts, walk copy by the walk
     - insert copy 1 read and both copies 1 write per fine insert, walk copy 1 read per slot
       (every 16 ns)
     - none
   * - slot flags
     - 1 per slot and family, in flops
     - set by the family's inserts, cleared by the walk's claim and by a pointer jump
     - inserts and the walk, with the slot word
     - with the slot word
     - none
   * - fine next (two banks by the lowest QPN bit), one per family
     - 16 (QP behind, class)
     - the family's inserts
     - the walk
     - 1 write and 1 read
     - none
   * - coarse next
     - 60
     - coarse appends
     - the cascade
     - per packet that enters the coarse level: 1 write and 1 read
     - none
   * - coarse head
     - 60, one entry per slot and sub-list (256)
     - coarse appends that start a sub-list
     - cascade
     - none
     - per cascade one read per sub-list
   * - eligible next, eligible prev
     - 13 and 18
     - eligible appends
     - next by the pop engine, prev by destroy
     - next 1 write and 1 read, prev 1 write
     - destroy unlink: 1 read and at most 1 write each
   * - place
     - 2 per QP, in flops
     - the fine level's takes of inserts, eligible appends and drops, cascade drops, pops, the
       destroy sequencer
     - destroy sequencer, drop checks at the eligible append and the cascade, create check
     - up to three writes for different QPs
     - destroy: 1 read, 1 write

The created bits of the schedule and head-length words are not read. Each pipeline takes
the flag from its own created-flag table and forwards it with the rest of the entry, so that
reports and returns never share a write port with the reset sweep.

The eligible prev words hold the list identity (class and sub-list) next to the link, so an
unlink needs no other state than the place table. The place codes are neither, calendar,
eligible and stale.

.. list-table:: Register-file macros at the layout size (``make pnr-synth PNR_TOP=vg_pacer``)
   :header-rows: 1

   * - table
     - macros
   * - fine slot words, 2 families x 2 copies of 2,048 x 56 bits
     - 64
   * - fine next, 2 families x 2 banks of 256 x 29 bits
     - 4
   * - fine prev, 2 families x 512 x 13 bits
     - 2
   * - all other pacer tables
     - 37
   * - pacer in all
     - 107

The slot words with their 33-bit lap tag took 96 macros before, and the pacer 136. These
figures predate the destroy rework, which removed the fine and coarse prev tables and narrowed
the fine next words from 29 to 16 bits. The layout size has not been run on it.

The place table (16,384 bits) is the one per-QP table that stays in flops, because it takes
several writes for different QPs in one cycle and a 1R1W table has one write port. It has four
write ports (the fine level's take of an insert, the eligible append with its drops, the
cascade's drops and the pops) and the sequencer's own write, and three reads by QPN for the
drop and create checks. The location table that it replaced had three bits per QP and five
write ports. For that table we counted the writes in a run of ``pacer_throughput_class``
(8,192 QPs in one class, every head taken), before the fine level had two families. Three
writes fell in one cycle (fine append, eligible append and pop) in 95,222 of 130,069 cycles,
and in ``pacer_throughput_spread`` two or three writes fell in 77% of the cycles.

Pipelines
=========

.. list-table:: Cycle numbers, from the stage a request enters
   :header-rows: 1

   * - path
     - stages
   * - report
     - 0 issue from the input queue (or straight from the port) and read, 2 check and write
       the head-length copies, 3 length update to queued entries, activation or correction
       queued
   * - schedule
     - 0 issue and read, 1 split the correction into sign and magnitude, 2 multiply and
       shift the magnitude, 3 forward the last three writes, compute (the sign is applied in
       the adds), write, queue the insert, 4 correction sent to queued entries
   * - fine insert, either family
     - 0 route (eligible, coarse or fine) and read the slot word, 2 forward the last two word
       writes, re-check the slot against the walk, write word, links, flag and location
   * - walk
     - 0 claim and clear the flags, 1 read both families' words, 3 words queued, then a
       cursor's next read, and the entry toward the eligible lists two cycles later
   * - pop
     - 0 pick class and sub-list, read next, departure, interval and length, 2 patch
       updates and push into the prefetch queue
   * - report
     - 2 also: compare with the release registers and the entries behind them, the QPs
       entering them, the buffer's arrival register and its entries, and add ``adj`` to the
       QP's sum on a hit
   * - return
     - 0 pick a release register, 1 arrival in the wait buffer, wait check, store or pass
       on, 2 leave toward the charge stages with ``L + adj`` as a sign and the bits below
       it, 3 two partial products, 4 their sum and the scale, 5 low half of the add to
       ``base``, 6 high half, 7 return FIFO. An entry stored in the buffer is picked in one
       cycle, read in the next and goes on from stage 2.

A QP that leaves its head register without waiting and is due again at once reaches its head
register again about 19 cycles later (return 8, schedule 4, insert 3, eligible append 1,
pop 3).

Hazards
=======

.. list-table::
   :header-rows: 1

   * - hazard
     - resolution
   * - read-modify-write of the schedule, head-length and slot-word tables with one op per
       cycle
     - writes of the last three (schedule) or two (head length, slot word) cycles are
       forwarded, newest first
   * - the class of a correction, which picks its interval, read in schedule stage 2 before
       the newest write is known
     - stage 2 forwards only the two older writes, so a report does not issue in the cycle
       after a create, whose class it would miss (``pacer_create_adj``)
   * - an insert reads a slot word while the walk claims that slot
     - the walk claims a slot one cycle before it reads the word, and the insert checks the
       claim pointer and ``now`` again at its write stage. An insert that lost the race goes
       to the eligible lists, since its slot has passed.
   * - a walk that fell behind is fed by QPs that are already due
     - an insert whose slot has passed never enters a slot list
   * - a pop empties a sub-list in the cycle an append arrives
     - the append starts the sub-list afresh with the new QP as head and tail
   * - a length, correction or interval update arrives while the QP is being popped or sits in
       a prefetch queue or ring
     - the update is patched into every pop stage and queued entry, and the queued gap is
       marked stale, so the head works it out again. A correction is patched in exactly once.
       It is sent one cycle after its departure-copy write, so a pop issued in that cycle
       already reads it from the table and its issue stage skips it, and the prefetch queue
       skips the correction of the push cycle because the pop engine has added it to the
       pushed entry (``pacer_adj_pop``).
   * - a length update for a head shown at the port
     - held as pending and applied at the take, because ``head_o`` must not change while
       shown. The take still charges the old length. A length of zero is never presented
       again and sends the QP back as idle.
   * - a length change on its way through the report path while the head re-grants its QP
     - a large change (128 ns or more at the head's interval) holds a new presentation from
       report stage 1 until the length is in place. Before a small one, grants carry the old
       length and are corrected through ``adj``, and once it has been pending in the head for
       a cycle the head presents nothing new until it is in place
   * - departures near zero after reset, or across the 2^48 ns wrap
     - every time comparison (slot passed, floor, walk and cascade pointers) is a difference
       taken modulo its width
   * - a report activates a QP that is still queued
     - the schedule pipeline ignores an activation of a linked QP. The report writes the head
       length before it queues the activation, and a returning QP reads head-length copy B, so
       whichever of the two comes second sees the other.
   * - a positive correction still on its way while the QP is due in its head register
     - one that may reach 128 ns holds the head: the head compares its QP with the list of
       positive corrections and presents nothing new until the correction has reached its
       departure. A smaller one is charged at a take after it reaches the head
   * - a correction for a QP that is queued, popped, held in a head register or on its way
       back
     - added in place through the departure copy and the update path, and the rest folded in
       on return by the pending-less-seen rule above. A QP with mixed packet lengths is
       therefore charged its true bytes.
   * - destroy while moves are in flight (design review, finding 1)
     - the place table says whether a QP is in the calendar (from the fine level's take of its
       insert to the eligible append), on an eligible list, or neither. Each move writes it a
       cycle late. The sequencer flushes the QP from the head unit, stops the schedule
       pipeline until the fine level has taken every insert, and reads the table a cycle
       later. From the flush on, the QP is not popped and its entries are dropped at the
       eligible append, so no move of it is still on its way at the read. A QP on an
       eligible list is unlinked, and a QP in the calendar is marked stale. The walk, the
       cascade and the other pops keep running. The schedule pipeline starts again after the
       unlink, and the destroy ends once the returns that were past the wait buffer at the
       flush have reached it (returns of a destroyed QP, below)
   * - a destroyed QP popped just before the flush
     - the prefetch push of that pop is dropped by a QPN compare while the sequencer runs
   * - destroy of a presented grant
     - the flush drops ``head_valid_o`` in the cycle after it. A take in the flush cycle is a
       grant and is counted.
   * - a flushed QP loaded into a head register in the flush cycle
     - the load still pops the entry but leaves the head empty
   * - returns of a destroyed QP still in the return path
     - the flush drops the QP from its release register or the entry behind it and from the
       wait buffer, and from the buffer's arrival register in the flush cycle and the next (it
       may have been picked in the flush cycle). Returns already past the buffer (the entry
       being read, the leave register, the charge stages and the return FIFO, at most 12)
       reach the schedule pipeline in order, after the destroy, which goes first there, and
       are dropped as not created. The sequencer counts them at the flush and pulses
       ``qp_done_o`` once that many returns have issued, so a re-created QP never meets them.
       Other QPs keep waiting in the buffer throughout.
   * - a report for a QP between its head register and the wait buffer
     - folded into the release register or the entry behind it, also in the cycle the QP
       enters it, or into the arrival register. A QP folded in the arrival register is stored
       without waiting rather than passed straight on, so the fold does not reach the leave
       stage's adder.
   * - a QP kept after a take that leaves later without a take, its reports still on the way
     - the head unit counts the takes of each class's last QP taken until their reports pass
       the check, and such a QP waits for all of them
   * - two reports for one QP on its way back
     - both are folded, and the wait ends with the last one owed. A fold that would take the
       sum out of its 16 bits goes to the schedule pipeline instead.
   * - stale link words of a destroyed QP (design review, finding 6)
     - the eligible lists are doubly linked, so the unlink mends both neighbours and the
       list's head and tail. A stale calendar entry keeps its link words until the cascade or
       the append drops it, and a create of the same QPN waits in the hold queue of
       ``vg_pacer`` until then, so one QPN is never linked twice. Simulation checks in
       ``vg_pacer_destroy`` report a calendar insert of a QP that is not in the state
       "neither", and any other move from a place the QP was not in.
   * - a QP on the eligible list of a paused class whose prefetch queue is full is destroyed
       and created again in another class
     - the unlink needs no pop, so the destroy completes in its usual time. The QP had no
       calendar entry, so the create does not wait, and its activation starts the QP in its
       new class's lists with fresh link words.
   * - a fast QP among slow ones of its class (design review, finding 3)
     - the ring, with turns counted as described above
   * - a QP held back by pause or by the arbiter
     - the floor ``now - allowance`` at every take limits its catch-up burst, and the head
       keeps a QP only while nothing else of the class waits (design review, finding 5)
   * - a timebase load
     - the walk and cascade pointers jump to ``now`` while nothing is queued, forward or
       backward. The cascade pointer otherwise sits at the claim pointer's coarse slot plus
       two, and any other value with an empty coarse level is taken as a load. The timebase
       can only be loaded while no QP exists.
   * - slot words left behind by the walk, from an earlier lap, after a load back in time or
       after reset
     - the walk does not clear the words it reads. A slot's flag is cleared when the walk
       claims it and set by the next insert, which then writes the word afresh, and a word
       whose flag is clear reads as empty. Every jump of the claim pointer finds the calendar
       empty and clears all flags (``pacer_reload``)
   * - an insert 32 us ahead of ``now`` while the walk lags
     - the ring is measured from the claim pointer, so the insert goes to the coarse level
       rather than to a slot index the walk has still to claim for this lap
       (``pacer_walk_lag_ring``)
   * - the per-QP tables after reset
     - only the two created-flag tables are swept, at one entry per cycle. Every other table
       is read only for created QPs, whose create writes the entry in full. Only creates and
       destroys write the flags, so the sweep gives way to them alone and ends within
       ``num_qp`` cycles plus two for each create or destroy applied during it, however busy
       the report path and the schedule pipeline are (``pacer_sweep_load``). A report for a QP the sweep has not reached
       is dropped as not created at issue, and its drop is signalled two cycles later, when a
       report dropped by the table check would be, so two drops never share one pulse
       (``pacer_sweep_drops``). A create or destroy for such a QP waits in a four-entry
       hold queue in ``vg_pacer``, and later ones wait behind it, so none is lost or
       reordered. Its interval is written at once.
   * - creates and destroys share the report path's table port with reports
     - they pass through an eight-entry input queue in arrival order with the reports. A
       create or destroy goes first when both arrive in one cycle, and the report waits in the
       queue, so ``bl_ready_o`` does not fall for it. ``bl_ready_o`` is low while three or
       more entries wait, which happens only while reports wait for room in the activation
       FIFO. A report leaves the queue when the FIFO has room for it and for the reports in
       the two check stages ahead of it, so a stalled queue moves again in the cycle after
       the schedule pipeline takes from the FIFO. The FIFO also holds every correction that
       missed its QP, and corrections can come faster than the issue share drains them while
       returns wait. In ``top_tx_report_ready_busy`` the fast QPs, granted again before their
       reports arrive, send 0.74 corrections per cycle, a run of corrections gets five slots
       in eight, and the port is refused in 20 cycles of the run, when the slow QPs return
       together (every 33.5 us). A create is complete one cycle after it leaves the queue.

Open issues
===========

A negative correction that reaches the schedule pipeline for a QP already in a fine or coarse
calendar slot lowers its *d* in the departure copy, but the QP stays in its slot and is only
offered when that slot has passed. By then the corrected *d* is in the past and the floor at
the next take absorbs the correction. The wait buffer keeps this from happening to every report
that reaches the check before the QP's wait ends, but a report that comes after the wait's
deadline, or while the buffer is full, still meets it. Placing
the QP again at its corrected slot does not work, because the next tables are
indexed by QPN and a second placement in the same family of lists overwrites the links that
the old one still needs. That fix needs an unlink from a fine or coarse sub-list that runs
beside the walk and the appends, and has not been built.

A report that meets its QP past the buffer (in the entry being read, the leave register, the
charge stages or the return FIFO) is still sent to the schedule pipeline. Such a correction is exact only if it issues there ahead of
the QP's return, which nothing guarantees, because a return can take the slot ahead of the
correction (see Issue share of the schedule pipeline). Holding the returns back while a correction is on its way would need a
signal from the report path to the head unit that the top of the pacer does not carry yet.

A QP that waits cannot be granted again before its report has passed the check and the QP has
come back through the charge stages, the schedule pipeline and the calendar, about 20 cycles
more. In ``top_tx_adj_slow_class_late`` the report passes the check 43 cycles after the take,
while a 10 Gb/s QP sending 162-byte packets is due every 43.2 cycles. Its grants therefore
come about 63 cycles apart, and the eight 10 Gb/s QPs get 6.85 Gb/s (31.5% short). The 1, 2
and 5 Gb/s QPs of that test are within 0.11% of their rates. Any scheme that places the QP at
its corrected departure has to wait for the report in the same way, so meeting that rate with
a 40-cycle report delay would mean granting before the correction is known. Charging the
correction a grant late, as a class head now does with small ones, does not help either. At
10 Gb/s the correction of -4,032 bytes is 3.2 us, twenty times the 162-byte gap. A QP placed
without waiting sits in the calendar at its charged 4,194 bytes, and the correction then
meets it in its slot, the first case above. The test stays a known issue.

With 8,192 QPs and mixed packet lengths (``top_tx_throughput_dcqcn_settled``) the pacer
gives 0.9569 grants per cycle. Before the cascade had a port of its own, a cascade took the
fine level's only insert port and held up the schedule pipeline's returns for up to 524
cycles, and the test gave 0.9529. Now no run without a grant is longer than one cycle, and
the remaining shortfall does not come from the calendar.

We counted the 2,585 cycles without a grant in the test's 60,000-cycle window with temporary
probes in the simulation (not kept). In every one the arbiter had kept a class selected after
its take, the head of that class held a QP whose slot had not passed, and another class
showed a head. No cycle was lost to a missing head, a held correction, a length change, a
stalled schedule pipeline or a low ``bl_ready_o``. In a run with a slightly different pop
order (2,581 cycles), the head kept its QP because the eligible list was empty in 1,118 of
them, because the pop for the class came late in 830, and because the class's release
register was full in 633. The lengths of all QPs of a class follow one pattern in step, so a
whole class waits out its 4,194-byte gaps at the same time.

Two changes were tried and not kept. An arbiter that leaves a class after its take unless the
class says it has more to send, with a pop order that favours the class that loaded its head
last, gave 0.9638. But the class leaving with deficit left then lost share, and a 1 Gb/s QP
sharing an oversubscribed class with faster QPs had a window 0.526% low in
``top_tx_destroy_corr_storm_busy`` (0.41% without the change). Draining the selected class's
release register first gave up to 0.9682 but starved QPs from a cold start when more than two
such picks were allowed in a row.

A report accepted while its QP is still in its head or release register is not marked, so it
extends no wait (see Waiting for the report). The wait stamp has 8 bits, so a kept QP whose
report has not passed the check 256 cycles after its take can read as freshly taken when it
leaves, and wait up to 96 cycles more.

QPs of one class take turns only while the ring can hold all but one of them. With more
backlogged QPs, the ones that find the ring full go back through the schedule pipeline, and a
ring entry counts only the QPs on the eligible list and in the prefetch queue, so the QPs in
the ring overtake those on their way back. In 3,000 cycles, 32 unlimited QPs get 71 to 117
grants each and 64 static QPs at 400 Gb/s get 43 to 58, and every run of 32 or 64 grants
misses a QP. Counting the returning QPs in a ring entry's turn is not enough on its own,
because a ring entry is still loaded whenever the prefetch queue runs empty, and holding it
back would leave the head empty until the returning QP arrives.

A head that keeps its QP at a take because nothing can be loaded keeps it even when the QP's
next departure is far off and another QP of the class is on its way from the eligible list.
When that QP arrives, the head has to hand the kept one back first, and if the class's
release register is still full, the class shows nothing until the return path picks it (up
to five cycles in the soak). Keeping the QP only while its gap is below two slots, and
otherwise releasing it at the take when the release register is free, would avoid this.

Under full load a class used to run out of prefetched QPs while QPs waited on its eligible
list. With queues of four entries, ``top_tx_turns_release_busy``, ``_4`` and ``_mixed_late``
found 27, 2 and 13 grants to a QP again while another QP of its class had been eligible at the
ports for 64 cycles or more. We traced them with a temporary probe in the simulation (not
kept). In class 4, for example, the arbiter took the class in cycles 22,065 to 22,069. The
pop engine served the other classes in rotation meanwhile and popped one QP of class 4, so
the fifth take found the prefetch queue empty with six QPs on the list. The head loaded QP
2605 from the ring ahead of its count and granted it again in cycle 22,081, while QP 3277,
eligible from cycle 21,969, was still in the pop stages. The other cases were a kept QP shown
again in the same situation. With four entries the pop engine found no class ready in 15,223
cycles of the run, so there was time to fill deeper queues.

.. list-table:: Grants to a QP again while another QP of its class waited, 100,000 cycles
   :header-rows: 1

   * - RTL
     - ``top_tx_turns_release_busy``
     - ``_4``
     - ``_mixed_late``
   * - four entries
     - 27 (longest wait 126 cycles)
     - 2 (100)
     - 13 (103)
   * - six entries
     - 2 (74)
     - none (52)
     - none (20)
   * - eight entries
     - none (44)
     - none (52)
     - none (26)

The longest wait counts from the cycle in which the waiting QP became eligible at the ports
to the other QP's previous grant, and 64 cycles fail the test. The four added entries of each
class hold 251 bits each, so the eight classes gain about 8,000 flops (see Timing), and the
read of the queue's front becomes an 8:1 multiplexer. Two other ways were tried and not kept.
Giving the pop to the class taken in the previous cycle, ahead of a dry class, left the class
visited next with an empty queue. It gave 90, 3 and 40 such grants with four entries, and 6
in ``top_tx_turns_release_busy`` with eight. Six entries alone still missed twice, as listed
above.

The table was taken with the arbiter of that time. Once the arbiter gave prompt grants,
``top_tx_turns_release_busy`` missed once more, with a wait of 78 cycles in class 0. It passes
again (longest wait 46 cycles) from the arbiter change that registers the prompt limit bit
and holds back a class taken in the cycle, as runs of the RTL just before and just after that
change show. We traced the miss on the RTL before it with a temporary probe (not kept). Class
0 loaded QP 2857 with its prefetch queue empty and four QPs on its list. The take in the next
cycle kept the QP, because the next QP was still in the pop stages, and the arbiter took the
class again in the cycle after. QP 2857 was therefore granted in cycles 42,548 and 42,549,
while QP 3025 had been eligible at the ports since cycle 42,470. On the current RTL the same
probe finds no take of a kept QP that owes its turn and no take of a leaving QP in the run,
and ``_4`` and ``_mixed_late`` pass with longest waits of 49 and 16 cycles.

The head keeps the two rules that let a QP be shown again while another QP of its class
waits. Both were tried without, on the queues of eight entries:

* A QP kept at a take because the waiting QP is still in the pop stages is shown again. Held
  back until that QP can be loaded, the 300 Gb/s QP of ``top_tx_fast_slow_spread_3`` had a
  window 33.6% low (199.3 Gb/s) when it then went back through the schedule pipeline, and
  21.7% low (234.8 Gb/s) when it went to the ring. A slow QP appended to an empty list needs
  three cycles (pop, read, push) before it can be loaded, whatever the depth of the queue,
  while the fast QP is due every 1.44 cycles.
* A leaving QP is shown when at most one other class showed a head in the previous cycle.
  Hidden in every case, it made ``pacer_throughput_spread`` (8,192 QPs over eight classes,
  4 KB packets) lose 650 of 40,000 cycles (0.9838 heads per cycle), with four entries or
  eight, because a class whose head waits for its release register shows nothing meanwhile.

On four entries, holding back a ring entry that had not had its turn while the eligible list
held a QP was tried as well. It left the head empty until the QP from the list arrived and
cost the same 300 Gb/s QP 3.2% of its window (290.3 Gb/s).

``pacer_turns_spread`` runs the same load as ``pacer_throughput_spread`` and checks on every
take that no QP of the class has waited since 64 cycles before the class's last take. It
fails with 646 such takes, with four entries or eight, and is listed as a known issue. With
leaving QPs hidden the same test found none, so every one of them is a leaving QP shown, and
it lost the 650 cycles above. ``pacer_turns_class`` runs the load of
``pacer_throughput_class`` (one class) with the same check and passes.

The 646 takes come from the start of the test, not from the head. The window opens in cycle
36,435, and every miss falls in cycles 36,450 to 38,213. The 8,192 activations of the start
reach the schedule pipeline from about cycle 16,500 to 38,300, and while returns wait they
take three issue slots in eight (see Issue share of the schedule pipeline). Returns get the
other five, but at one take per cycle every take of a crowded class needs a return. For
those 21,000 cycles a return waits unserved at the schedule pipeline in 374 of every 1,000
cycles, and the release registers fill. The ring does not help either. Its entries wait for
every QP counted ahead of them, and it was full at 11,910 of the 12,542 takes in the run that
found the release register busy. About three takes in eight then leave their QP in the head,
and a leaving QP was taken again 6,589 times before the activations ran out. Shown, such a QP
keeps the port busy ahead of its class. Hidden, it costs the cycle.

A deeper store behind the heads cannot close this gap, since it would have to hold some 7,000
QPs by the time the window opens. We checked both ends with changed copies of the RTL and the
testbench (not kept). With a return FIFO of 812 entries instead of 12 the test still found
637 such takes. With the window opened 4,000 cycles later, after the activations, it found
none at 1.0000 heads per cycle. A mend needs the return path to get more than five slots in
eight while activations wait, or a QP that returns to its eligible list without a slot of
the schedule pipeline, and both lie outside the class heads. ``pacer_turns_spread_settled``
keeps the check on the settled load. It opens the window 30,000 cycles after the creates and
passes with 40,000 takes checked. A copy of the head that keeps its QP at every take failed
it 30,726 times.

Configuration limits
====================

``CFG.sublists`` must be a power of two. At the proof size (one sub-list, 8 fine and 4 coarse
slots) the same RTL runs with one cursor per walk, and a cascade hands out an entry every
other cycle.

Timing
======

``make synth SYNTH_TOPS=vg_pacer`` times the pacer on its own at the ASAP7 slow corner against
3.0 ns, and ``make synth SYNTH_TOPS=vg_top`` times it inside the full top. The figure of the
unit run moves by 100 ps and more from one run to the next on nearby RTL, because synthesis
spends its effort on the whole unit, so one run says little about a path within about 100 ps
of zero. The three changes below were each measured on their own branch of the RTL, and the
integrated RTL is given at the end.

Calendar and destroy
--------------------

Before these changes the unit run gave -177.6 ps with 2,334 failing endpoints. Nearly all of
them started at the destroy sequencer's QPN register and ran through the read of the location
table, and the unlink requests decoded from it, into the coarse level's tails, valid bits,
sub-list turns and link tables. The walk-lag compare into ``lagging_o`` was not among the 200
worst endpoints in any of four runs and is unchanged.

.. list-table:: Failing paths of the calendar and destroy units
   :header-rows: 1

   * - from
     - to
     - worst slack (ps)
     - change
   * - ``u_destroy.qpn``
     - coarse level's tails, valid bits, sub-list turns and link tables, through the location
       read and the unlink requests
     - -177.6
     - location read a cycle ahead of the unlink
   * - ``u_coarse.u_casc_fifo`` read pointer
     - location table, through the routing of a cascaded entry
     - -35.9
     - location writes a cycle late
   * - ``u_coarse.u_casc_fifo`` read pointer
     - coarse entry count, through the same routing
     - -43.3
     - none. Later runs passed it, and in the last run the worst path of the coarse level
       was this routing into a coarse tail, at +73.6 ps.
   * - ``u_fine`` walk cursor read valid
     - read enable of the next table
     - -13.7
     - cursor of a returning word decoded a cycle early
   * - ``u_elig.pop_sub``
     - location table, through the popped QPN (second run, once the paths above had gone)
     - -9.9
     - location writes a cycle late

After these changes no failing path started or ended in the calendar or destroy units,
whose worst slacks were +73.6 ps (``u_coarse``), +168.4 ps (``u_fine``) and +560.1 ps
(``u_destroy``).

The destroy that leaves calendar entries in place removed the location read and the unlink
requests into the calendar, so the paths from ``u_destroy.qpn`` in the table above are gone.
It adds three reads of the place table by QPNs that are not registered in front of it: the
walk's merge output at the eligible append, the head of the cascade FIFO, and a waiting create
in ``vg_pacer``. Each selects 2 bits out of 16,384 in front of a drop or hold decision, and
the append's drop also reaches ``app_ready_o`` back into the merge. The eligible level gains a
13-bit compare of every sub-list head with the destroyed QPN in front of the pop select. This
RTL has not been through synthesis. If the append's read does not fit, it can move a stage
up, onto the heads of the four queues that the merge picks from.

What the one-cycle delays change
--------------------------------

Every move is written to the place table one cycle after the list took or handed out the QP.
A destroy reads the table one cycle after the schedule pipeline has drained (``ST_LAND``), so
the take of its last insert has landed, and acts on it in the next (``ST_LOCATE``). Moves of
the destroyed QP itself have stopped by then, because from the flush on it is not popped and
its entries at the eligible append are dropped. Other QPs keep moving, and their writes do not
touch its entry. A drop by the QPN compare can still land between the read and the stale mark,
so the mark is written only where the entry still says calendar, tested in place. The random
destroys of ``pacer_proof_unlink`` found that case, where a mark written from the read alone
left a stale mark with no entry behind it and the next create of the QPN waited for ever.
Simulation checks in ``vg_pacer_destroy`` report a move from a place the QP
was not in, two moves of one QP in a cycle, a calendar insert while the sequencer reads the
table, and a pop of the QP being destroyed.

A walk cursor's next-table read returns two cycles after it was issued. The cursor it belongs
to, and the bank it returns on, are now decoded and registered in the first of these cycles
rather than compared in the second. The same cursor sees the word in the same cycle as
before, so this changes no behaviour. With both changes in place, the tests that destroy no
QP gave the same figures as before, and the tests that do destroy QPs passed with their
destroys a cycle longer.

Class heads
-----------

The re-grant loop works on 35 bits of the departure (``vg_pacer_near``), described under Head
loop. The unit run gave these paths in the class heads before and after, on the RTL without
the wait buffer:

.. list-table:: Class head paths, ``make synth SYNTH_TOPS=vg_pacer``
   :header-rows: 1

   * - from
     - to
     - before (ps)
     - after (ps)
   * - ``gap``
     - ``head`` (take loop)
     - -83.1
     - none below zero
   * - ``gap``
     - ``ring_item`` (departure of a QP sent to the ring)
     - -64.6
     - none below zero
   * - ``head``
     - ``head`` (take loop)
     - -39.0
     - none below zero
   * - ``head``
     - ``ring_item``
     - -18.9
     - none below zero
   * - ``pf_rd``
     - ``head_near`` (load: read pointer, compare of the entry with the floor)
     - none below zero
     - -70.2
   * - ``ring_late_match``
     - ``ring_item`` and ``pf_item`` (late correction: entry choice, 64-bit add, write)
     - (correction added in the snoop cycle)
     - -68.3
   * - ``pf_late_match``
     - ``pf_item``
     - (correction added in the snoop cycle)
     - -10.0

That run's worst path was -70.2 ps with 68 failing endpoints, all in the class heads, and its
layout estimate +56.7 ps. Synthesis builds most wide adds as chains of full adders, whether
the RTL writes ``+`` or a Brent-Kung tree (``tree_add``). The narrow loop uses a Kogge-Stone
tree of its own (``near_sum``), which stayed a tree. The late correction adds on a 64-bit
Kogge-Stone tree (``fast_sum``), which synthesis turned back into a chain in one run.
Intermediate versions gave -387.0 ps (plain ``+`` for the correction sums), -265.0 and
-253.2 ps (the late correction added in every queued entry on the Brent-Kung tree), -192.3 ps
(a Kogge-Stone adder in every queued entry) and -177.2 ps (the matched entry taken into
registers in the snoop cycle), and none of them was kept.

The full top on the same RTL (narrow loop, no wait buffer, timebase not registered) gave
+55.2 ps with no failing endpoint. Its worst path lay in the pacer, on the late correction of
a class head (``ring_late_match`` into ``pf_item``). Its layout estimate was -44.4 ps, from the
timebase's nanoseconds (``u_twheel.u_timebase.ns_q``) into the fine calendar's lateness flag
(``u_fine.lagging_o``). Registering the timebase where it enters ``vg_pacer`` would take
that wire off the flag, with the whole pacer seeing ``now`` one cycle late. A first version
of that change was taken out again: with it, ``top_soak_1`` failed the grant-gap check, with a
QP of a class just switched to static mode granted 5,479 cycles after it became due, and
``top_tx_cnp_effect_loaded`` had too few grants near its limit to measure. The flag's own
subtract spans two cycles instead (see Walk lag). The current RTL registers the timebase as
well, for the reason given under Heads from registers.

Wait buffer
-----------

On the RTL with the wait buffer and the old head loop the unit run gave -94.4 ps with 34
failing endpoints, 33 in the class head units and one at the floor input, and no endpoint of
the wait buffer, the release registers or the charge stages among the 200 worst. Two earlier
versions of the buffer failed by 15 to 54 ps, once where the wait check sat behind the
release pick and once where the leaving entry was picked and read in one cycle, which is why
both are now split. That buffer added about 12,850 registers and 46,500 cells (area 257,803
to 264,770 um2).

The buffer that folds every owed report has not been through synthesis. Each entry grows by
14 bits (217 bits, about 13,900 flops for 64 entries), and the fold is now an add. Every
entry, the arrival register and the eight release registers form ``sum + adj`` and its range
test beside the QPN compare, and the range test feeds ``fold_hit_o``. That signal already
gates the report path's push into the activation FIFO, so the add sits on the path from the
report check to that push. The deadline adds a 12-bit compare per entry with ``now`` and, at
the arrival register, a 14 x 4 multiply for the departure's lower bound in front of the wait
check. If these paths fail, the range test can move a cycle ahead, since only the QPN compare
has to be in the cycle of the check.

Destroy settle and report marks
-------------------------------

The flush compares the destroyed QPN with every entry of the wait buffer and keeps a match out
of that cycle's pick of the leaving entry, and every report accepted at the port is compared
with the waiting entries to extend their waits. ``make synth SYNTH_TOPS=vg_pacer`` on the RTL
with these changes gave -108.0 ps at 46 endpoints, all of them in the class heads (the late
correction into ``ring_item`` and ``pf_item``, and ``head_near``), none in the wait buffer,
the destroy sequencer or the schedule pipeline among the 200 worst endpoints. The destroy
sequencer's worst path had +686.7 ps and the schedule pipeline's +151.6 ps. The layout
estimate was +41.5 ps, and its list of paths holds the flush compare from ``u_destroy.qpn``
through the pick into the buffer's rotation pointer at +74.7 ps. The area was 265,143.6 um2.
The flush now comes two cycles after the destroy reaches the sequencer, ahead of the drain of
the schedule pipeline, from the same registered QPN, so the compare paths are unchanged. That
RTL has not been through synthesis either.

Walk lag
--------

The lateness flag (``lagging_o`` of ``vg_pacer_fine``) has one reader, the take decision of
each class head. While the flag is set, a take sends a QP to the ring only if it is within
64 ns of its schedule (see Head loop). The flag was registered from a 44-bit subtract of the
claim pointer from ``now`` in one cycle. Synthesis built that subtract as a ripple chain of 44
full adders, which missed by 29.2 ps from the claim pointer in the full top and by 177.0 ps in
the layout estimate, with the timebase's wire in front of it.

The subtract now spans two cycles. The first registers the low 22 bits of ``now`` less the
claim pointer with their borrow, together with the upper 22 bits of both, and the second
subtracts the upper halves and sets the flag. The timebase's wire ends at these registers,
and the rest of the pacer still sees ``now`` in its own cycle, so nothing else moves.

The flag is the same function of ``now`` and the claim pointer as before, a cycle later, so
it rises and falls one cycle later. With ``TB_INC`` below 16 ns per cycle (3.003 ns at
333 MHz) the lag grows by at most one slot per cycle, because ``now`` then enters at most one
new slot per cycle and the claim pointer only moves forward between timebase loads. A late rise therefore gives one cycle in which a class sees a
walk three slots behind as not lagging, and a take in that cycle can put a QP that is far
behind its schedule on the ring. Every take may already do so while the walk is one or two
slots behind. For that one entry, the ring count misses the QPs of three passed slots instead
of two. A late fall keeps the ring closed to such QPs for one more cycle, which only sends
them through the lists, as the threshold that lags ``now`` by a cycle already does. At a
faster timebase step the walk can fall further behind in that cycle, by the slots ``now``
crosses in it.

The 25 pacer unit tests, ``pacer_walk_lag_ring`` among them, and ``top_tx_window_mix``,
``top_tx_pause_release``, ``top_tx_cnp_effect``, ``top_tx_cnp_effect_loaded``,
``top_soak_1`` and ``top_tx_throughput_one_64`` passed on this RTL. No register of the
subtract was among the 200 worst endpoints of the full top run below, and the layout
estimate no longer ends on the flag.

Charge register
---------------

The take now adds the charge register where it added the gap register, so the re-grant loop
has no new operand and no new adder. ``keep_charge`` reads a flop (``charge_fits``) and a
compare of the charge's length and interval with the head, where it read the gap's. Beside
the loop, ``vg_pacer_charge`` adds, per class, a second 14 x 16 multiply in three register
stages, 64-bit sums of registers for the charge candidates and the pending amount (each one
carry tree, behind at most one carry-save row), and about 400 flops. The take only drives
the multiplexers in front of the charge, pending and gap registers, and the zero tests of
the pending amount are taken before those multiplexers. Whether a charge fits below 2^16 ns
is decided from the operands, without the sum's carry. The add of a held correction into
``head_near``, which is a path of its own from ``head_near`` back to it, gains a carry-save
row and a 35-bit prefix compare with the floor beside its sum, and a 2:1 multiplexer behind
it. The test of a length change against the interval adds a 15-bit subtract per report stage
in front of ``head_valid_o``.

``make synth SYNTH_TOPS=vg_pacer`` on the first version gave -328.3 ps at 26 endpoints, all
in the new charge logic: the scaled product of the gap multiply through the charge sum into
``charge_fits`` (-328.3 ps), and the snoop's QPN compare in front of the second multiply
(-134.4 ps). With the stages and the fit test above, a version that kept one signed pending
amount gave -170.3 ps, from the pending amount through two carry trees in series into the
charge, and -126.2 ps once they shared one tree behind a carry-save row, the sign of the rest
still choosing the charge. Keeping the signs apart and building the sums on Kogge-Stone trees
gave the current figures: -50.9 ps at 35 endpoints for the whole unit, the worst from the
``now_frac_i`` port into ``floor_dep``, then the late correction of the prefetch queue and
ring (-39.9 ps, ``ring_late_match`` into ``pf_item``), which this change did not touch. The
worst paths of the new logic were ``neg_live`` into the head register (-31.8 ps), the head
register into the gap (-19.6 ps) and into the positive pending amount (-17.2 ps). No path of
the re-grant loop failed. Hold before layout was -88.3 ps, in the range of the earlier runs
of this work (-84.5 to -89.5 ps). The unit had 513,030 cells and 80,951 registers
(270,355 um2). The pacer-alone run before this change was not repeated, so its growth is not
measured. As noted above, one run says little about a path within about 100 ps of zero.

Integrated RTL
--------------

``make synth SYNTH_TOPS=vg_top`` on the RTL before the walk-lag change (narrow loop, wait
buffer with its later folds, timebase not registered) gave -29.2 ps at 7 endpoints. The
pacer's worst path was the walk-lag subtract from ``u_fine.claim_slot`` into
``u_fine.lagging_o``, which the pacer-alone runs had never shown among their 200 worst
endpoints, followed by a class head's late correction (``pf_late_match`` into ``pf_item``,
-21.9 ps). The reaction datapath came out at -13.3 ps in the same run. No path of the
re-grant loop or of the wait buffer failed. The layout estimate was -177.0 ps on the
timebase's path into ``lagging_o``.

With the lag subtract over two cycles (and the reaction datapath's hyper step changed), the
same run gave -54.4 ps at 15 endpoints, all from the ring read of class 3's queue into the
class's gap register (``u_queue.ring_rd`` into ``gap``). These paths were above +121.9 ps in
the run before, and their logic did not change. The layout estimate was +74.1 ps, from the
claim pointer into a fine family's flag read (``flag_rd``).

``make synth SYNTH_TOPS=vg_pacer`` on the same RTL gave the pacer alone -26.6 ps at one
endpoint, the cascade FIFO's read pointer into the coarse entry count (``u_coarse.count``),
and +4.6 ps next on a class head's load (``pf_rd`` into ``head_near``). No register of the lag
subtract and no gap register was among its 200 worst endpoints (the 200th at +81.4 ps). Its
layout estimate was +65.8 ps, from ``now_ns_i`` into a write enable of the coarse level's
next table.

The full top on the current RTL (the above with the destroy rework, the schedule pipeline's
issue share and the charge register) gave -120.2 ps at 95 endpoints, all in the pacer, the
worst from the ring read of class 7's queue into the charge unit's gap register
(``u_queue.ring_rd`` into ``u_charge.gap``), and a layout estimate of +110.1 ps. The same
path, from the ring read into the gap, was the worst of the previous run at -54.4 ps, so the
charge register made it longer. It has not been restructured.

Heads from registers
--------------------

The pacer's unit layout failed setup and hold on paths from ``now_ns_i`` through a class
head's due test to ``head_valid_o``, which run from an input port straight to an output port.
We now register the timebase where it enters ``vg_pacer`` (see Departure times), and every
compare of a head with the report path is a register of the head set a cycle ahead (see Head
loop). A head's valid and QP therefore come from its own registers and the registered time
only. The layout's final report fails the pacer if any timing path, timed or not, runs from
one of its input ports to an output port. On the pacer-alone netlist of the RTL before this
change, that check found ``now_ns_i[11]`` into ``head_valid_o[5]`` and failed, and on the
netlist of the current RTL it found no such path. On two small
netlists it failed where an input reached an output through two inverters, also when that
input was the reset with its false path, and passed where a register stood between them.

Seeing ``now`` one cycle late moves the pacer's schedule by one timebase step. The calendar
model of the proofs and of ``formal_sva`` now registers its time in the same way, because
otherwise it judged a head whose floor was 3 ns lower than its own as early. The holds of the
report path start in the same cycle as before. A first version registered them from report
stage 1, so they started at stage 2, and ``top_tx_adj_positive`` then charged 151 grants a
stale length and missed its window limit at 50 and 60 Gb/s for the QPs that share their class
(0.670% and 0.548%). Registered from the report leaving the input queue, the same test charged
49 stale grants and passed.

Two faults turned up in the runs of this change, and both are fixed. The stages of the charge
unit that follow a new length had no reset, and ``formal_sva`` reached a head that switched to
a length those stages had never seen, whose charge was then unknown. In ``top_soak_2`` an
unlimited QP was loaded from the ring with its gap marked stale by a length update, taken while
the release register was busy, and its deferred charge left the class without a head for three
cycles. Gaps in an unlimited class are zero for any length, so they now stay valid.

.. list-table:: ``make synth SYNTH_TOPS=vg_pacer``, before and after
   :header-rows: 1

   * - RTL
     - setup (ps)
     - failing ends
     - worst path
     - estimate (ps)
     - hold (ps)
   * - before
     - -179.7
     - 602
     - ``head.len`` of class 6 through the length test in front of ``head_valid_o`` and the
       head's decision into ``u_charge.charge_o``
     - +48.8
     - -88.7
   * - holds and pending-length test registered
     - -30.4
     - 50
     - ``mode_q`` of class 2 into ``pf_item``, the gap multiply at a prefetch push
     - +54.2
     - -89.8
   * - queue changes below, mode flags in front of one multiply
     - -43.7
     - 37
     - ``push_static`` of class 7 into ``pf_item``, the same multiply
     - +85.0
     - -88.6
   * - current RTL (both gaps multiplied at a push, holds from the report leaving the input
       queue)
     - -47.8
     - 18
     - ``mode_q`` of class 2 into ``report_hold``, through the head's load decision
     - +44.7
     - -83.6

In the first run, 409 of the failing endpoints started at a head's length and 117 at
``mode_q``, both through the length test. The others started at the ring's read pointer (43,
into ``head_near`` through the load), at a prefetch entry's late correction match (20), at
``now_frac_i`` (11, into ``floor_dep``) and at the prefetch read pointer (2). After the holds
were registered, only the gap multiply at a prefetch push failed.

The queue of each class was then changed in three ways that leave its ports' behaviour as it
was. Every prefetch and ring entry takes its length and interval updates on its own, and the
read pointers pick the loaded entry from those results. Each ring entry is compared with
``now`` on its own, and the read pointer picks the due flag. A pushed entry multiplies its own
gap and the class's static gap side by side, and the mode, from two flags registered beside
``mode_q``, picks one. In the full top, the path from the ring's read pointer into the charge
unit's gap register failed by 120.2 ps (see Integrated RTL). The full top was not run again
after these changes.

The pacer alone therefore still misses 3.0 ns on the current RTL. Its 18 failing endpoints
are the hold register of a class head behind the load decision (-47.8 ps), the load of a ring
entry from the ring's read pointer into ``head_near`` (-36.2 ps, through the 64-bit compare of
the entry with the floor), the late correction of a queued entry (``ring_late_match`` into
``ring_item`` and ``pf_item``, -22.3 ps) and the seen total of a head register into itself
(-11.1 ps). The last two did not change in this work. A further version compared every ring
entry with the floor on its own, as the due flag now is, and registered the holds of a load,
a stay and a length switch apart, picked a cycle later. It gave -164.3 ps at 29 endpoints,
from the ring's read pointer into the charge unit's pending amount and from the count of the
create and destroy hold queue through the report being issued into the new hold registers,
and it was not kept. One run moves by 100 ps and more, as noted above, so the figures of this
table are single samples.

Ring of 19 entries
------------------

Each class has a ring of 19 entries, each with its own length, interval and
correction compares and its own compare with ``now``. The ring keeps its read pointer twice,
in binary for the occupancy masks of the correction match and one-hot for the front. The
front entry, its live bit, its due flags and its late correction are picked by AND-OR from the
one-hot copy (``p_ring_front`` checks that the two agree), so the binary pointer no longer
drives every bit of every entry on the load path.

We synthesized the pacer alone three times at the ASAP7 slow corner. The first run is the RTL
with 16 entries of 249 bits, the second has 19 narrow entries read through the binary pointer,
and the third adds the one-hot front.

.. list-table::
   :header-rows: 1

   * - RTL
     - cells
     - registers
     - worst setup slack
     - worst path of a class head
   * - 16 entries
     - 687,061
     - 98,387
     - -160.9 ps, 233 failing endpoints
     - -160.9 ps, ``ring_rd`` into ``head_near``
   * - 19 narrow entries
     - 685,971
     - 96,637
     - -248.6 ps, 233 failing endpoints
     - -163.4 ps, ``ring_rd`` into ``head_near``
   * - 19 narrow entries, one-hot front
     - 687,897
     - 96,779
     - -239.3 ps, 4,099 failing endpoints
     - -152.0 ps, ``pf_rd`` into ``head_near``

With the one-hot front no failing endpoint starts at the ring's read pointer. The worst paths of
the second and third runs lie outside the class heads. In the second it is the wait buffer's
arrival register behind the release rotation (-54.0 ps in the first run, -218.9 ps in the
third). In the third it is the coarse level's slot register behind the insert FIFO of the
schedule pipeline, with 3,759 of the failing endpoints, which met timing in the first two.
Neither path changed in this RTL, and we have not found why they moved.

Prefetch queues of eight entries
--------------------------------

``make synth SYNTH_TOPS=vg_top`` on the RTL with eight prefetch entries per class gave
-48.8 ps at 2 endpoints, both in the charge unit of class 5 and 6 (``neg_live`` into the head
register, and the pending amount into itself), with 1,035,340 cells, 166,374 registers
(423,189 um2) and an estimate after layout of +18.6 ps, from ``now_dep`` into a head's
``report_hold``. Hold before layout was -103.5 ps. The run before this change, on the RTL
that differs from this one only in the prompt ports (tied off) and the queue depth, gave
-104.6 ps at 78 endpoints from the report path into ``report_hold``, 1,007,712 cells,
158,080 registers and an estimate of +50.7 ps. The deeper queues therefore cost about 8,300
registers and 27,600 cells. In this run the worst ``report_hold`` endpoint had +105.6 ps, no
path among the 200 worst started at the prefetch queue's read pointer, count or live bits, and
the queue's worst endpoint was the late correction into ``pf_item`` (+94.9 ps), which this
change did not touch. As noted above, one run moves by 100 ps and more, so the gain on the
report path is not credited to this change.

Tests registered ahead of the head loop
---------------------------------------

Runs of the full top on the previous RTL failed in the pacer on four kinds of path: the
prefetch queue's read pick into a head's ``head_near``, the charge unit's negative correction
into the head, a head's register back into itself through the gap, and the ring's count into
``report_hold``. After layout, the head's slot compare with ``now_dep`` in front of
``head_valid_o`` failed by far the most. We now register the tests below beside the values
they read, so each starts its path from a register, and no port of the pacer behaves
differently.

.. list-table::
   :header-rows: 1

   * - test
     - register
     - where it is formed
   * - slot of the head against ``now``
     - ``slot_due``
     - from every value ``head_near`` can take next, against the timebase's next value (see
       Head loop)
   * - prefetch queue and ring not empty, ring not full
     - ``pf_any``, ``ring_any``, ``ring_room``
     - from the next counts, beside ``pf_count`` and ``ring_count``
   * - gap below the ring's two slots
     - ``gap_small``
     - beside the gap register, one compare for each source of the gap
   * - amount a correction adds into the departure
     - ``held``
     - from the next pending amounts, negative ones first

The prefetch queue now picks its front departure and that front's slot test from a one-hot
copy of its read pointer, as the ring already did. The load's compare of that departure with
the floor still follows the pick. Each register has an assertion that
compares it with the test it replaces (``p_slot_due``, ``p_count_flags``, ``p_gap_small`` and
``p_held``).

``make synth SYNTH_TOPS=vg_pacer`` on this RTL gave -147.2 ps at 173 endpoints (777,392 cells,
109,749 registers, 630 macros), an estimate after layout of +1.1 ps and hold before layout of
-92.1 ps. No path among the 200 worst starts at ``now_dep`` or ends at a head's ``slot_due``,
and none starts at a count or at ``neg_live``. The failing paths are these:

.. list-table::
   :header-rows: 1

   * - path
     - worst (ps)
     - failing ends
   * - a head's ``seen`` total into itself through its 56-bit add, which synthesis built as a
       chain of full adders
     - -147.2
     - 5
   * - the charge unit's pending amount into ``held`` and into ``pend``, through the rest after
       a take (``pend`` alone ends at -48.8 ps, so the select in front of ``held`` costs about
       60 ps here)
     - -112.4
     - 3
   * - the queues' read picks (``pf_front_pick``, ``ring_front_pick``) into ``head_near``,
       through the load's compare with the floor
     - -110.3
     - 126
   * - the hold queue of creates and destroys (``u_hold.count``) into ``report_hold``
     - -94.8
     - 8
   * - the release turn into the wait buffer's ``arrival_allowance``
     - -75.7
     - 3
   * - a ring entry's late correction match into ``pf_item``
     - -34.5
     - 28

``make synth SYNTH_TOPS=vg_top`` on the same RTL puts the pacer at -175.4 ps, with 12 failing
endpoints over the top, all of them in the pacer (1,071,954 cells, 166,764 registers, 1,006
macros, estimate after layout +50.5 ps, hold before layout -98.4 ps). The worst is the
release turn into the wait buffer's ``arrival_allowance`` (4 endpoints, the same path that set
-115.3 ps in an earlier run), which these changes did not touch. Next come a head's ``seen``
add from ``charge_used`` and from ``seen`` itself (-93.9 ps, 6 endpoints) and the pending
amount into ``held`` (-26.9 ps, 2 endpoints). The queues' read picks into ``head_near`` pass
with +11.3 ps. Every other unit passes, the arbiter with the least margin (+55.3 ps).
