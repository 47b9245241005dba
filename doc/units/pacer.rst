=====
Pacer
=====

The pacer decides when each backlogged QP may send its next packet and offers one head per
class to the arbiter. Every QP has a departure time *d* (48-bit ns and a 16-bit fraction)
in the schedule table. A backlogged QP sits in exactly one place at a time: a fine calendar
slot, a coarse calendar slot, an eligible list, or the flops of its class's head unit. The
walk moves QPs whose 16 ns slot has fully passed onto per-class eligible lists, a pop engine
fills each class's prefetch queue, and the class head register presents the QP at the front.
When a QP leaves its head register it goes back through the schedule pipeline, which writes
its new *d* and places it in the calendar again.

Structure
=========

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``vg_pacer``
     - wiring, reset sweep of the per-QP tables, hold of creates and destroys the sweep has
       not reached, ``now - allowance`` per class, static intervals, routing of ``ivl_i``
       (rate, create, destroy, static)
   * - ``vg_pacer_report``
     - input queue of reports, creates and destroys, head-length read-modify-write, drops,
       activations and corrections toward the schedule pipeline, length updates toward
       queued entries, the list of positive corrections not yet applied
   * - ``vg_pacer_sched``
     - schedule pipeline, sole owner of the schedule table
   * - ``vg_pacer_fine``
     - fine calendar level with its two families of slot lists (schedule inserts and
       cascades), the walk over both, and routing to the coarse level or straight to the
       eligible lists
   * - ``vg_pacer_coarse``
     - coarse calendar level and its cascade into the fine level's cascade family
   * - ``vg_pacer_list``
     - next and prev tables of one family of lists, the links written at an append, and the
       destroy unlink (one instance in each fine family, the coarse level and the eligible
       level)
   * - ``vg_pacer_chase``
     - cursor engine that walks several linked sub-lists at one entry per cycle (used by the
       walk of each fine family and by the cascade)
   * - ``vg_pacer_elig``
     - eligible lists, pop engine, departure copy, interval and head-length copies read at pop
   * - ``vg_pacer_head``
     - the eight class head units and the return path to the schedule pipeline
   * - ``vg_pacer_class``
     - one class: prefetch queue, ring, head register and the re-grant loop
   * - ``vg_pacer_destroy``
     - location table and destroy sequencer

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
* in the return path when a QP leaves its head register, with the multiply and the add in
  four stages after the pick;
* in the schedule pipeline at activation, where an empty QP that becomes backlogged gets
  ``d = max(d, now - allowance)``.

The floor ``now - allowance`` is registered one cycle ahead for each class, predicted from the
timebase step of the current cycle, so a take compares against ``now`` of its own cycle.

Corrections from the report's ``adj`` field are multiplied by the interval in force in the
schedule pipeline. For an idle QP the amount is added to *d*. For a queued QP it is added to
a pending total in the schedule entry and to the departure copy read at the pop, and it is
sent to the pop stages and the head unit, which add it to the QP's *d* wherever the QP is.
Every queued entry carries the total it has seen. When the QP comes back from its head
register, the schedule pipeline adds the part it has not seen (pending total less seen), so
each correction lands exactly once even when it crosses the QP on its way back. In the head
register a correction is first held for a cycle and then added from the hold register,
because the take loop has no room for a third operand and the snooped amount arrives late in
the cycle. The head presents nothing new while it holds a correction. A QP that leaves with a
held correction carries it unseen, so the fold applies it, and such a QP does not go to the
ring.

A correction can wait behind other activations and corrections for the time the interface
specification gives under Backlog reports, and a QP that sends short packets can be due again
well inside that time. For a negative
correction that only costs the QP the chance of an earlier grant. A positive one would be
overtaken by a grant that comes too early, which is one whole packet early in the window rate
(0.8% at 40 Gb/s with 162- and 4,194-byte packets, ``top_tx_adj_positive``). So the report
path lists every positive correction from report stage 1 until one cycle after the schedule
pipeline has sent it on, in a ring of 16 entries plus the two report stages, and a head
register does not present its QP while the QP is on the list. The corrections leave the
schedule pipeline in the order they entered the ring, so the ring frees its oldest entry
each time. The hold ends in the cycle the head takes the snooped amount into its hold
register, which blocks presentation by itself from then on.

The pending total and every amount sent on are 56-bit signed departure units. A single
correction can be as large as 16,383 bytes at the longest interval (31.25 kb/s), about 4.3 s
or 2^48 units. A 40-bit total holds only 8.4 ms, which a correction of 16,383 bytes passes at
any rate below about 15.6 Mb/s, and the wrapped amount moves the QP the wrong way
(``pacer_adj_slow``).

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
together: the insert copy, read by inserts and by destroy, and the walk copy, read by the walk.
A QP's own next word holds its class, its slot and sub-list, and the QP behind it. The QP at
the back of a sub-list names itself. A push therefore writes the new QP's next word and the old
front's prev word, and the slot word holds neither a class nor a tail. Entries of one slot and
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
slot *j* - 1. A destroy stops a cascade that is still reading its heads, and the cascade starts
over afterwards.

The cascade reads the slot's heads, one sub-list per cycle, and starts its cursors in cycle 6,
counted from the cycle of the first read. The chase serves a cursor that has a next entry
before one at its tail, so every next read starts early and the cursors hand out one entry per
cycle to the end of the slot. Each entry goes, with its slot from the coarse link word, to the
cascade family's append port. The last of n entries reaches that port in cycle n + 7, so a
cascade of n entries takes n + 8 cycles and fits its lead time for n up to 5,448. A simulation
check in ``vg_pacer_coarse`` holds every cascade to this figure, except one that a destroy
stopped, one the fine level held back, and one whose slot lost entries to a destroy, which can
leave its sub-lists uneven. In ``top_tx_throughput_dcqcn_settled``, with cascades of up to
1,612 entries, every cascade took exactly n + 8 cycles. An entry still beyond the ring
goes back to the last coarse slot of the horizon. That recirculation only happens beyond the
coarse horizon and does not touch the schedule pipeline.

Eligible lists and prefetch
---------------------------

Each class has ``CFG.sublists`` doubly linked eligible sub-lists with heads and tails in
flops, so an append takes one cycle. The pop engine picks one class per cycle in rotation,
among classes with a free prefetch entry and a sub-list that is not waiting for a read, and
reads the next pointer, the departure copy, the interval and the head length of the popped QP.
Two cycles later the entry is pushed into the class's prefetch queue. The credit loop (pop,
push, load, free) is four cycles, which ``CFG.prefetch_depth`` = 4 just covers at one grant
per cycle. A popped QP whose head length has become zero still goes through the prefetch queue
and is sent back as idle by its head register.

Head loop
---------

The class head register holds the QP, its length, interval, *d* and the gap ``L x ivl``.
Prefetch entries carry a gap multiplied at push, so a freshly loaded QP can be granted again
in the next cycle. A QP is presented (``head_valid_o``) when its slot has passed, or at once
in an unlimited class. Once presented, ``head_o`` stays until a take.

.. list-table:: Re-grant of one QP at 400 Gb/s with 162-byte packets
   :header-rows: 1

   * - cycle
     - head register
     - arbiter
   * - T
     - presents q, slot of *d* has passed
     - take of class c
   * - T
     - forms ``d + gap`` and ``(now - allowance) + gap`` beside the compare of *d* with the
       floor, which picks one as ``d'``, and decides to keep q because no other QP of the
       class waits
     -
   * - T+1
     - holds ``d'``; presents q again if the slot of ``d'`` has passed
     - take
   * - T+2
     - same again
     -

A gap of 3.24 ns advances *d* slightly faster than the 3.003 ns clock, so q runs ahead of
``now`` and stops at each slot boundary until that slot has passed, which gives exactly the
configured rate. If the gap is not yet valid at the take (the length or interval has just
changed), the take stores ``base`` and adds the gap in the next cycle, and q is presented
one cycle later.

The take path has to fit in one cycle together with the keep, ring and release decision
that follows it. The two sums and the compare with the floor run side by side, and the two
compares that decide whether the QP is near enough its schedule for the ring (one from *d*,
one from the floor) run beside them too. We build the carries of these 64-bit adds and
compares by hand as a Brent-Kung prefix tree (``tree_add``), because synthesis makes a plain
64-bit add into a ripple chain of about 3 ns at the slow corner. It also folds a carry-select
split back into one chain, so splitting the add in halves does not help.

The gap register follows the head two cycles behind. The first stage forms two partial
products of the length with the halves of the mantissa, and the second adds them and
scales. ``gap_len`` and ``gap_ivl`` record what the gap was computed from, and the gap is
used only while they match the head (``gap_ok``). A gap loaded with its QP stays until the
pipeline has caught up with the new head. The class mode and static interval are taken one
cycle late into ``mode_q`` and ``class_ivl_q``, because they come from the register block
and would otherwise sit in front of the multiply. A change of either marks every queued gap
of the class stale.

At a take, the head keeps its QP only while nothing else of the class waits (prefetch queue,
a ring entry whose turn has come, or a non-empty eligible list). Otherwise the QP goes to the
ring, if its gap is below 32 ns and the ring has room, or back to the schedule pipeline, and
the next QP is loaded in the same cycle. Two refinements keep the head from falling idle for
a cycle:

* If nothing can be loaded in the take cycle (the prefetch queue and the ring are empty and
  the waiting QP is still on its way from the eligible list), the QP stays. Leaving would
  only leave the head empty for a cycle and then load the same QP from the ring.
* A QP with a gap of 32 ns or more does not stay for a ring entry whose turn has not come.
  It goes back to the schedule pipeline and the ring entry is loaded at once, since the slow
  QP would not be due in the next cycle anyway.

The registered selection of the arbiter turns every idle cycle of a head into a lost cycle of
the class. In the case of one 300 Gb/s QP among 81 QPs at 1 Gb/s with 162-byte packets, the
slow QPs fall due together once per 1.3 us and the fast one must catch up within the
allowance. Each idle cycle adds to its lag, and lag beyond the allowance is rate lost for
good.

A length update that changes the head's length holds back a new presentation from the
cycle after the report leaves the input queue until the head has the new length (about four
cycles). The transport reports after every grant, and without the hold a QP granted on
consecutive cycles would be charged the stale length for several packets, with the
difference arriving later through ``adj``. A presented head is not withdrawn, so the grant
in the report's own cycle can still carry the old length. Reports that repeat the current
length, which is the usual case, neither hold the head nor mark the queued gaps stale.

The ring (four entries per class) gives a fast QP a short way back. A ring entry records how
many QPs of its class were waiting ahead of it (eligible list plus prefetch queue) and is
loaded only after that many prefetch loads, so it takes its turn and does not jump the queue.
While the walk lags more than two slots behind ``now``, QPs ahead of a ring entry may still
sit in passed slots that no count covers, so the ring is then open only to QPs within 64 ns
of their schedule.

Tables
======

All per-QP tables except the location table are ``vg_ram_1r1w`` (two-cycle registered read,
a same-cycle read returns the old entry). A table read by two pipelines is kept in copies that
are written together. Every family of linked lists keeps its next and prev tables in one
``vg_pacer_list``, which also writes the links at an append and runs the destroy unlink.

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
     - the family's inserts and unlinks
     - insert copy by inserts and destroy, walk copy by the walk
     - insert copy 1 read and both copies 1 write per fine insert, walk copy 1 read per slot
       (every 16 ns)
     - destroy unlink: insert copy 1 read, both copies at most 1 write
   * - slot flags
     - 1 per slot and family, in flops
     - set by the family's inserts, cleared by the walk's claim and by a pointer jump
     - inserts and the walk, with the slot word
     - with the slot word
     - none
   * - fine next (two banks by the lowest QPN bit), fine prev, one set per family
     - next 29 (QP behind, class, slot, sub-list), prev 13 (QP in front)
     - the family's inserts
     - next by the walk, prev by destroy
     - next 1 write and 1 read, prev 1 write
     - destroy unlink: next 2 reads and at most 1 write, prev 1 read and at most 1 write
   * - coarse next, coarse prev
     - 60 and 21
     - coarse appends
     - next by the cascade, prev by destroy
     - per packet that enters the coarse level: next 1 write and 1 read, prev 1 write
     - destroy unlink: 1 read and at most 1 write each
   * - coarse head
     - 60, one entry per slot and sub-list (256)
     - coarse appends that start a sub-list, unlinks of a head
     - cascade, destroy
     - none
     - per cascade one read per sub-list; destroy unlink: 1 read, at most 1 write
   * - eligible next, eligible prev
     - 13 and 18
     - eligible appends
     - next by the pop engine, prev by destroy
     - next 1 write and 1 read, prev 1 write
     - destroy unlink: 1 read and at most 1 write each
   * - location
     - 3 per QP, in flops
     - appends to either fine family, the coarse level and the eligible lists, pops
     - destroy
     - up to three writes for different QPs
     - destroy: 1 read, 1 write

The coarse and eligible prev words, and the fine next words, hold the list identity (slot or
class, and sub-list) next to the link, so an unlink needs no other state than the location
table. The location codes are none, fine (insert family), cascade (cascade family), coarse
and eligible.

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

The slot words with their 33-bit lap tag took 96 macros before, and the pacer 136.

The location table (24,576 bits) is the one per-QP table that stays in flops, because it
takes several writes for different QPs in one cycle and a 1R1W table has one write port. With
the cascade family it has five write ports (two fine families, the coarse level, eligible
appends and pops). Before the fine level had two families, we
counted the writes at its ports in a run of ``pacer_throughput_class`` (8,192 QPs in one
class, every head taken): three writes fell in one cycle (fine append, eligible append and
pop) in 95,222 of 130,069 cycles. In ``pacer_throughput_spread`` two or three writes fell in
77% of the cycles. To put it behind a write port,
every list would have to record its own entries and exits per QP in tables of its own, which
changes how destroy finds a QP and has not been done.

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
   * - return
     - 0 pick a release register, 1 two partial products of ``L x ivl``, 2 their sum and the
       scale, 3 low half of the add to ``base``, 4 high half, 5 return FIFO

A QP that leaves its head register and is due again at once reaches its head register again
about 18 cycles later (return 7, schedule 4, insert 3, eligible append 1, pop 3).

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
   * - a length update for a presented head
     - held as pending and applied at the take, because ``head_o`` must not change while
       presented. The take still charges the old length. A length of zero is never presented
       again and sends the QP back as idle.
   * - a length change on its way through the report path while the head re-grants its QP
     - the head compares its QP with the reports in report stages 1 and 2 and in the length
       update, and presents nothing new until the changed length is in place
   * - departures near zero after reset, or across the 2^48 ns wrap
     - every time comparison (slot passed, floor, walk and cascade pointers) is a difference
       taken modulo its width
   * - a report activates a QP that is still queued
     - the schedule pipeline ignores an activation of a linked QP. The report writes the head
       length before it queues the activation, and a returning QP reads head-length copy B, so
       whichever of the two comes second sees the other.
   * - a positive correction still on its way while the QP is due in its head register
     - the head compares its QP with the list of positive corrections and presents nothing
       new until the correction is in its hold register
   * - a correction for a QP that is queued, popped, held in a head register or on its way
       back
     - added in place through the departure copy and the update path, and the rest folded in
       on return by the pending-less-seen rule above. A QP with mixed packet lengths is
       therefore charged its true bytes.
   * - destroy while moves are in flight (design review, finding 1)
     - every mover writes the location table. The sequencer stops the walk, the cascade, the
       pops and the schedule pipeline's returns, waits until all of them are idle, reads the
       location and unlinks the QP from that list, flushes it from the head unit, then lets
       the returns drain before it pulses ``qp_done_o``
   * - destroy of a presented grant
     - the flush drops ``head_valid_o`` in the cycle after it. A take in the flush cycle is a
       grant and is counted.
   * - a flushed QP loaded into a head register in the flush cycle
     - the load still pops the entry but leaves the head empty
   * - returns of a destroyed QP still in the return path
     - the schedule pipeline drops a return for a QP that is not created, and destroy does not
       complete until the return path is empty, so a re-created QP never meets them
   * - stale link words of a destroyed QP (design review, finding 6)
     - lists are doubly linked, so the unlink mends both neighbours and the list's head and
       tail, and a re-created QP starts from no list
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
   * - the schedule and head-length tables after reset
     - swept in ``num_qp`` cycles. The sweep gives way to every other write of these tables
       and repeats its entry in the next cycle. A report for a QP the sweep has not reached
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
       FIFO. A create is complete one cycle after it leaves the queue.

Open issues
===========

A negative correction for a QP that already sits in a fine or coarse calendar slot lowers its
*d* in the departure copy, but the QP stays in its slot and is only offered when that slot has
passed. By then the corrected *d* is in the past and the floor at the next take absorbs the
correction. A QP charged 4,194 bytes per packet that sends 162 therefore gets about 4% of
its rate once it shares its class (``top_tx_adj_slow_class``). Placing the QP again at its
corrected slot and dropping the old placement when it surfaces does not work here, because
the next and prev tables are indexed by QPN. A second placement in the same family of lists
overwrites the links that the old one still needs. A fix needs an unlink from a fine or
coarse sub-list that runs beside the walk and the appends, with its own read of the next
table, and has not been built.

That test would not pass on the move alone. Its 120 QPs need 0.67 grants per cycle, and each
grant costs the schedule pipeline two operations, the return of the QP and the correction
in the report that follows. At one operation per cycle that is at most 0.5 grants per cycle,
so corrections to queued QPs would also have to bypass the schedule pipeline's issue slot.

With 8,192 QPs and mixed packet lengths (``top_tx_throughput_dcqcn_settled``) the pacer
gives 0.9570 grants per cycle. Before the cascade had a port of its own, a cascade took the
fine level's only insert port and held up the schedule pipeline's returns for up to 524
cycles, and the test gave 0.9529. Now no run without a grant is longer than one cycle, and
the remaining shortfall does not come from the calendar.

Configuration limits
====================

``CFG.sublists`` must be a power of two. At the proof size (one sub-list, 8 fine and 4 coarse
slots) the same RTL runs with one cursor per walk, and a cascade hands out an entry every
other cycle.

Timing
======

``make synth SYNTH_TOPS=vg_pacer`` at the ASAP7 slow corner against 3.0 ns puts the worst
register-to-register path of the pacer on its own at -89.7 ps in the last run, with 54
failing endpoints, all in the class head units. Earlier runs of the same target on nearby
versions of the RTL gave -213.2 ps, -208.7 ps, -129.2 ps and -48.3 ps on the same take-loop
paths, so the figure moves by 100 ps and more between runs. In the same run
``make synth SYNTH_TOPS=vg_top`` put the worst path of the pacer inside the top at -125.3 ps
(schedule pipeline, write forwarding into the correction multiply). The paths below zero in
the unit run:

.. list-table::
   :header-rows: 1

   * - from
     - to
     - worst slack (ps)
   * - ``head``
     - ``head`` (departure, take loop)
     - -89.7
   * - ``u_sched.adj_snoop_amount_o``
     - ``ring_item`` (correction added to a queued entry)
     - -82.3
   * - ``head``
     - ``ring_item`` (departure of a QP sent to the ring)
     - -81.5
   * - ``u_sched.adj_snoop_amount_o``
     - ``pf_item``
     - -44.5
   * - ``gap``
     - ``head``
     - -36.4
   * - ``adj_held_amount``
     - ``head``
     - -26.7
   * - ``gap``
     - ``ring_item``
     - -15.3

The worst path still runs through chains of full adders, so synthesis rebuilds part of each
hand-built carry tree as a ripple chain. These paths are open, and layout will add to them.
