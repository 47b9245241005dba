=====================================
Event pipeline and context store
=====================================

The event pipeline (``vg_evpipe``) is the only reader and writer of the reaction-point
contexts. It takes CNPs from the receive metadata and config, byte and timer events from the
other units, issues one event per cycle, reads the QP's context, brings it up to date from
the events still in flight, applies the event rules and the reaction datapath
(``vg_rpalu``), and writes the result back. Every applied event leaves a trace record, and
the side effects go to the reciprocal unit, the timing wheel, byte accounting and the
notification point.

The contexts live in ``vg_ctx``, one ``vg_ram_1r1w`` of ``num_qp`` entries of
``vg_rp_ctx_t``. The pipeline is split into four modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``vg_evpipe``
     - issue history, pipeline registers, forwarding, write-back, trace and counts
   * - ``vg_evpipe_issue``
     - the four input FIFOs, the arbiter and the timer and byte ages
   * - ``vg_evpipe_rules``
     - the event rules outside the rate datapath (timers, epoch, generation, state)
   * - ``vg_evpipe_side``
     - the four side-effect queues and their room check


Pipeline
========

Cycles are counted from the arbitration cycle, in which the event is at the head of its
input FIFO. ``RPALU_LAT`` is 3, and the offsets after the rules stage move with it.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - 0
     - arbitration
     - pick one head, check the QP against the last ``RPALU_LAT - 1`` issues
   * - 1
     - read
     - context RAM read issued
   * - 2
     - read wait
     - RAM output register
   * - 3
     - select
     - RAM data or a written-back result, class parameters looked up
   * - 4
     - rules
     - youngest result taken from the datapath output, event rules, datapath input
   * - 5, 6
     - datapath
     - ``vg_rpalu`` stages, the rules outcome waits beside it
   * - 7
     - result
     - datapath output merged, rate-timer decision
   * - 8
     - write-back
     - RAM write, trace, config response, counts, side effects queued
   * - 9, 10
     - history
     - written results kept for forwarding

A CNP that is at ``rx_i`` in cycle *t* is at the head of the CNP FIFO in *t* + 1, is written
back in *t* + 9 and is presented on ``rate_o`` in *t* + 10, when nothing else is waiting.
With the reciprocal unit (about 10 cycles) and the pacer (2) that is well inside the 32
cycles the specification allows.

Forwarding
----------

The RAM read in cycle 1 returns every result written before that cycle. A later result of
the same QP is taken from the pipeline instead. If the older event was issued *d* cycles
earlier, its result comes from:

.. list-table::
   :header-rows: 1

   * - *d*
     - source
     - taken in
   * - 3
     - datapath output of that cycle (cycle 7 of the older event)
     - rules stage
   * - 4
     - write-back register
     - rules stage
   * - 5
     - write-back register
     - select stage
   * - 6, 7
     - history registers
     - select stage
   * - 8 or more
     - RAM
     - select stage

Newer sources win. The datapath output feeds the next event's datapath input through two
multiplexers, so the same-QP recurrence runs at ``RPALU_LAT`` cycles per event.

One field is decided late. After a rate increase by a timer event, T stays armed only while
the integer part ``rc`` of the new Rc is below the class ``max_rate``, and ``rc`` is known in
cycle 7. When a timer event of the same QP follows at *d* = 3, this compare feeds its decision on
whether T has passed, which makes it the deepest logic into the datapath input. ``vg_rpalu``
therefore uses the operation flags in its first stage only to pick between a timer and a byte
increase worked out from the old counters. At the proof
size, synthesis of the pipeline together with ``vg_rpalu`` meets the 3.0 ns clock before layout,
and the estimate of a speed build shows about 1.1 ns of slack.

Issue rules
-----------

The heads are taken in the order CNP, config, byte, timer. A head is held back when its QP
was issued in the last ``RPALU_LAT - 1`` cycles, or when a higher-priority head belongs to
the same QP. Heads of other QPs can still go past it, so distinct QPs issue one per cycle.
Nothing is issued while ``drain_req_i`` is high or while a side-effect queue lacks room. We
call a cycle in which neither holds issue back an open cycle.

Ranking timers last is right for the normal load, but on its own it lets other events keep a
timer event waiting for as long as they come. A QP with a byte event always waiting is the
simple case: the byte head goes every third cycle, and in the two cycles between, the QP is
busy, so its timer head never gets a turn. Behind it the whole timer input stops. We therefore
count the cycles outside a drain (``drain_i`` low) that the timer head has waited. After
``TIMER_URGENT`` (8) of them the head is urgent, and two things change. It goes ahead of every
other head, and every other head of its QP is held back, so the QP's next issue is the timer
event. An urgent head therefore waits at most ``RPALU_LAT - 1`` more open cycles, for its QP
to leave the read stages, which is asserted. The count restarts at zero for each new head.

While the CNP FIFO holds at least half of its entries, the head turns urgent only after
``TIMER_PATIENT`` (1,024) cycles. CNPs at one per cycle with a timer event always waiting
would otherwise lose one issue cycle in nine and overflow the CNP FIFO within a few hundred
cycles. With the longer wait they fill its second half by one entry in 1,025 cycles, and a
storm over every QP (``top_rp_storm``, 16,384 CNPs in 16,385 cycles while timers keep falling
due) drops none.

Drain cycles are not counted, so heads that all waited through a commit drain still go in
priority order. Eight cycles covers a same-QP CNP, config and byte event that are already at
their heads when the timer head arrives (at most 6 cycles ahead of it). A same-QP CNP that
reaches its head only after the timer head has waited 8 cycles, for example behind a burst of
CNPs of other QPs, goes after the timer event instead. The timer event then applies its decay
and increase before the cut, which the interface specification allows under Event spacing, and the two
orders give different Rc and alpha.

For example, with QP 5's byte head issued in cycle 10 and a timer head for QP 5 present
from cycle 10, the byte events issue in cycles 10, 13 and 16, the timer head is urgent from
cycle 18, holds back the byte head that would go in cycle 19, and issues in cycle 19.

At issue a timer event waits at most 8 (or 1,024) cycles to turn urgent, 2 for its QP and then
for the next open cycle. Issue closes only for a side-effect queue without room, and the
receivers hold their inputs back only briefly after the reset sweeps: the wheel's arms for at
most 8 cycles in a row and the notification point's QP controls for one cycle after each, so
that wait is short too. The specification allows 24 cycles (1,040 with the CNP FIFO half full) per timer
event here.

Byte events need a bound for a different reason. A byte event carries the QP's 8-bit epoch, so
one that waited while 256 CNPs of its QP were applied would look current again and its increase
would land after the cuts. Without a limit, CNPs of other QPs in every cycle keep the byte head
waiting for as long as they come. We therefore also count the open cycles that the byte head
has waited (``byte_wait_q``). After ``BYTE_URGENT`` (4) of them the head is urgent. It then
goes ahead of CNP and config heads, and the CNP and config heads of every QP are held back
until it is issued, but an urgent timer head still goes first and holds back the byte head of
its own QP. An urgent byte head therefore waits only for urgent timer events and for its QP's
spacing, after the QP's last event before the head turned urgent and after each urgent timer
event of that QP. The timer FIFO can hold two timer events of one QP, so the byte head can sit
out that spacing after both of them. The assertion counts the open cycles in which no urgent
timer event is issued and the QP is not spaced after an urgent timer event of its own, and
allows at most 2 of them. Leaving out those cycles, the head is issued at the latest in its 7th
open cycle. For example, a byte head of QP 3 that turns urgent just after a CNP of QP 3 is
issued waits 2 cycles for that CNP, then for an urgent timer event of QP 3 and its spacing, and
then for a second urgent timer event of QP 3, which aged while issue was closed, and its
spacing. We count open cycles rather than cycles outside a drain, because a CNP can only be
applied in an open cycle. There is no patient mode as for timers, because the bound must hold
while CNPs arrive in every cycle. Such a stream with byte events always waiting therefore loses
about one issue cycle in five and can overflow the CNP FIFO. Four cycles keep the priority when
one CNP and one config event of the QP are ahead, as in the first case of ``evpipe_order``.

For example, with CNPs of QPs 2 to 5 ahead of a CNP of QP 1, and a config event and a byte
event of QP 1 at the heads of their inputs, the four CNPs issue in cycles 0 to 3. The byte
event is then urgent and issues in cycle 4, ahead of the CNP of its QP, which follows in
cycle 7, and the config event goes in cycle 10.

Holding back every CNP and config head, not only those of the byte event's QP, is what makes
the epoch safe. A byte event also waits behind up to 17 others in the byte counter's queue and
our byte input, and while any of them is urgent its own QP gets no CNP either. CNPs and creates
therefore go only in open cycles in which the byte head is missing or not yet urgent, and there
are at most 4 such cycles per byte head, plus one per event for the byte input running empty.
Urgent timer events, commit drains and receivers that hold issue back only add cycles that do
not count. The specification's byte counter section adds this up, with the epoch writes still
on their way to the byte counter at the read, to at most 110 epoch changes of the QP that a
byte event can miss, well short of 256. A long stall of issue does not change that, because it
stops CNPs too.

For example, ``evpipe_byte_wait`` holds issue while 17 byte events of other QPs and then one of
QP 19 are queued, and QP 19 gets 16 CNPs 16 cycles apart with CNPs of two other QPs between
them. When issue opens, the CNPs go in every cycle that no urgent byte head takes, QP 19's 16
CNPs are all applied before its byte event, and the event is discarded as stale. With CNPs in
every cycle for 16 QPs and byte events ahead of them, a lone byte event leaves the pipeline 15
cycles after the testbench queues it, the sixth of six in line after 40, and the last of 18 in
line after 97.

Event spacing
=============

Every pair of events of one QP is issued exactly ``RPALU_LAT`` (3) cycles apart when the
second one is ready and no drain or queue stall holds it back. The spacing does not depend
on the kinds, so the table is uniform, and urgent timer and byte heads keep it too.

.. list-table::
   :header-rows: 1

   * - first \\ second
     - CNP
     - config
     - byte
     - timer
   * - CNP
     - 3
     - 3
     - 3
     - 3
   * - config
     - 3
     - 3
     - 3
     - 3
   * - byte
     - 3
     - 3
     - 3
     - 3
   * - timer
     - 3
     - 3
     - 3
     - 3

For example, a CNP issued in cycle 10 and a byte event of the same QP that is waiting in its
FIFO give issues in cycles 10 and 13, and an event of another QP can use cycles 11 and 12.


Latency
=======

An event is committed (written back with its trace record, config response or count) exactly
8 cycles after it is issued, because nothing stalls between the read and write-back. Its
latency from arrival, the cycle in which its port accepts it, to commit is therefore its wait
at issue plus 8. An event that finds nothing ahead of it is issued in the next cycle and has a
latency of 9.

The wait cannot be bounded in plain cycles. Issue stops for a commit drain or a side-effect
queue without room for as long as they last, and a stream of CNPs holds config events back
for as long as it lasts. We call a cycle closed when either of the first two holds issue, and
count the wait only in the cycles listed as counted below. Each bound is an upper limit on the
counted cycles up to and including the issue cycle.

.. list-table::
   :header-rows: 1

   * - input
     - cycles not counted
   * - CNP
     - closed cycles, cycles in which an urgent timer or byte event is issued and the two after
       each, and cycles in which an urgent byte head holds CNPs back
   * - config
     - those of a CNP, and cycles in which a CNP is issued and the two after each
   * - byte
     - closed cycles, and cycles in which an urgent timer event is issued and the two after each
   * - timer
     - closed cycles

.. list-table::
   :header-rows: 1

   * - input
     - events ahead at most
     - counted cycles per head
     - issued within
     - arrival to commit, proof size
     - arrival to commit, full size
   * - CNP
     - ``cnp_fifo_depth`` - 1
     - 3
     - 3 x ``cnp_fifo_depth``
     - 32
     - 200
   * - config
     - 1
     - 3
     - 6
     - 14
     - 14
   * - byte
     - 1
     - 7
     - 14
     - 22
     - 22
   * - timer
     - 1
     - 11
     - 22
     - 30
     - 30
   * - timer, CNP FIFO half full in any cycle of the wait
     - 1
     - 1,027
     - 2,054
     - 2,062
     - 2,062

The bounds follow from the issue rules, one head at a time. The config, byte and timer FIFOs
hold two events, so an arriving event finds at most one ahead of it, possibly just at the
head. The CNP FIFO accepts a CNP while it holds fewer than ``cnp_fifo_depth`` entries.

* Timer. The head turns urgent after 8 cycles outside drains, which is at most 8 counted
  cycles. Nothing else of its QP is issued after that, so it waits at most 2 cycles for its
  QP's spacing and goes in the next open cycle, 11 in all. While the CNP FIFO holds at least
  half of its entries (4 at the proof size, 32 at full size) the head turns urgent only after
  1,024 cycles, which gives 1,027.
* Byte. The head turns urgent after 4 open cycles. Then it waits at most 2 open cycles in which
  no urgent timer event is issued and its QP is not spaced after one (the issue stage asserts
  this), and goes in the next, 7 in all. We leave out every urgent timer issue and the two
  cycles after it. While a receiver keeps issue closed, timer heads go on ageing, so each time
  issue opens for one cycle an urgent timer event can take it, and without that rule the byte
  event would have no bound.
* CNP. A CNP head has the highest rank, and while it is the head no other event of its QP is
  issued unless that event is urgent. Leaving out urgent issues and the two cycles after them,
  the head only waits for the spacing of an issue of its QP before it reached the head,
  at most 2 cycles, and goes in the 3rd. It waits 2 only behind a CNP of its own QP, which
  the 16-cycle rx spacing allows only after issue was closed for a while, and at most 1 after
  another event of its QP, so a run of CNPs of distinct QPs mostly goes one per counted cycle.
* Config. The same holds for a config head once CNPs are left out. It waits on a CNP head of
  its QP and on its QP's spacing, and with CNP issues and the two cycles after each left out,
  only the spacing after an issue before it reached the head remains, so 3 per head.

For example, a config event of QP 2 that arrives in cycle 0 behind a config event of QP 2
already at the head, with a CNP of QP 2 at the head of the CNP FIFO, sees the CNP issued in
cycle 1 and the first config event in cycle 4. Cycles 1 to 3 are not counted. Its own event
then waits out the spacing in cycles 5 and 6 and is issued in cycle 7, which is its 4th
counted cycle (4, 5, 6 and 7), and it is committed in cycle 15.

At full size with every receiver ready, the side queues never close issue. A queue holds at
most one entry when its receiver is ready, and at most 8 events are in flight, which leaves
room in a queue of 16, so only commit drains close issue. At the proof size the queues hold 4,
and issue closes whenever 4 events are in flight, or 3 with an entry in a queue. Even with
ready receivers, at most 4 events are then issued in any 9 cycles.


Event rules
===========

The rules use the context after forwarding, the class parameters of the QP's class (or of
the new class for a create) and ``now_us_i`` sampled in the rules stage. That ``now_us`` is
the one in the trace record. A deadline has passed when ``(now_us - deadline) mod 2^18`` is
below 2^17, so a timer event still finds its deadline passed up to 131,071 us after it.
"Active" below means the class has ``rp_en`` = 1 and is in DCQCN mode.

.. list-table::
   :header-rows: 1

   * - event
     - condition
     - outcome
   * - CNP
     - QP not created
     - dropped, ``drop_not_created_o``
   * - CNP
     - class not active
     - ignored, ``CNP_IGNORED``, no record
   * - CNP
     - otherwise
     - datapath ``cnp``, epoch + 1, K and T armed at ``now_us + k_us`` and
       ``now_us + t_us``, ``RATE_CUTS``
   * - timer
     - not created or generation differs
     - discarded, not counted
   * - timer
     - class not active
     - each armed deadline that has passed moved to ``now_us + k_us`` or ``now_us + t_us``,
       nothing else changed, ``TIMER_EVENTS``
   * - timer
     - otherwise
     - ``alpha_decay`` if K armed and passed, ``inc_timer`` if T armed and passed,
       ``TIMER_EVENTS``
   * - byte
     - not created or epoch differs
     - discarded, ``BYTE_EVENTS``
   * - byte
     - class not active
     - nothing changed, ``BYTE_EVENTS``
   * - byte
     - otherwise
     - ``inc_byte``, ``BYTE_EVENTS``
   * - create
     - created
     - ``EXISTS``
   * - create
     - otherwise
     - Rc = Rt = ``max_rate`` with zero fractions, alpha = 1.0, stages 0, ``inc_flag`` = 1,
       timers off, class set, epoch + 1
   * - destroy
     - not created
     - ``MISSING``
   * - destroy
     - otherwise
     - ``created`` = 0, generation + 1, timers off
   * - context read
     - not created
     - ``MISSING``
   * - context read
     - otherwise
     - context returned unchanged
   * - context write
     - not created
     - ``MISSING``
   * - context write
     - otherwise
     - Rc, Rt, their fractions, alpha and both stages from the event, other fields kept

After an alpha decay K is re-armed at ``now_us + k_us`` when the decayed alpha is above
zero. Because the decay rounds up, that is the case exactly when alpha was at least 2 LSB
and ``g_shift`` is not zero, so we decide it from the old alpha in the rules stage. After an
increase by the rate timer T is re-armed at ``now_us + t_us`` if the new ``rc`` is below
``max_rate`` and disarmed otherwise. A timer event that finds nothing passed changes nothing.

A class that is switched to static or unlimited mode, or has RP turned off, keeps its QPs'
timers running. Their timer events move the passed deadlines on without acting, so after the
class returns the next one acts within one interval. A disarmed timer would wait for the next
CNP, which may never come, and re-arming at the return would need a sweep of the context RAM
to find the QPs of the class.

For example, with K = T = 4 us, a QP cut at 100 us whose class goes static at 102 us gets empty
timer events at 104, 108 and 112 us, and if the class is back in DCQCN at 110 us, the event at
112 us decays alpha and raises Rc. The cost is that while the class stays away, these timers
never stop, at one event per K per QP when K = T, until the QP is destroyed. The assertion
``p_timers_kept`` checks that a timer or byte event only clears K together with a decay, and
never clears T before the datapath result.

Every event that is not dropped, ignored, discarded or refused writes its context back and
leaves a trace record. A context read leaves a record but does not write. Config events
always get one response on ``cfg_rsp_o``, in order, carrying the context after the event.
The per-class counts use the QP's stored class, and ``CNP_RX`` is counted at the input by
``rx_i.tc``.


Side effects
============

Side effects are queued at write-back, one queue per receiver.

.. list-table::
   :header-rows: 1

   * - queue
     - sent for
     - payload
   * - ``rate_o``
     - a change of ``rc`` by a CNP, timer or byte event or by a context write in a DCQCN-mode
       class, a create, or a destroy
     - ``RU_RATE`` with the new ``rc``, ``RU_CREATE`` with the class ``max_rate``,
       ``RU_DESTROY`` with the old generation
   * - ``arm_o``
     - every applied CNP and timer event, or a destroy
     - the earlier of the armed deadlines, or a disarm when none is armed or on destroy
   * - ``epoch_o``
     - every applied CNP, create and destroy
     - QPN, ``created``, class and the new epoch
   * - ``qpctl_o``
     - create and destroy
     - QPN, class and ``create``

The pacer works on whole LSBs, so only the integer part ``rc`` reaches it. An event that moves
only ``rc_frac`` (for example a CNP while alpha is close to zero) writes the context back and
sends no rate update. The datapath's ``rate_changed`` and the context write's own compare both
look at ``rc`` alone.

A timer event always re-arms or disarms, because the wheel gave up the QP's node when it
sent the event. Of two armed deadlines the earlier is the one the other is less than 2^17
after, modulo 2^18.

Between the read and write-back the pipeline cannot stall, since ``vg_rpalu`` has a fixed
latency. We therefore count the events in flight (issued and not yet past write-back, at
most 8) and issue only when every queue holds fewer than ``side_fifo_depth`` minus that
count. A slow receiver stops issue, and the input FIFOs fill. The receivers accept side
effects ahead of their own work, so this cannot turn into a wait loop with the wheel or
byte accounting.


Commit drain
============

``cnp_room_o`` is high when the CNP FIFO has at least ``min(8 + side_fifo_depth + 4,
cnp_fifo_depth)`` free entries, which is 28 at full size and the whole FIFO of 8 at the
proof size. That covers the in-flight events, the side queues emptying at one entry per
cycle and a few cycles of handshake. While ``drain_req_i`` is high nothing is issued, and
``drained_o`` rises when no event is in flight and every side queue is empty. Issue resumes
in the cycle after ``drain_req_i`` falls. The class parameters are only read by events in
flight, so they never change under an event.


Context store
=============

After reset ``vg_ctx`` writes zero to every entry, one per cycle. A write-back takes the
write port first and the sweep waits that cycle. ``sweep_ptr_o`` counts from 0 to
``num_qp`` and ``init_done_o`` is high once it gets there. A read of an entry at or above the
pointer returns zero (not created). The flag for that follows the RAM's two read stages, so
an entry swept in the same cycle as its read also reads as zero, because the RAM returns the
old data then.

Table load
----------

The context table has one read and one write port, and each event uses at most one of each.

.. list-table::
   :header-rows: 1

   * - operation
     - reads
     - writes
   * - applied CNP, timer, byte, create, destroy, context write
     - 1
     - 1
   * - context read, dropped, ignored, discarded or refused event
     - 1
     - 0
   * - sweep step (after reset)
     - 0
     - 1 in a cycle without write-back

At one event per cycle both ports are busy at most every cycle, so the table never limits
the pipeline. The sweep finishes in ``num_qp`` cycles plus one cycle for each write-back
during the sweep.
