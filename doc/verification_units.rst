================
Unit testbenches
================

Event pipeline
==============

``tb_evpipe`` in ``dv/unit/evpipe/`` builds the event pipeline as it sits in the block:
``vg_evpipe`` with the real ``vg_ctx`` and ``vg_rpalu``. The testbench drives the rx port,
the config, byte and timer inputs, ``prm_i``, ``now_us_i`` and ``drain_req_i``, and takes
the four side-effect outputs with a random ready. The reaction datapath is checked bit for
bit by its own tests, so here we look at the pipeline around it.

Checking
--------

The testbench carries its own model of the event rules, written from the specification,
with the rate fractions and the rounding of the cut and the average. It keeps every QP's
context and, per QP, a queue of waiting events for each input. Config events keep one
queue for all QPs, because their FIFO answers them in order. Each trace record is matched
to the oldest waiting event of its QP on the input the record names (a CNP, a byte
increase, a timer flag, or ``cfg``). The model applies that event to the QP's previous
context at the record's ``now_us``, and the record must show the same op flags and every
context field. A deadline of a timer that is not armed is not compared. A record with no
flags comes from a timer event, or from a byte event of a class that is not active, and the
count that leaves with it (``stat_timer_o`` or ``stat_byte_o``) tells which.

Events that leave no record are settled as soon as nothing waiting can change their fate.
A CNP or timer event for a QP that does not exist, a CNP of an inactive class and a timer
event of an old generation are settled when they are taken. A byte event found stale is
recognized by a byte count in a cycle without a byte record. Its QP is the one read from
the context store seven cycles earlier, which is the read-to-write-back distance of the
pipeline notes, and every record is also checked to come exactly that far after a read of
its QP.

The side effects of each record go into expected queues for ``rate_o``, ``arm_o``,
``epoch_o`` and ``qpctl_o``, following the side-effect table of the pipeline notes, and
each output must match its queue in order and hold its payload until taken. Config
responses must come in order with the right status and context.

At settled points the generator stops and the pipeline runs dry. Then every event still
waiting must be one that leaves no record, every expected side effect must have come, and
the counts must match: ``CNP_RX``, ``CNP_IGNORED``, ``RATE_CUTS``, ``TIMER_EVENTS`` and
``BYTE_EVENTS`` per class, and the CNP drops. An overflow drops whichever CNP arrives, so
under overflow only the sum of ignored, absent, overflowed and never-applied CNPs is fixed.

The random tests also write the trace to ``evpipe_trace.txt`` with every class parameter
change, and the post-step ``evpipe_replay.py`` replays it through ``TraceChecker`` of the
reference model.

Traffic
-------

A create or destroy is only sent to a QP whose earlier events have all been read from the
context store, and no event is sent to that QP until its response. Otherwise the order
between a command and the QP's other events is free, and a waiting event could land on
either side of it. Context reads and writes mix freely with the other events. During
traffic a commit only changes numeric parameters, and a class changes between DCQCN and
static mode only at a settled point, for the same reason. CNPs of one QP are at least 16
cycles apart except where a test asks for overflow.

Commits follow the register block's protocol: wait for ``cnp_room_o``, raise
``drain_req_i``, wait for ``drained_o``, switch the parameters of one class and release.
While draining, a context read two cycles after ``drain_req_i`` is seen high fails the test,
and once ``drained_o`` is high any record, response, count, side effect or context read
fails it too.

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
   * - ``evpipe_order``
     - Directed issue order with issue held by ``drain_req_i`` until every head is loaded.
       Four events of one QP must come in the order CNP, config, byte, timer at offsets 0,
       3, 6 and 9. A timer event of another QP passes a byte event held by the hazard (0, 1,
       3). A held byte head also holds the timer event of its QP and the byte event behind
       it (0, 3, 4, 6). Four QPs go back to back (0, 1, 2, 3). The byte events carry the
       epoch after the CNP, so a byte event issued before its CNP would be lost. Timer
       events applied 5,000 us, 51,246 us (``L_max`` at full size) and 2^17 - 1 us after
       both deadlines must decay and increase, and one applied 2^17 us after them must
       change nothing. Then the
       CNP latency, ``cnp_room_o`` against every fill level from 0 to 40 CNPs under drain,
       and ``rate_o``, ``arm_o`` and ``epoch_o`` held in turn under 40 CNPs.
   * - ``evpipe_storm``
     - CNPs for 256 QPs in every cycle for 4,000 cycles. Then the same with a commit asked
       for every 300 cycles, once with CNPs in every cycle and once in 7 cycles of 8. Then
       one QP in every cycle for 400 cycles, which must overflow the CNP FIFO.
   * - ``evpipe_random_few``
     - 40 rounds of random mixes over 6 QPs and 2 absent ones, with random side-effect
       back-pressure and stalls of up to 70 cycles, stale generations and epochs, jumps of
       ``now_us`` and random class parameters.
   * - ``evpipe_random_many``
     - 16 rounds over all 8,192 QPs, created in random classes.
   * - ``evpipe_proof_random``, ``evpipe_proof_storm``
     - The same at the proof size (4 QPs, CNP FIFO of 8, side queues of 4), with CNPs at
       QPNs out of range.
   * - ``evpipe_timer_starve``
     - A timer event for a QP that always has a byte event waiting (issued every third cycle)
       for 3,000 cycles, then 20 timer events of other QPs while CNPs for 64 QPs come in
       every cycle for 2,000 cycles. Each timer event's record must follow within 35 cycles
       of the testbench queueing it: the specification's 24 cycles at issue, 4 to reach the
       head of the timer input and 7 from issue to the record. Last, CNPs in every cycle for
       8,000 cycles with a timer event always waiting, so the CNP FIFO fills to half: timer
       records must be at most 1,040 cycles apart and no CNP may be dropped.
   * - ``evpipe_byte_wait``
     - First, with issue held until every head is loaded, CNPs of four QPs, then a CNP, a
       config event and a byte event of a fifth. The byte event is urgent after the four CNPs
       and must go ahead of its QP's CNP and config event (0, 1, 2, 3, 4, 7, 10). Then CNPs
       in every cycle for 16 QPs in turn, for 256 cycles, so each QP gets exactly 16.
       A byte event for one of the QPs is queued as the stream starts, then six in line for
       six of them, then 18 in line (as many as the byte counter's queue and the byte input
       hold), the first two for QPs outside the stream. No byte event may be applied after a
       CNP of its QP from the stream, and the *k*-th in line must leave the pipeline (a
       record or a stale count) within 9 *k* + 11 cycles of the testbench queueing it: 9 open
       cycles at issue for each event in line, 4 to reach the head and 7 from issue to the
       record. The stream passes failed on the design without a byte wait limit, where every
       byte event waited out the stream and was applied after its QP's 16 CNPs. Last, with
       issue held, 17 byte events of other QPs and then one of QP 19, while QP 19 gets 16
       CNPs 16 cycles apart with CNPs of two other QPs after each. All 16 CNPs must be
       applied, and the byte event of QP 19 must not be applied after any of them. This case
       failed with the 4-bit epoch and a byte wait that held back only the byte event's own
       QP: the event was applied after all 16 CNPs.

Results
-------

Seeds are those of the test list.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - test
   * - CNP at ``rx_i`` to ``rate_o``
     - 10 cycles
     - 10 cycles (trace record 9)
     - ``evpipe_order``
   * - spacing of same-QP events, both ready
     - exactly 3 cycles
     - 3 cycles, every pair
     - ``evpipe_order``, ``evpipe_storm``
   * - CNPs of distinct QPs applied per cycle
     - 1
     - 3,000 in 3,000 cycles, no drop
     - ``evpipe_storm``
   * - commits under distinct-QP CNPs
     - no drop
     - no drop. 4 commits complete with CNPs in every cycle, 10 with 7 in 8
     - ``evpipe_storm``
   * - same-QP CNPs in every cycle for 400 cycles
     - overflow counted
     - 203 overflows, applied 3 cycles apart
     - ``evpipe_storm``
   * - CNPs applied while one side output is held
     - at most ``side_fifo_depth``
     - 16
     - ``evpipe_order``
   * - ``drain_req_i`` to ``drained_o``
     - none
     - 0 cycles idle, 90 cycles with random back-pressure
     - ``evpipe_order``, ``evpipe_random_few``
   * - timer event at the input to its record, behind a same-QP byte stream
     - 35 cycles
     - 19 cycles
     - ``evpipe_timer_starve``
   * - the same, behind CNPs in every cycle
     - 35 cycles
     - 18 cycles over 20 events
     - ``evpipe_timer_starve``
   * - timer records behind CNPs in every cycle for 8,000 cycles, CNP FIFO half full
     - 1,040 cycles apart, no CNP dropped
     - 42 records, at most 1,025 cycles apart, no CNP dropped
     - ``evpipe_timer_starve``
   * - byte event queued to leaving the pipeline, behind CNPs in every cycle
     - 20 cycles alone, 65 for the sixth in line, 173 for the 18th
     - 15 cycles alone, 40 for the sixth, 97 for the 18th
     - ``evpipe_byte_wait``
   * - byte event behind 17 others while its QP gets 16 CNPs
     - discarded as stale
     - discarded, all 16 CNPs applied before it
     - ``evpipe_byte_wait``

Gaps
----

The testbench rests on facts from the pipeline notes as well as the specification: one
context read per event at a fixed distance before write-back, counts in the write-back
cycle, and the side-effect table. The order between inputs of one QP is checked exactly only
in the directed cases of ``evpipe_order``. The random tests see it only through its effect
on the contexts. No create or destroy meets another event of its QP in flight, and no class
changes mode under waiting events.

Timebase and timing wheel
=========================

``tb_twheel`` in ``dv/unit/twheel/`` drives ``vg_twheel`` alone. It keeps the timebase as
a 72-bit sum of ``TB_INC`` and checks ``now_ns_o`` and ``now_frac_o`` in every cycle. Beside
it runs the same sum without the 2^48 wrap, and ``now_us_o`` must equal it divided by 1,000
in every cycle, except within 80 cycles of a load, where it may only hold its old value or
trail the exact one.

For the wheel the testbench keeps each QP's arm: deadline, generation, and the cycle in
which ``now_us_o`` reached the deadline. A timer event must belong to a QP that is armed and
due, carry its generation, and come only once, and the QP is then idle until it is armed
again. An arm, re-arm or disarm is only presented for a QP that is idle or at least 2 us
before its deadline, so every event belongs to exactly one arm. Arms wait in one queue and
are presented at most one per cycle, keeping each QP's order. At the end every due node
must have fired, every other node is disarmed, and no event may follow for 12 us.

The lateness of an event is counted from the cycle its deadline was reached to the cycle
it is presented. The 4 us bound of the specification holds only while ``timer_ready_i`` is
high and no bank is busier than one operation per cycle in any microsecond, so it is
checked in the load test at 333 MHz, for events due after the last cycle with
``timer_ready_i`` low. The random test runs time at 50 ns a cycle to reach far deadlines.
There a cascade can exceed a bank's microsecond, so it checks only that nothing is lost
(an event within 400 us).

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
   * - ``twheel_timebase``
     - Five increments (333 MHz, 1 ns, 100.5 ns, the largest and a small odd one), each with
       a load: just below the 2^48 ns wrap, 999 ns, just below a microsecond, 2^47 ns and 0.
       Then ten random increments with random loads.
   * - ``twheel_random``
     - First one QP is armed with a passed deadline and armed again 5 us ahead while its
       event waits at a held ``timer_o``. The waiting event and a second one at the new
       deadline must both come. Then 150,000 cycles of arms over all QPs: deadlines 1 to 100 us ahead, 100 to 4,095 us
       ahead, and already passed, later re-arms in place, earlier re-arms, disarms and new
       generations. ``timer_ready_i`` is held low for 4,000 cycles while arms go on, and is
       high 7 cycles in 10 for another 20,000.
   * - ``twheel_load``
     - The specification's timer load: 8,192 QPs with K = T = 55 us, a CNP-like arm every
       56 us at a random phase per QP and a re-arm at ``now_us`` + 55 us after every event.
       400 us are measured with ``timer_ready_i`` high and 200 us with it high 9 cycles in 10.
   * - ``twheel_proof_random``
     - ``twheel_random`` at the proof size (4 QPs, 8 slots, one bank).
   * - ``twheel_flood``
     - Arms into bank 0 at one per cycle for 200 us, over 512 QPs that are each moved to
       ``now_us`` + 30 us before they fall due, so their nodes surface and are linked again,
       while eight other QPs of the bank are armed 3 us ahead every 1,000 cycles. In the
       second 100 us half of the moves go to 5 to 24 us ahead, which moves many deadlines
       earlier and makes relinks. Lateness is checked against the walk share's bound,
       4 us + (12 x 2,048 + 2 x 8,192) cycles, because the bank is above one operation per
       cycle.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - test
   * - timer lateness at the timer load, ``timer_ready_i`` high
     - at most 4 us
     - worst 0.74 us, mean 0.40 us over 58,538 events
     - ``twheel_load``
   * - the same, ``timer_ready_i`` high 9 cycles in 10
     - none
     - worst 0.78 us, mean 0.43 us
     - ``twheel_load``
   * - timer lateness with arms into one bank at one per cycle
     - 127 us (walk share)
     - worst 3.44 us over 369 events, 0.857 arms taken per cycle
     - ``twheel_flood``
   * - ``now_us`` exact after a load
     - within 80 cycles
     - 65 cycles
     - ``twheel_timebase``
   * - longest ``arm_ready_o`` low after the sweep
     - 8 cycles
     - 1 cycle at the load, 0 random (2 at the proof size), 5 in the flood
     - ``twheel_load``, ``twheel_random``, ``twheel_flood``
   * - arms taken while ``timer_o`` is held 4,000 cycles
     - arms go on
     - 482
     - ``twheel_random``
   * - worst lateness at 50 ns a cycle after output stalls
     - none
     - 43.3 us
     - ``twheel_random``

Gaps
----

The wheel is armed again while an event of the same QP waits only in the directed case at
the start of ``twheel_random``. The 4 us bound is checked only at the timer load, and the walk
share's bound only in the flood of one bank, where the measured lateness is far below it.

Pacer
=====

``tb_pacer`` in ``dv/unit/pacer/`` drives ``vg_pacer`` alone, at the full size or, with
``VG_TB_PROOF``, at the proof size. The testbench plays the units around it. It sends
``RU_CREATE``, ``RU_RATE``, ``RU_DESTROY`` and ``RU_STATIC`` on ``ivl_i`` at most one per
cycle, with intervals worked out from the rate by the rounding rule of the specification. It
runs the timebase at 3.003 ns per cycle with its 24-bit fraction, and a timebase load is
made only while no QP exists. The transport keeps a queue of packet lengths per QP and sends
a report whenever the head changes. A grant charged with an old length adds the difference
to the ``adj`` of the next report, and the adj test adds random corrections of up to 2,000
bytes on top. The arbiter behaves like the transmit arbiter as far as the pacer can tell. It
keeps a selected class while the class's head waits, takes it when its random ready is high,
and otherwise moves to a class that has a head.

Checking
--------

The testbench keeps its own departure time for every QP, from the rule of the
specification: ``d' = max(d, now - allowance) + L x ivl``, with ``L x ivl`` truncated to
16 fraction bits and ``now`` taken with the upper 16 bits of its fraction. ``L`` is the
length the grant charged, ``ivl`` the QP's interval or the class static interval. Where the
specification leaves a latency open, the model keeps the earliest departure that any
reading allows, so a take before it is early under every reading. A second, latest model
serves for lateness and for the check that no backlogged QP is forgotten.

.. list-table:: Latencies the testbench allows
   :header-rows: 1

   * - case
     - allowance
   * - new interval (rate or static) in use
     - 14 cycles after ``ivl_i``, the 32-cycle CNP budget less the event pipeline (10) and
       the reciprocal (8)
   * - report length in force at the head
     - 16 cycles, counted back from the start of the offer, because a presented head is held
   * - ``adj`` applied to the departure
     - 16 cycles, and then one more departure, since the pacer notes fold a correction in
       when the QP comes back from its head register. A negative ``adj`` also lowers the
       floor of every max until then.
   * - create to the first report
     - 4 cycles after ``RU_CREATE``
   * - a QP surely waiting for the head-register rule
     - backlogged for 64 cycles and due 96 ns after the end of its slot

On every take the QP must exist (or be under destroy), belong to the class, carry a
non-zero length that was in force, have had a report since its create, and not be earlier
than its departure. Unlimited classes are not timed. Every offered head is checked in every
cycle: it must be a created QP of its class, offered in one class only, and a fresh offer must
not show a QP whose length has been 0 for more than 16 cycles. A head must stay until it is
taken, unless its QP is being destroyed or its length went to 0. Once ``qp_done_o`` has
named a destroyed QP, it may not be offered or taken until it is created and reported
again. A ``qp_done_o`` that names no create or destroy under way fails the test. Reports
for QPNs out of range, for absent QPs and with the wrong class must show as
drop pulses, and a report that meets a destroy may be counted or not. Two reports are sent
in the reset sweep, where they must be taken and dropped as not created. ``bl_ready_o`` may
only be low within 16 cycles of a taken report or 4 cycles of a create or destroy on
``ivl_i``, since the report path can only be full then.

When the arbiter takes every head, a backlogged QP that is more than 2 us past its latest
departure fails the test, and lateness is measured against the latest departure. Its bound
is the class ``allowance_ns`` (256 ns), because a QP that is regularly later than the
allowance loses rate. For the head-register rule, every take is compared with the previous
take of its class. If another QP of the class was surely waiting at that earlier take, the
same QP may not be taken again. Every run ends with a drain in which the arbiter takes every
head and every transport queue must empty.

Tests that keep QPs backlogged at a constant rate write their takes to ``pacer_takes.txt``.
The post-step ``pacer_rates.py`` computes the window rate of the specification with
``sliding_window_rates`` of the reference model, over windows of 100 us every 10 us that
start 20 us after the QP's first take, and each must be within 0.5% of the rate.

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
   * - ``pacer_proof_random``, ``pacer_proof_random_2``, ``pacer_random``
     - 300,000 cycles over DCQCN, static and unlimited classes at 1 to 400 Gb/s, packets of
       64 to 4,194 bytes, take rates of 5% to 100% per cycle, report gaps, rate changes and
       reports that must be dropped. Proof size with two seeds, and 16 QPs at full size.
   * - ``pacer_proof_unlink``, ``pacer_unlink``
     - Destroys among reports and rate changes, of QPs that are offered, eligible, waiting
       in the calendar, just taken or empty. A destroyed QP is created again 0 to 20 cycles
       after ``qp_done_o`` in a random class. Creates and destroys go one at a time, as
       through the command register. Proof size and 32 QPs at full size.
   * - ``pacer_unlink_slow``
     - ``pacer_unlink`` with QP rates of 0.25 to 1 Gb/s, so that most backlogged QPs wait in
       the coarse calendar, several to a slot, and destroys unlink them there.
   * - ``pacer_proof_wrap``
     - ``pacer_proof_unlink`` 200 us before the 2^48 ns wrap, reached by forward loads.
   * - ``pacer_proof_load_back``
     - The same after a single load that moves the time backward.
   * - ``pacer_proof_adj``
     - Three QPs with random ``adj`` on half the reports, every head taken.
   * - ``pacer_proof_line_rate``
     - One QP at 400 Gb/s with 162-byte packets, every head taken, window rate checked.
   * - ``pacer_proof_modes``
     - Two static classes, one unlimited and one DCQCN class side by side. Rate updates sent
       to static QPs must not change their pacing. Window rate checked.
   * - ``pacer_proof_head_rule``, ``pacer_head_rule``
     - One 400 Gb/s QP and three slower ones per class, with arbiter stalls of 50 to 400
       cycles so that several fall due together.
   * - ``pacer_rates``
     - 48 QPs at 1 to 400 Gb/s, near half a grant per cycle in all, every head taken,
       lateness and window rate checked.
   * - ``pacer_throughput_class``
     - 8,192 QPs in one class at 1.2 times the fair share (1,875 LSB), 162-byte packets,
       the class taken whenever it has a head. 40,000 cycles are measured after 40,000.
   * - ``pacer_throughput_spread``
     - 8,192 QPs over all classes at 400 Gb/s with 4,194-byte packets.
   * - ``pacer_turns_class``, ``pacer_turns_spread``
     - The loads of ``pacer_throughput_class`` and ``pacer_throughput_spread``, with the head
       register rule checked on every measured take: a class must not take the QP of its
       last take again while another of its QPs has waited since 64 cycles before that take
       with its slot passed.
   * - ``pacer_turns_spread_settled``
     - ``pacer_turns_spread`` with the window opened 30,000 cycles after the creates instead
       of 20,000, once the 8,192 activations of the start have issued (``+warmup=30000``).
   * - ``pacer_create_early``
     - ``pacer_rates`` with creates from 24 cycles after reset, as soon as the context
       sweep has passed the QP.
   * - ``pacer_walk_divert``
     - 64 QPs of class 0 at 20 Gb/s with 162-byte packets, three times what one grant per
       cycle serves, so every class 0 QP comes back behind its schedule and skips the
       calendar. Beside them 32 QPs of class 1 at 2 Gb/s with 4,194-byte packets reach their
       heads only through the fine calendar's walk. Class 1 is taken whenever it offers a head
       and class 0 in every other cycle. Lateness is checked on class 1 only, class 1 must
       get at least 90% of the takes its rate gives, and the two classes together must take
       a head in 99% of the cycles.
   * - ``pacer_prompt``
     - Four classes under a random arbiter for 240,000 cycles. Class 0 holds 32 QPs at
       20 Gb/s with 162-byte packets, about four times what the port serves, so each is
       behind its departure at every placement and take and comes back through the straight
       path to its eligible list, and the class must never be prompt. Class 1 holds one QP at
       10 Gb/s and class 2 four at 2 Gb/s, with 4,194-byte packets, and class 3 two at 45 Gb/s
       with 162-byte packets. A QP whose model departure after a take lies at least 256 ns
       ahead (16 ns for a gap below 32 ns, which keeps it in its head or ring) must find its
       class prompt at its next take, once its head has been shown for three cycles. Classes 1
       and 2 must each have four such takes, the lone QP of class 1 must leave its class not
       prompt after each take, and class 3 must be prompt in some cycle.
   * - ``pacer_adj_pop``
     - 48 trials, each a fresh QP at 10 Gb/s alone in class 0, activated with three packets
       of 1,000 bytes and corrected by +2,000 bytes 0 to 23 cycles later, so the correction
       meets the QP in every stage from the schedule pipeline to its head register.
       Lateness is checked on every take.
   * - ``pacer_adj_slow``
     - A QP at 1 Mb/s waiting in its head register and one at 10 Mb/s waiting in the
       calendar each get a correction of +16,383 bytes. Neither may be taken early, and the
       first may not be taken again in the rest of the run.
   * - ``pacer_create_adj``
     - Eight rounds in which the destroy of a QP parked in the coarse calendar holds the
       schedule pipeline while a QP is created in a static class and reported with a
       correction of +2,000 bytes 0 to 7 cycles later. The correction must use the static
       interval, so no take may come early.
   * - ``pacer_reload``
     - Three rounds of 16 QPs at 10 to 100 Gb/s for 20,000 cycles, a drain, a destroy of
       every QP and a timebase load back to the start of the round, so the fine calendar
       revisits the slots of the round before.
   * - ``pacer_sweep_drops``
     - ``pacer_proof_adj`` at full size, with three reports right after reset: one for a
       swept QP that was never created, then two for QPs the sweep has not reached, so that
       both kinds of not-created drop fall in one cycle. Every drop must be counted.
   * - ``pacer_sweep_load``
     - Four QPs of an unlimited class (3, 10, 17 and 24) created from cycle 24, with
       500-byte packets, taken and reported in every cycle through the sweep. The create of
       QPN ``num_qp - 2`` sent 16 cycles after the sweep would end at one entry per cycle must
       complete within 32 cycles.
   * - ``pacer_destroy_busy``
     - Each class keeps one QP at 400 Gb/s in its head register (classes 0 to 3 unlimited),
       and the transport reports 4,194 bytes but sends 162, so every grant brings a
       correction of -4,032 bytes 40 cycles later. Sixteen QPs at 1 to 3 Gb/s in classes 4 to
       7 wait in the return path for their reports. 24 QPs, idle or parked in the calendar
       at 1 Gb/s, are destroyed one at a time, the first two while every head is taken and
       the rest at 60% takes. Each destroy must end within 64 cycles plus 2 per backlogged QP
       of its ``RU_DESTROY``. Every report under the wait rule of the interface specification
       (Backlog reports) must be folded where the report path checks it, and each slow QP
       must get its rate within 2% over the destroys.
   * - ``pacer_destroy_wait_late``
     - ``pacer_destroy_busy`` with every report 93 cycles after its grant. The rates are
       measured, not checked.

Results
-------

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
     - test
   * - heads taken per cycle, 8,192 QPs in one class, 162 B
     - 1
     - 1.0000 (40,000 in 40,000 cycles)
     - ``pacer_throughput_class``
   * - heads taken per cycle, 8,192 QPs over 8 classes, 4,194 B
     - 1
     - 1.0000
     - ``pacer_throughput_spread``
   * - takes of a QP again while another QP of its class waited, full backlog
     - none
     - none in one class (40,000 takes checked), 646 over 8 classes (known issue, see the
       pacer notes under Open issues), and none over 8 classes once the activations of the
       start have issued (40,000 takes checked)
     - ``pacer_turns_class``, ``pacer_turns_spread``, ``pacer_turns_spread_settled``
   * - one QP at 400 Gb/s, 162 B, takes per cycle
     - 0.9269
     - 0.9268
     - ``pacer_proof_line_rate``
   * - worst window rate error
     - 0.5%
     - 0.003% (400 Gb/s), 0.018% (static 5 Gb/s), 0.063% (48 QPs)
     - ``pacer_proof_line_rate``, ``pacer_proof_modes``, ``pacer_rates``
   * - worst lateness, every head taken
     - 256 ns (allowance)
     - 45 ns (one QP), 180 ns (48 QPs), 212 ns (modes), 223 ns (adj), 57 ns (walk beside a
       skipping stream), 225 ns (a correction at every stage)
     - ``pacer_proof_line_rate``, ``pacer_rates``, ``pacer_proof_modes``,
       ``pacer_proof_adj``, ``pacer_walk_divert``, ``pacer_adj_pop``
   * - destroy to ``qp_done_o``
     - 64 cycles plus 2 per backlogged QP (``pacer_destroy_busy``)
     - at most 30 cycles (full size), 24 (proof size), 19 under a correction in nearly every
       cycle
     - ``pacer_unlink``, ``pacer_unlink_slow``, ``pacer_proof_unlink``,
       ``pacer_destroy_busy``
   * - reports folded under the wait rule
     - all
     - 5,374 of 5,374 (reports 40 cycles late), 4,830 of 4,830 (93 cycles late)
     - ``pacer_destroy_busy``, ``pacer_destroy_wait_late``
   * - takes of waiting QPs that found their class prompt
     - all
     - 39 of 39 (class 1), 21 of 21 (class 2)
     - ``pacer_prompt``
   * - cycles in which the behind-rate class was prompt
     - 0
     - 0 of 240,000
     - ``pacer_prompt``

Until the destroy sequencer waited only for the returns already past the wait buffer, the
full-size tests measured up to 93 cycles, because the settle waited for the whole return
path and the schedule pipeline to be empty. The interface specification bounds a destroy from
its trace record (Commands, Destroy time).

Gaps
----

Class modes and ``allowance_ns`` do not change under traffic, and the longest stall of the
arbiter, like a PFC pause, is 3,000 cycles in the unlink tests. Duplicated list entries of an
unlimited QP are caught only through the head-register rule and the drain, since unlimited
takes are not timed. The latencies in the table above are the testbench's, not the
specification's, and a design slower than them fails here.

The prompt flag is checked only at takes that come two or more cycles after the head is first
shown, because the flag follows a wait in the head register or ring by two cycles. Class 3 of
``pacer_prompt`` is taken within a cycle of its head nearly every time, so its ring and head
waits were checked at 2 takes in the last run, beside the class going prompt in 1,474 cycles.


Byte accounting
===============

``tb_txacct`` in ``dv/unit/txacct/`` drives ``vg_txacct`` alone at full size with B = 1,000
bytes in every class. Its model follows the specification's byte counter: every epoch write
restarts the QP's count, an epoch write goes before a completion accepted in the same cycle,
and a completion that reaches B gives one event with the QP's epoch and keeps the rest. The
byte events must come out in the model's order with the model's QPN and epoch, and none may
be left over.

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
   * - ``txacct_advances``
     - One QP at a time keeps 900 bytes, then takes 16, 20, 100 or 32 epoch writes with no
       completion, then seven completions of 300 bytes. The 4-bit epoch is back at the kept
       value after 16 and 32 writes.
   * - ``txacct_random``
     - 200,000 cycles of completions in nine cycles in ten over six QPs, with runs of up to
       40 epoch writes to one QP and none of its completions, single epoch writes that meet
       completions of the same QP, and the byte events taken three cycles in four.

Both tests failed on the design that compared the 4-bit epoch (the 16th and 32nd writes of
``txacct_advances`` gave an event one completion early), and pass on the restart tag.
Removing any one of the tag forwarding paths makes ``txacct_random`` fail.


Notification point
==================

``tb_np`` in ``dv/unit/np/`` drives ``vg_np`` alone at the proof size (4 QPs, a scrub visit
every 16 cycles) with a timebase of 255 ns per cycle, N = 50 us and the packet builder always
ready. Every accepted request is checked against the N rule in the testbench's whole time,
which does not wrap.

.. list-table::
   :header-rows: 1

   * - test
     - what it runs
   * - ``np_proof_wrap``
     - All four QPs created. One QP, the victim, gets a request, then CE marks for the other
       three come in every cycle. A victim mark inside N must send nothing. After 2^30 ns
       plus N/4, where the stamp's low bits fall inside the old window, a victim mark must
       send a request within 64 cycles. About 4.2 million cycles.
   * - ``np_proof_random``
     - 8 million cycles at 2^16 ns per cycle with N = 2^23 ns, so a stamp is old enough for
       the scrub after 512 cycles. One QP is marked in a quarter of the cycles and the others
       in bursts of 2 to 40 marks about every 500 cycles. The packet builder is ready in six
       cycles in ten and stalls for about 100 cycles at a time, so requests wait in the queue
       while scrub visits meet queueing marks. Only the N rule and the assertions check here,
       and the test fails if the scrub forgot no time (it forgets about 6,500 and is refused
       the write port about 70 times).
   * - ``np_proof_port``
     - 400,000 cycles with N = 0 and a mark in 3 cycles of 10. The testbench stands in for the
       arbiter, which allows the request in half of the cycles, and the builder is ready in
       half. ``CNP_CLASS`` moves in 2 cycles of 100, and a destroy or a create of a random QP
       is issued in 3 cycles of 100 while none waits. A request must carry the class in force until its first cycle
       at the port and then keep its QP and class until it is accepted. A destroy must drop
       every request of its QP not shown by then, and every other request must be sent. The
       test fails unless destroys and class moves both met a request that was still waiting
       (about 1,100 requests are dropped by a destroy and 33,000 shown).

``np_proof_wrap`` failed on the scrub that used only cycles without a mark, because the
victim's stamp was never visited and its mark after the wrap found it in its window. It
passes with the scrub lane. Removing any one of the scrub lane's four forwarding paths makes
``np_proof_random`` fail on the N rule; at 2 million cycles one of them still passed.
