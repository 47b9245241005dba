=======================================
verdigris-cc interface specification
=======================================

verdigris-cc is the congestion-control and transmit-pacing block of a 400 Gb/s RoCEv2 NIC.
It keeps DCQCN reaction-point state for up to 8,192 queue pairs (QPs), paces every
backlogged QP at its current rate Rc, issues at most one transmit grant per clock, and turns
ECN-marked arrivals into CNP requests. This document describes what is seen at the ports
and registers. It is written so that a testbench and a reference model can be built from
it alone.

The block runs on one clock (``clk_i``, 333 MHz nominal) with one asynchronous active-low
reset. A cycle below is one period of ``clk_i``. Times in nanoseconds refer to the block's
own timebase, which is described in `Timebase`_.

.. contents::
   :local:
   :depth: 2


Block configuration
===================

The block is sized by one configuration value, ``vg_cfg_t`` in ``vg_pkg``. The fields that
change what is seen at the ports are listed here.

.. list-table::
   :header-rows: 1

   * - field
     - full size
     - proof size
     - meaning
   * - ``num_qp``
     - 8,192
     - 4
     - QPs. A QPN at or above this is out of range on every port.
   * - ``wheel_slots``
     - 64
     - 8
     - slots of 1 us in each of the two timer-wheel levels
   * - ``wheel_banks``
     - 4
     - 1
     - timer-wheel banks, selected by the low QPN bits; enters the bound of `Timer lateness`_
   * - ``cal_fine_slots``
     - 2,048
     - 8
     - 16 ns slots of the pacer's fine calendar level
   * - ``cnp_fifo_depth``
     - 64
     - 8
     - CNP events that can wait for the event pipeline
   * - ``np_queue_depth``
     - 64
     - 4
     - CNP requests that can wait for the packet builder
   * - ``scrub_period``
     - 4,096
     - 16
     - cycles between visits of the notification point's scrub (`Last-CNP time`_)
   * - ``ram_macro``
     - 0 (simulation), 1 (ASAP7 build)
     - 0
     - tables over 4,096 bits on register-file macros; no effect at the ports

Port field widths do not depend on the configuration: a QPN is always 13 bits and a
traffic class 3 bits.


Ports
=====

Every valid/ready port follows the usual rule: a transfer happens on a rising clock edge
where both valid and ready are high. The block never makes an input's ready depend on that
input's valid. Unless stated, a valid output stays high with stable payload until it is
accepted.

.. list-table:: Top-level ports
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low; deassertion is synchronized inside
   * - ``s_axil_*``
     - slave
     - 16-bit address, 32-bit data
     - AXI4-Lite register port (aw, w, b, ar, r channels; ``awprot`` and ``arprot``
       are ignored)
   * - ``bl_valid_i``, ``bl_ready_o``, ``bl_i``
     - in
     - 45
     - backlog report: ``qpn[12:0]``, ``tc[2:0]``, ``len[13:0]``, ``adj[14:0]`` (signed)
   * - ``gnt_valid_o``, ``gnt_ready_i``, ``gnt_o``
     - out
     - 30
     - grant: ``qpn[12:0]``, ``tc[2:0]``, ``len[13:0]`` (bytes charged)
   * - ``cpl_valid_i``, ``cpl_ready_o``, ``cpl_i``
     - in
     - 29
     - transmit completion: ``qpn[12:0]``, ``bytes[15:0]``
   * - ``rx_valid_i``, ``rx_i``
     - in
     - 18
     - receive metadata: ``qpn[12:0]``, ``tc[2:0]``, ``ce``, ``cnp``. No ready: one
       packet is accepted in every cycle.
   * - ``cnp_valid_o``, ``cnp_ready_i``, ``cnp_o``
     - out
     - 16
     - CNP request: ``qpn[12:0]`` (the QP that received the marked packet), ``tc[2:0]``
       (the CNP class)
   * - ``pfc_pause_i``
     - in
     - 8
     - PFC pause, one level per traffic class, bit *c* pauses class *c*
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, high while an enabled ``IRQ_STATUS`` bit is set
   * - ``trace_valid_o``, ``trace_o``
     - out
     - 200
     - event trace, one record per event applied by the event pipeline (see
       `Event trace`_). It has no ready and can be left open.

Struct fields are packed most significant first in the order listed, as in ``vg_pkg``
(for example ``bl_i[44:32]`` is the QPN and ``bl_i[14:0]`` is ``adj``).

Backlog reports
---------------

The transport sends a backlog report for a QP whenever the packet at the head of that QP's
send queue changes: when a packet arrives at an empty queue, after every grant that exposes
a new head, and when the queue becomes empty (``len`` = 0). ``len`` is the length of the
head packet in bytes as counted against the rate (bytes on the wire), 1 to 16,383.

A report sets the QP's head length, which stays in force for every following grant of the QP
until the next report. A report with ``len`` = 0 makes the QP empty, and it is granted no more
until a report with a non-zero length. A grant that reaches a QP which has become empty in the
transport is dropped by the transport and gets no report, and the block has charged its
length all the same.

``adj`` corrects the charge of earlier grants. When the transport has sent a packet of a
different length than its grant charged, it adds the difference (sent minus charged, in bytes,
-16,383 to +16,383) to the ``adj`` field of its next report for that QP. The block moves the
QP's departure by ``adj`` times the QP's per-byte interval.

The transport must keep to this contract:

* The report that follows a grant is sent within R = 64 cycles of the grant's acceptance,
  not counting cycles in which ``bl_ready_o`` is low.
* A report states the true length of the new head. ``adj`` is therefore non-zero only for a
  grant taken while a report of its QP was still owed, and a transport that always reports
  before the next grant leaves it at zero.

The transport must hold a report until it is accepted. Reports, creates and destroys wait in
one queue in arrival order, and ``bl_ready_o`` is low while three or more entries wait, which
happens only while reports wait behind earlier reports that activate an empty QP or carry a
non-zero ``adj``. The pacer then takes a report from the queue in at least one of every three
cycles, not counting cycles in which it takes a create or destroy or its calendar cannot take a
placement. A report reaches the pacer's check F = 2 cycles after its acceptance when nothing
waits ahead of it.

A new head length applies to every grant presented from six cycles after the report is
accepted, and a grant already presented is charged the length it shows. A change of ``n``
bytes with ``n x I`` of 128 ns or more keeps the QP from being newly presented from the cycle
after the report leaves the input queue until the length is applied (``I`` as in section
Grants). A smaller change can hold the QP from five cycles after the report is accepted
until the length is applied, and one below 64 ns never holds it before then.

A QP owes a report for every grant whose report has not yet reached the check. A report with
``len`` = 0 clears what the QP owes. When a QP leaves its class head register while it owes
reports, it waits in the pacer's return path until the last of them has reached the check.
Every report of the QP that reaches it from the class head register to the end of the wait is
folded, and the QP is placed once, with its last grant charged ``len`` plus the sum of the
folded ``adj``. A negative sum moves the departure back by that many bytes' worth.

The wait is timed from the QP's last grant and ends 96 cycles after it, or 64 cycles after
the acceptance of a report that arrived while the QP was already waiting, if that is later.
A report accepted within 95 cycles of the grant is therefore folded if it reaches the check
within 96 cycles of the grant, or within 64 cycles of its acceptance in the second case. A QP
that leaves its class head register 96 or more cycles after its last grant does not wait.

Every wait also ends at a deadline, so that waiting costs the QP no rate. The deadline lies
after the departure that the grant gives at ``len`` by the class ``allowance_ns`` less 64 ns,
and by at most 176 ns. The pacer takes that departure from below, up to 12.5% of
``len x I`` and 32 ns early. A QP
whose departure has passed when its wait ends goes straight to its eligible list. A QP of an
unlimited class does not wait, a QP can pass without waiting while the return path is full,
and a destroy ends the wait of the destroyed QP only.

A correction that does not meet its QP moves the QP's departure within 52 cycles of the
report's acceptance, not counting cycles in which the pacer's schedule pipeline issues nothing
or takes a create or destroy, and a QP held in a class head register two cycles later. A
negative one that arrives after the QP's next grant was taken moves the departure after that
grant. A positive one whose ``adj x I`` is 128 ns or more keeps its QP from being newly
presented from the cycle after its report leaves the input queue until it has reached the
departure. A smaller one can be overtaken, and one below 64 ns never holds the QP. It is
charged at the latest in the departure that follows the QP's first grant taken 54 or more
cycles after the report is accepted (cycles counted as above), and until then the QP's grants
can come up to its ``adj x I`` before *D* (section Grants).

Under the contract, and while ``bl_ready_o`` stays high, every report reaches the check within
R + F = 66 cycles (198 ns) of its grant. A QP whose wait can last that long waits for all its
reports, and each correction lands in the departure of the grant it belongs to, so the window
rate holds to its target. At the reset allowance of 256 ns that is every QP granted on time
whose ``len x I`` is at least 62 ns, which covers 162-byte packets up to 20 Gb/s. A QP whose
gap is shorter than its report latency, or that its class head register keeps, is granted
again before its correction arrives, and the correction is charged in a later departure than
its own. Its ``|adj|`` bytes can then fall on the wrong side of a window's end, and each
correction still uncharged there changes that window's rate by at most
``|adj| / (rate x 100 us)``. For example, a QP at 400 Gb/s with 162- and
226-byte packets alternating gets corrections of 64 bytes, each worth at most 0.0013% of a
window.

A report for a QPN at or above ``num_qp``, for a QP that is not created, or whose ``tc``
differs from the QP's class is dropped and counted (`Port drop counters`_).

Grants
------

The block presents at most one grant at a time. ``gnt_o.len`` is the head length in force
for the QP. A presented grant is normally held until ``gnt_ready_i`` is high. There are two
exceptions, where ``gnt_valid_o`` falls without a transfer (a withdrawal):

* the grant's class becomes paused by ``pfc_pause_i``; the QP stays at the head of its class
  and is presented again when the class is released and chosen;
* the grant's QP is destroyed.

No grant is presented in the cycle of a withdrawal, and a new grant can be presented from
the next cycle. A withdrawn grant did not happen: nothing is charged for it. The transport may hold
``gnt_ready_i`` low for any number of cycles.

The port does not stay idle for long while a QP has been waiting. A QP of a DCQCN or static
class counts as due once the timebase has passed the end of the 16 ns slot that holds its
reference departure *D*, and a QP of an unlimited class from the cycle its activating report
is accepted and again from each of its grants. *D* bounds the pacer's own departure from above and is worked out from the
ports alone:

.. list-table::
   :header-rows: 1

   * - event, in cycle *t*
     - new *D*
   * - create
     - ``now(t)``
   * - report with ``len`` above zero accepted for an empty QP
     - ``max(D, now(t))``
   * - grant of length L accepted
     - ``max(D, now(t)) + L x I``
   * - report with ``adj`` above zero accepted
     - ``D + adj x I``

``now(t)`` is the timebase in cycle *t*. ``I`` is the largest per-byte interval the QP had
since its previous grant, taken as ``256,000 / rate`` ns times (1 + 2^-15), with the class
``static_rate`` for static and, for DCQCN, the QP's Rc as the pacer last received it (see
`Rates and intervals`_). An Rc changed while the class is not in DCQCN mode, by a context
write for example, does not reach the pacer, so a class switched to DCQCN paces its QPs at
the Rc each had when its class last left DCQCN mode until the next change of Rc. A create
passes its Rc to the pacer in every class mode. A rate
counts from the cycle it is in force at the reaction point until 16 cycles after the next
one replaces it, which covers the reciprocal. Negative corrections are left out, since they
only move the pacer's departure earlier. A QP of a class whose mode has changed keeps the
*D* of its old mode until its first grant after the commit.

A due QP *q* can wait behind the QPs that the pacer hands on ahead of it. Let *k* be the
number of other backlogged QPs, of any class and paused or not, whose *D* was less than
``D_q + A + 16`` ns when *q* became due, where ``A`` is the largest ``allowance_ns`` of the
classes (for an unlimited class, *k* counts every other backlogged QP). *q* counts as waiting
once ``64 + 4k`` cycles have passed since it became due, not counting cycles inside the
command windows below, and until its next grant.

A cycle is counted when ``gnt_ready_i`` is high, no CNP request is presented, and some class
whose ``pfc_pause_i`` bit was low in that cycle and the three before it holds a waiting QP.
At most 8 counted cycles in a row pass without a grant. A class does not take part in the
count, although it may still be granted:

* from the acceptance of a report for one of its QPs that changes the QP's length, empties
  it, or carries a positive ``adj``, until 64 cycles after it;
* from a commit or a QP command, for any class or QP, until 64 cycles after it completes
  (a command window).

Cycles with ``gnt_ready_i`` low, with a CNP request presented, or in which no such class is
left neither count nor break a run. The 64 cycles cover the calendar walk and the return of
a QP through the pacer's schedule pipeline, and ``4k`` covers the QPs that the walk hands on
ahead of *q*, at least one in four cycles for *q*'s part of the walk. Of the 8 cycles, 4 are
for refilling a class's prefetch queue that ran dry and 1 is for an arbiter decision after
the selected class lost its head. The other 3 are for a class head that is briefly not ready
(a stale gap after an interval change, a correction being added) or that must hand back a QP
not yet due before it can show the due QP behind it. The last wait depends on the pacer's
return path and is measured, not derived: its longest run in the soak was 5 cycles, 6 with
the arbiter cycle. The excluded
windows are those in which the pacer holds a class head on purpose (a length change or a
positive correction on its way) or holds its schedule pipeline for a few cycles (a create
or destroy). The
causes are described in the Pacer unit document, section Runs without a grant.

Transmit completions
--------------------

The transport returns one completion per transmitted packet or message segment, with the
bytes sent. Completions feed the byte counters (`Byte counter`_). ``cpl_ready_o`` is low
only while the byte-event queue toward the event pipeline lacks room for one more byte event
on top of every completion still being counted. That takes 13 byte events waiting for the
event pipeline at full size, so at the plan's load (one CNP per QP per 50 us over 8,192 QPs
and completions every cycle) it stays high. A completion for a QPN out of range or a QP that
is not created is dropped and counted.

Receive metadata
----------------

One record per received packet, at most one per cycle, never back-pressured.

* ``cnp`` = 1: the packet is a CNP for QP ``qpn`` (the sending QP on this side). It goes to
  the event pipeline as a CNP event. ``ce`` is ignored on a CNP.
* ``cnp`` = 0 and ``ce`` = 1: a CE-marked data packet for the receiving QP ``qpn`` of class
  ``tc``. It goes to the notification point.
* otherwise the record is ignored.

The event pipeline takes one CNP per cycle for distinct QPs. It assumes that CNPs for one QP
arrive at least 16 cycles apart. CNPs that arrive while the CNP event FIFO
(``cnp_fifo_depth`` entries) is full are dropped, counted as ``RX_CNP_OVERFLOW`` and set the
``CNP_OVERFLOW`` error. At the stated spacing the FIFO never overflows while no timer event
is due and no byte event waits, including with repeated commits. Closer same-QP CNPs can
overflow it, because each waits out the event spacing of `Event spacing`_ while arrivals
continue. Due timer events, waiting byte events and the walk of the timing wheel also take
cycles from CNPs when the load is above capacity, as `Timer lateness`_ and `Byte event wait`_
describe, so a long run of CNPs in every cycle can then overflow it too.

CNP requests
------------

``cnp_o.qpn`` is the QP that received the marked packet; the packet builder addresses the CNP
to that QP's peer. ``cnp_o.tc`` is the CNP class (``CNP_CLASS`` register). The block presents
at most one CNP request every two cycles. Unlike a grant, a presented request may be
withdrawn without a transfer: it is not presented in a cycle after one in which the packet
builder was not ready or the CNP class was paused, and it is presented again later (see
`Arbitration`_).

PFC pause
---------

``pfc_pause_i`` is sampled every cycle. A class whose bit is high gets no grant from the
second rising edge after the bit is seen high, and a presented grant of that class is
withdrawn in the cycle after the edge that samples the bit. Pause also applies to the CNP
class. Paused cycles are counted per class.


Arbitration
===========

One decision is made per cycle in which no grant is waiting at the port (no grant is
presented, or the presented grant has just been accepted). A waiting CNP request goes first,
unless its class is paused or the packet builder was not ready in the previous cycle; the
rate cap and the one-request-per-two-cycles limit hold a request back before it waits. In a
cycle in which a CNP request is presented, no grant is presented, and a presented grant that
waits on ``gnt_ready_i`` keeps the port until it is accepted or withdrawn, so a CNP can wait
behind it. Next comes a prompt class, one that holds a QP which waited for its departure
(section `Pacer`_): its head is presented ahead of the round while its deficit is above
minus two quanta (-2 x ``weight`` x 4,096 bytes, the prompt limit), and the grant is charged
to that deficit, which may go below zero. Otherwise one data class is chosen by deficit round robin over the classes that
have an eligible head and are not paused. Weights count bytes: each visit adds ``weight`` x
4,096 bytes to a class's deficit, the class is served while its deficit is positive, and each
grant subtracts its length. A class that has no eligible head loses a positive deficit and
keeps a negative one, which the visits of later rounds pay back. A class
granted in one cycle can be granted again in the next. When the selected class has nothing
to present, the next class in the round takes the cycle (a fill-in), and the port is then
left idle only in the cases given below.

Cycle by cycle, the arbiter keeps a selected class, a signed byte deficit per class and the
class of the last prompt grant. It registers ``pfc_pause_i``, ``cnp_ready_i`` and the pacer's
prompt flags once, and remembers whether a grant waited unaccepted in the previous cycle and
which classes showed a head with their pause bit low in the previous cycle (the fill-in set).

* In cycle *t* the CNP request is presented when the notification point has one, its class
  was not paused in cycle *t*-1, the packet builder was ready in cycle *t*-1, and no grant
  was presented and left unaccepted in cycle *t*-1.
* Otherwise, if a prompt grant was presented and not accepted in cycle *t*-1, the same class
  is the prompt class in cycle *t*, and its head is presented if it has one and was not
  paused in cycle *t*-1. When that grant is withdrawn, no other grant is presented in cycle
  *t*. A grant of any other kind left unaccepted in cycle *t*-1 keeps the port in the same
  way, and there is then no prompt class in cycle *t*. In every other cycle the prompt class
  is the first class, in the visiting order starting after the class of the last prompt
  grant, that was prompt in cycle *t*-1, showed a head with its pause bit low in cycle *t*-1,
  and had a deficit above its prompt limit in cycle *t*-1 without being granted in that
  cycle. Its head is presented if it has one in cycle *t* (a prompt
  grant).
* Otherwise the head of the selected class is presented as the grant if the class has a
  head, was not paused in cycle *t*-1 and its deficit is above zero.
* Otherwise the fill-in class is the first class of the fill-in set, in the visiting order
  below, whose deficit one visit turns positive. The selected class is left out of the set
  unless its deficit is zero or below. The fill-in class's head is presented if it has one in
  cycle *t* and was not paused in cycle *t*-1. When no class of the set qualifies, or when
  a grant left unaccepted in cycle *t*-1 is withdrawn in cycle *t*, there is no fill-in.
* If a grant was presented and not accepted in cycle *t*, the selection and the deficits are
  held for cycle *t*+1, except that a class with no head loses a positive deficit. A fill-in
  grant that waits makes its class the selected class, credited as below but not charged.
* A prompt grant taken in cycle *t* is charged to its class after the decision at the edge,
  which is made as in a cycle without a grant: the selected class is kept if it has a head,
  is not paused and its deficit is above zero, and otherwise the search below selects the
  next class and credits the rounds it needs. A selected class that is kept goes on with the
  visit it had, and a selection that has run out is replaced at once, so the prompt grant
  costs no cycle. No fill-in decision is made. A prompt grant of the selected class itself
  is taken as a grant of the selected class (next bullet).
* In every other cycle without a fill-in grant, a decision is made at the edge. A taken
  grant's ``len`` is subtracted from its class's deficit first. The selected class is kept
  if it has a head, is not paused and its deficit is above zero. Otherwise the classes with a head that are not
  paused are visited in order starting after the selected class, which comes last, each
  visit adding ``weight`` x 4,096. The first class in that order that reaches a positive
  deficit in the fewest rounds is selected, and all the rounds needed are credited in the
  same cycle, so no cycle is left without a grant. Classes before the selected one are
  credited that many rounds and classes after it one round fewer. A class with no head and a
  negative deficit is credited in the same way where it lies in the visiting order, but
  never above zero.
* A cycle with a fill-in grant is a decision of its own. The fill-in class is selected with
  one visit's credit, the classes of the fill-in set before it in the visiting order are
  credited one visit each, and the grant's ``len`` is then charged to the fill-in class even
  if its deficit drops to zero or below. Such a class has had its turn, and in the next cycle the next fill-in is presented
  instead of its head. The class that was passed over loses its turn and keeps its deficit.
  A class with no head and a negative deficit that lies before the fill-in class in the
  visiting order is credited one visit, but never above zero.
* A class with no head has a positive deficit set to zero in every cycle. A paused class that has
  a head keeps its deficit. A selected class that is paused with a head while no class can
  be selected is no longer selected and keeps its deficit.
* In a cycle without a grant in which no class has a head and is unpaused, the selected class
  stays selected if it has no head, with a deficit of one visit (``weight`` x 4,096). A head
  that it shows in the next cycle is presented at once, ahead of heads that other classes
  show in that cycle.
* A visit credits a class only while its deficit is zero or negative. A class that is still
  positive when it is visited (it was paused while selected) is served from what it has
  left, and counts as reaching a positive deficit in the first round. No deficit can
  therefore exceed one credit, 255 x 4,096 at most. A prompt grant needs a deficit above
  its prompt limit and a normal one a deficit above zero, so no deficit falls below
  -(2 x ``weight`` x 4,096 + 16,383 - 1), which is -24,574 at weight 1 and -2,105,342 at
  weight 255. Six visits pay it back at weight 1, four at weights 2 and 3 and three at any
  higher weight, as long as the weight does not change.

A CNP request can therefore be withdrawn without a transfer when the packet builder was not
ready in the previous cycle, and while it waits it is presented at most every other cycle. The arbiter registers each class's ``weight``, so a weight changed
by a commit is used from the second clock edge after the active set switches.

Because the fill-in set is one cycle old, a grant is presented in every cycle *t* without a
CNP request or a withdrawal in which some class shows a head in cycles *t*-1 and *t* with its pause bit low
in cycle *t*-1 and a deficit that one visit turns positive, as long as no class that showed
a head in cycle *t*-1 has lost it in cycle *t*. A cycle can still pass without a grant when
the only heads are new in cycle *t*, when the fill-in class is the class granted in cycle
*t*-1 and that grant emptied its head, or when every class with a head needs more than one
visit. The last case only arises for a class whose packets are longer than ``weight`` x
4,096 bytes (weight 1 with 4,194-byte packets, for example) or that is paying back prompt
grants, and the decision at the edge of such a cycle then credits all the rounds at once as
usual.

For example, take class A (weight 2) holding a lone 1 Gb/s QP with 4,194-byte packets, due
every 11,170 cycles, and classes B and C (weight 1) backlogged with 162-byte packets. The QP
waits for its departure in the calendar, so A is prompt once it is due. A's head is presented
in the middle of B's visit, A's deficit goes from 0 to -4,194, and B goes on with its visit
in the next cycle. A shows no head now and keeps its debt. Starting from a deficit of zero,
B sends 26 packets in all and ends at -116, and then C takes its turn. The decision that
selects C passes A, which is credited 8,192 but kept at zero (A's prompt limit is -16,384). No cycle is lost, B and C
still get one quantum per round, and A's QP is granted in the cycle after its head is first
shown, whatever the phase of the round.

Service bound
-------------

Take a class *c* that has an eligible head in every cycle of an interval and in the cycle
before it, and whose ``pfc_pause_i`` bit is low from the cycle before the interval to its
end, while no weight changes. Count only the cycles of the interval in which ``gnt_ready_i``
is high and no CNP request is presented. Then *c* never goes more than ``W_c`` counted cycles
without a grant:

.. code-block:: none

   W_c = r_c x S_c + (r_c + 1) x P_c
   S_c = sum of (ceil(q_j / l_j) + 1) over every class j other than c that shows a head
         in the interval
   P_c = sum of ceil(2 x q_j / l_j) over every class j other than c that is prompt in
         the interval

   q_j = weight_j x 4,096
   l_j = the shortest len among the heads of class j in the interval
   r_c = ceil((L_c + D_c) / q_c), with L_c the longest len among the heads of class c and
         D_c = 2 x q_c if c had a prompt grant since its last visit before the interval or
         in it, and 0 otherwise

After a grant of *c*, every other class is visited at most ``r_c`` times before *c* is served
again. Fill-ins visit the classes in the same order as the other decisions, and *c* is in
the fill-in set in every cycle of the interval, so a fill-in that goes past it credits it a
visit as any search does. A visit
gives class *j* at most ``ceil(q_j / l_j)`` grants, the fill-in grant that starts it
included. A counted cycle without a grant is always followed by a decision that starts a
visit, so each visit can lose at most one cycle. ``r_c`` is 1 for a weight of 4 or more
without prompt grants, because one credit then covers the longest packet. Prompt grants of
class *j* need a deficit above -2 x ``q_j``, and only a visit or a credit while it has no
head raises that deficit, to zero at most once the visit ends, so *j* gets at most
``ceil(2 x q_j / l_j)`` prompt grants before the first such credit in the interval and between
any two. It is credited at most ``r_c`` times before *c* is served. A prompt grant of *c*
itself ends the wait at once.

For example, with eight backlogged classes of weight 1 and 162-byte packets and no prompt
class, ``r_c`` = 1 and each other class adds ceil(4,096 / 162) + 1 = 27, so ``W_c`` = 189
cycles. If every class also holds a slow QP and so is prompt now and then, ``r_c`` =
ceil(8,354 / 4,096) = 3 and each other class adds ceil(8,192 / 162) = 51 to ``P_c``, so
``W_c`` = 3 x 189 + 4 x 357 = 1,995 cycles. That is a bound for the worst phase of every
debt, not a figure seen in the tests. If the other seven
have weight 255, ``W_c`` = 7 x (6,448 + 1) = 45,143 cycles (about 136 us). A class of weight
1 with 16,383-byte packets has ``r_c`` = 4 without prompt grants. In the example of class A
above, A is prompt, and its head is granted in the cycle after it is first shown.

Byte share bound
----------------

Over whole rounds a backlogged class gets its quantum per round to within one of its own
packets, however many rounds are counted. A round is one visit of every class that has a
head and is not paused, and each of the rounds credited together in one cycle counts as
one. A fill-in is a visit like any other. Take an interval from the decision that selects
some class *k* for a visit to the decision that selects *k* for its *R*-th visit after that
one, while no weight changes. Let class *c* have an eligible head in every cycle, with its
``pfc_pause_i`` bit low, from two cycles before the decision of its last visit ahead of the
interval to the end of the interval. Then the bytes ``B_c`` of the accepted grants of *c*
in the interval satisfy:

.. code-block:: none

   R x q_c - (2 x q_c + L_c - 1)  <=  B_c  <=  R x q_c + (2 x q_c + L_c - 1)

   q_c = weight_c x 4,096
   L_c = the longest len among the heads of class c, from its last grant before the
         interval to the end of the interval

The class is visited *R* times in the interval and credited ``q_c`` at each visit, so
``B_c`` is ``R`` x ``q_c`` plus its deficit at the start of the interval minus its deficit
at the end. Both deficits lie between -(2 x ``q_c`` + ``L_c`` - 1) and 0. A visit of a class that
keeps its head and stays unpaused ends only when its deficit is zero or below, and the last
grant took at most ``L_c`` from a deficit of at least 1. A prompt grant takes at most
``L_c`` from a deficit above -2 x ``q_c``. Outside the class's visits its deficit is zero or below
before such a grant, and inside one the grant is simply one more grant of the visit. This holds for a visit that starts with a
fill-in too, because the fill-in credits the class to a positive deficit before its grant is
charged. A visit that leaves the deficit at zero or below without a grant (weight 1 with
packets over 4,096 bytes, or a class paying back prompt grants) starts in that range and
stays in it. The error is therefore at most two quanta and 16,382 bytes either way, and it
does not grow with *R*. A class that loses its head or
is paused loses or keeps deficit outside this accounting, so the bound says nothing about
intervals that contain either.

For example, weight 3 with 4,194-byte packets and no prompt grants over 40 rounds gets
491,520 bytes within 4,193, which is 117 or 118 packets. With prompt grants the window
widens by two quanta, 24,576 bytes or about six more packets either way, however many rounds
are counted.


Reaction point
==============

Each QP has a reaction-point context with these fields (``vg_rp_ctx_t``):

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``rc``
     - 24
     - current rate, LSB 31.25 kb/s (400 Gb/s = 12,800,000)
   * - ``rt``
     - 24
     - target rate, same format
   * - ``rc_frac``, ``rt_frac``
     - 8 each
     - fractions of Rc and Rt below the 31.25 kb/s LSB, in units of 2^-8 LSB
   * - ``alpha``
     - 25
     - congestion estimate, unsigned with a 24-bit fraction; 1.0 = 2^24
   * - ``tstage``, ``bstage``
     - 8 each
     - timer and byte stage counters, saturating at 255
   * - ``inc_flag``
     - 1
     - an increase has happened since the last CNP
   * - ``k_armed``, ``t_armed``
     - 1 each
     - the alpha timer (K) and the rate timer (T) are running
   * - ``k_deadline``, ``t_deadline``
     - 18 each
     - deadlines in microseconds of the timebase, modulo 2^18 (262,144)
   * - ``tc``
     - 3
     - traffic class, fixed at create
   * - ``created``
     - 1
     - the QP exists
   * - ``gen``
     - 4
     - generation, incremented on destroy
   * - ``epoch``
     - 8
     - byte epoch, incremented on every CNP that is applied and on create

The update rules are those of the DCQCN paper (Zhu et al., *Congestion Control for
Large-Scale RDMA Deployments*, SIGCOMM 2015, section 3.1 "The DCQCN algorithm", reaction
point), in fixed point. We write ``a >> s`` for a right shift (floor), ``n`` for the class
``g_shift`` (gain g = 2^-n), F for ``f_rounds``, and ``now_us`` for the integer microseconds
of the timebase when the event is applied. Every result is clamped to its field as stated.

The rules work on R = ``{rc, rc_frac}`` and T = ``{rt, rt_frac}``, 32-bit values in units of
2^-8 LSB. The 8 fraction bits keep rounding from accumulating: without them a flow that is
cut and recovers again and again drifts by a fraction of an LSB per round, which near
100 Mb/s exceeds the 0.1% + 1 LSB that Rc must hold against a float64 model over 100,000
events. Rate parameters (``min_rate``, ``max_rate``, ``r_ai``, ``r_hai``) are in whole LSBs
and are scaled by 2^8 where they meet R and T. The pacer uses the integer part ``rc``; the
trace record and the context read carry the whole context, fractions included. A timer
increase and a byte increase are never applied in the same event.

CNP
---

A CNP is applied when the QP exists, its class has ``rp_en`` = 1 and its class mode is DCQCN.
Otherwise it is ignored and counted as ``CNP_IGNORED`` of the QP's class (or dropped and
counted at the port if the QP does not exist).

.. code-block:: none

   T'       = R                       if tgt_clamp = 1 or inc_flag = 1
            = T                       otherwise
   R'       = max(R - ((R * alpha + 2^24) >> 25), min_rate * 2^8)
   alpha'   = min(alpha - (alpha >> n) + (2^24 >> n), 2^24)
   tstage'  = 0,  bstage' = 0,  inc_flag' = 0
   epoch'   = epoch + 1 (mod 256)
   K, T     armed, k_deadline = now_us + k_us, t_deadline = now_us + t_us

``R * alpha`` is the exact 57-bit product, so ``R'`` is ``R (1 - alpha/2)`` with the cut
rounded to the nearest 2^-8 LSB (a half rounds the cut up). The cut uses the old alpha. With
target clamping off, only the first CNP after an increase records the target rate, so a
burst of CNPs cannot drag Rt down.

Alpha timer (K)
---------------

When ``now_us`` has reached ``k_deadline`` and K is armed:

.. code-block:: none

   alpha'   = alpha - ((alpha + 2^n - 1) >> n)
   K        re-armed at now_us + k_us if alpha' > 0, otherwise disarmed

The decrement is rounded up, so alpha reaches zero and the timer stops.

Rate increase (T expiry and byte events)
----------------------------------------

A rate timer expiry (T armed and ``now_us`` has reached ``t_deadline``) increments
``tstage``; a byte event whose epoch equals the context's epoch increments ``bstage``. Both
counters saturate at 255. With the counters after the increment, ``hi = max(tstage,
bstage)`` and ``lo = min(tstage, bstage)``:

.. code-block:: none

   fast recovery   if hi <= F:                 T' = T
   additive        if hi > F and (lo <= F or hai_en = 0):
                                               T' = min(T + r_ai * 2^8, max_rate * 2^8)
   hyper           if lo > F and hai_en = 1:
                                 T' = min(T + (lo - F) * r_hai * 2^8, max_rate * 2^8)

   R'       = min(max((T' + R + 1) >> 1, min_rate * 2^8), max_rate * 2^8)
   inc_flag' = 1

So F = 5 gives five rounds of fast recovery per counter. After a timer increase, T is re-armed
at ``now_us + t_us`` if ``rc' < max_rate`` (integer part) and disarmed otherwise. A byte increase leaves
the timers alone. A byte event whose epoch differs from the context's is stale (counted
before a CNP) and is discarded without any change; it is still counted as a byte event.

Combined timer events
---------------------

The timing wheel keeps one node per QP at the nearer of its armed deadlines, and one timer
event applies every deadline of the QP that has passed when the event is applied: the alpha
decay first, then the rate increase. A timer event can find no passed deadline after its QP
was re-armed later or disarmed; it then changes nothing except re-arming the node at the
nearer armed deadline, if any.
A timer event whose generation differs from the context's is stale and is discarded.

Deadlines compare modulo 2^18 us: a deadline has passed when ``(now_us - deadline) mod
2^18`` is below 2^17 (131,072 us). An armed deadline is at most 4,095 us ahead when it is
set, so it is never taken as passed early, and a timer event applied up to 131,071 us after
its deadline still finds it passed. `Timer lateness`_ compares that range with the bound on
how late a timer event can be applied. The deadline field of a timer that is not armed
has no meaning; its value after an event that disarms the timer is not specified.

Create, destroy and class modes
-------------------------------

A create sets ``rc = rt = max_rate`` of the class with zero fractions, ``alpha`` = 1.0,
both stage counters to zero, ``inc_flag`` = 1, no timer armed, ``created`` = 1 and the
class. The generation is kept and the epoch is incremented, which restarts the QP's byte
count. A destroy clears ``created``, increments ``gen``, disarms both timers and removes the
QP from the pacer (see `Commands`_). Create and destroy leave ``k_deadline`` and
``t_deadline`` as they were; they mean nothing while the timer is not armed.

A rate change goes to the pacer when the integer part ``rc`` changes. The reaction datapath
given no operation returns its inputs unchanged.

While a QP's class has ``rp_en`` = 0 or is not in DCQCN mode, the QP's timers keep running
but act on nothing. A timer event re-arms each armed deadline that has passed, at
``now_us + k_us`` or ``now_us + t_us``, and changes nothing else. A byte event changes
nothing. When a commit puts the class back in DCQCN mode with ``rp_en`` = 1, the stored state
is kept, and each timer armed at that commit applies its next decay or increase at most
``k_us`` (or ``t_us``) plus the timer lateness bound of `Timer lateness`_ after it. Here
``k_us`` and ``t_us`` are the largest values the class held since the QP's deadline was last
set, which is the current value when they have not changed. A timer that was not armed is
armed at the next CNP. For example, with K = T = 4 us, a QP cut by a CNP whose class is set to
static and back to DCQCN 6 us later decays alpha and raises Rc at most 4 us plus the lateness
bound after the second commit, and then every 4 us as usual.

Each class is in one of three modes:

.. list-table::
   :header-rows: 1

   * - mode
     - value
     - pacing
   * - DCQCN
     - 0
     - each QP at its own Rc
   * - static
     - 1
     - each QP at the class ``static_rate``
   * - unlimited
     - 2
     - no pacing; a backlogged QP is eligible at once

Rates and intervals
-------------------

The pacer never divides. Each new Rc, and each class ``static_rate`` at commit, is turned
into a per-byte interval of ``256,000 / rate`` ns (one LSB of rate is 31.25 kb/s, or
1/256,000 bytes per ns). The interval is carried as a 16-bit mantissa normalized to
[2^15, 2^16) and a 6-bit exponent, ``ivl = mant x 2^(exp - 40)`` ns. A rate of zero is
treated as one LSB. The interval's relative error against the exact quotient is at most
2^-15.

The mantissa is the exact quotient rounded to nearest. For a rate r (0 is taken as 1) with
lz leading zeros in 24 bits, let m = r << lz and p = 22 if m > 16,384,000, else 21. Then
``mant = round(256,000 x 2^p / m)`` and ``exp = 40 + lz - p``. A tie cannot occur. When the
rounding gives 2^16, ``mant`` is 2^15 and ``exp`` is one higher, so ``exp`` lies between 18
and 42. The reciprocal takes one rate per cycle, rate updates ahead of static conversions,
and delivers each interval 8 cycles later in the order taken.


Pacer
=====

The pacer keeps, for every QP, a departure time *d* with 48 bits of nanoseconds and a 16-bit
fraction. A backlogged QP whose class is not unlimited is eligible when the timebase has
passed the end of the 16 ns calendar slot that holds *d*, so no grant is ever earlier than
*d*. When a grant of length L is accepted (or, for the grant that follows it, when the head
register grants the same QP again):

.. code-block:: none

   d' = max(d, now - allowance) + L x ivl

where ``ivl`` is the QP's interval (DCQCN mode) or the class static interval (static mode),
``L x ivl`` is truncated to the 16-bit fraction, ``now`` is the timebase's nanoseconds with
the upper 16 bits of its fraction,
and ``allowance`` is the class ``allowance_ns``. The max keeps slot rounding and arbitration
delay from accumulating as lost rate, and stops a QP that was paused or held back from
bursting above its rate afterwards by more than ``allowance`` worth of bytes. A QP that
becomes backlogged gets ``d' = max(d, now - allowance)``. A new interval from a rate change
applies from the next departure computed for the QP, and reaches a QP held in a head
register within two cycles of leaving the reciprocal unit.

A QP that waited for its departure makes its class prompt for the arbiter (section
`Arbitration`_). Such a QP is one placed in the calendar with its departure not yet passed,
after a grant or when it became backlogged, or one held in its class's head register or
ring until its departure. When such a QP reaches its class's prefetch queue from the
eligible list, or falls due in the head register or ring, the class's prompt count is set,
three cycles later, to the number of QPs the class held in that cycle in its prefetch queue,
ring and head register, itself included, if that is more than the count left. Each take of
the class from the following cycle on counts one off, and the class is prompt while its count is above zero. The QPs
ahead of it in the eligible list are therefore served in the class's turns, not ahead of the
round. Because QPs of a class take turns (section `Throughput`_), the QP is normally taken
before its count runs out. A QP that is behind its
departure when it is placed, because its class gets less than its rate, goes straight to its
eligible list and does not make its class prompt.

When the arbiter takes the head of a class in every cycle and the QPs due in that class need
no more than one grant per cycle, a QP is offered no later than ``allowance_ns`` after its
departure. A QP already placed in the calendar keeps its departure when its class changes
mode; in a class switched to unlimited, a QP waiting for its departure may be granted at any
time up to it.
At full size these rules, and the grant-gap rule of section Grants, hold for ``TB_INC`` up to
6 ns per cycle. With a larger step the calendar walk falls behind the timebase and QPs are
granted late.

Window rate
-----------

A QP's delivered rate over a window of 100 us is the sum of the lengths of every grant of
the QP accepted in the window except the last (where the transport corrects lengths through
``adj``, the bytes it actually sent for those grants), divided by the time from the first of those
grants to the last. It must lie within 0.5% of the rate in force (Rc, or the static rate)
from 1 Gb/s to 400 Gb/s and for packets of 64 to 4,096 bytes of payload, while the rate does
not change in the window and the QP stays backlogged and unpaused. The window is measured
between grants because a byte count over a fixed window has a one-packet error, which at
1 Gb/s with 4 KB packets is about a third of the window's bytes.

Throughput
----------

With every QP backlogged, in one class or spread over classes, and at 64-byte and 4 KB
payloads, a grant is presented in every cycle in which the transport is ready and no CNP is
sent. A single QP at 400 Gb/s with 162-byte packets is granted on consecutive cycles while it
is due. QPs of one class take turns: a QP is granted again ahead of other QPs of its class
only while no other QP of the class is eligible.


Notification point
==================

For a CE-marked data packet for QP *q* with packet class *c* (see `Receive metadata`_):

1. If *q* is out of range it is dropped and counted (``RX_CE_BAD_QPN``); if *q* is not
   created, ``RX_CE_NOT_CREATED``.
2. ``CE_MARKED`` of class *c* counts the packet. If class *c* has ``np_en`` = 0 or is not in
   DCQCN mode, the packet is counted as ``CE_IGNORED`` and nothing else happens.
3. If a CNP request for *q* is pending (queued and not yet accepted at the port), nothing
   happens.
4. If *q* has a last-CNP time *t* and ``now - t`` is below the class ``n_ns``, nothing
   happens. ``now - t`` is the whole time since *t* and does not wrap (see `Last-CNP
   time`_).
5. Otherwise a CNP request for *q* is queued and marked pending. If the CNP queue is full,
   the request is dropped, counted as ``CNP_DROPPED`` of class *c*, the ``CNP_QUEUE_FULL``
   error is set, and the last-CNP time is not changed.

The last-CNP time is written with the timebase's nanoseconds (30 bits) in the cycle the
request is accepted at ``cnp_o``, and the pending mark is cleared then. "now" for a mark is
the timebase in the cycle the packet is at ``rx_i``; the class parameters used are those in
force three cycles later. A request accepted in the mark's own cycle or later counts as
pending for that mark. ``cnp_o.tc`` is the CNP class when the request was first presented
and does not change while it is presented.

A destroy drops the QP's queued requests when they reach the head of the queue; they hold a
queue entry until then. A request already presented is still sent and counted in
``CNP_SENT`` but writes no last-CNP time. Two CNP requests for
one QP are therefore never accepted at the port less than N apart. A create starts the QP
with no last-CNP time and no request pending. Requests leave the CNP queue in the order of
their marks.

A global token bucket caps the CNP rate: a token is added every ``CAP_INTERVAL`` cycles up to
``CAP_BURST`` tokens, and each accepted request takes one. The bucket is full after reset. With ``CAP_INTERVAL`` = 0 there is no cap and the bucket is held full.
A lower ``CAP_BURST`` clamps the bucket at once. A request already presented is held even
when no token is left. Independently the block presents at most one request every two cycles.

Latency: with the CNP queue empty, a rate-cap token available, the CNP class unpaused and the
packet builder ready, a request is presented within 64 cycles of the marked packet at
``rx_i`` (about 8 on the direct path).

Last-CNP time
-------------

The last-CNP time is kept as the low 30 bits of the timebase's nanoseconds in every
configuration, so it wraps every 2^30 ns (about 1.07 s). A background scrub visits the QPs in
turn, one every ``scrub_period`` cycles whatever the CE traffic. A visit forgets a last-CNP
time that is 2^26 ns old or more, may forget one that is more than 2^25 ns old, and keeps
every younger one. A QP whose last-CNP time was forgotten is treated as one without a
last-CNP time, which rule 4 lets through exactly as an old time would, because ``n_ns`` is
below 2^24.

Every QP is visited at least once in every ``num_qp`` x (``scrub_period`` + 3
``np_queue_depth`` + 4) cycles. A visit that would forget a time can be refused the table's
write port by a mark that queues a request in the same cycle, and it is then repeated in the
next cycle. The bound holds when CE marks arrive in every cycle.

.. list-table::
   :header-rows: 1

   * - configuration
     - ``scrub_period``
     - ``np_queue_depth``
     - longest pass (cycles)
     - last-CNP time wrap
   * - full size
     - 4,096
     - 64
     - 35,160,064
     - 2^30 ns
   * - proof size
     - 16
     - 4
     - 128
     - 2^30 ns

A last-CNP time therefore never aliases while 2^26 ns plus one pass stays below 2^30 - 2^24
ns, which at full size holds for ``TB_INC`` below 28 ns per cycle (3.003 ns at 333 MHz). At
the proof size a pass is short enough for any ``TB_INC``, so a test can reach the wrap
with a fast timebase (``TB_INC`` of 255 ns per cycle reaches 2^30 ns in about 4.2 million
cycles).


Byte counter
============

Each QP counts the bytes of its completions. When the count reaches the class ``b_bytes``,
a byte event carrying the QP's current byte epoch is sent to the event pipeline and the
count keeps the remainder (count - B). One completion gives at most one byte event, so a
remainder still at or above B gives its event at the QP's next completion. The kept count
saturates at 2^26 - 1.

Every applied CNP and every create restarts the count. The first completion of the QP after
the restart starts from zero, however many CNPs were applied since the count was last kept,
so a QP that gets 100 CNPs and no completion starts its next completion from zero exactly as
after one CNP. The restart reaches the byte counter when the event pipeline writes the CNP
back. A completion accepted at ``cpl_i`` 10 or more cycles after the CNP is at ``rx_i`` is
counted after the restart, and one accepted earlier before it, when the CNP is applied
without waiting behind other events. A byte event still waiting when a CNP is applied to its
QP is discarded as stale by the event pipeline, so bytes counted before a CNP never count
after it.

For example, with B = 4,194,304 and 4,096-byte completions, a QP sends its first byte event
at its 1,024th completion after a create. If a CNP is applied after the 1,000th, the count
restarts and the next event comes at the 1,024th completion after the CNP, whether one CNP or
a hundred were applied in between.

The byte event carries the 8-bit epoch of the context, which the event pipeline compares with
its own to discard a stale event. A byte event would not be recognized as stale if its QP's
epoch moved by a multiple of 256 while it waited, and the event pipeline's issue rule makes
that impossible. Take the byte counter's epoch read for the event in cycle *r*, and let *D* be
the number of CNPs and creates of its QP that are applied after that read sees the epoch. The
event pipeline takes the event as current exactly when *D* is zero, provided that *D* stays
below 256.

The event pipeline issues an event only while every side-effect queue has room for it and
for every event in flight, so at most ``side_fifo_depth`` (16) issued events have not yet had
their epoch write taken by the byte counter when it reads the epoch. Every other CNP or create
counted in *D* is issued after cycle *r*, and before the byte event itself. CNPs and config
events are issued only in open cycles in which the head of the byte input is missing or not
yet urgent (see `Byte event wait`_), one event per cycle. We count those cycles together
with the events still owing their epoch write:

.. list-table::
   :header-rows: 1

   * - part
     - at most
   * - issued events whose epoch write the byte counter has not taken in cycle *r*
     - 16
   * - the byte counter's stages after the read, before the event can reach the byte input
     - 4
   * - the head of the byte input not yet urgent, for the event and each of the 17 or fewer
       ahead of it in the byte counter's queue and the byte input
     - 4 each, 72
   * - the byte input empty while the event waits in the byte counter's queue, once for each
       of those events
     - 1 each, 18
   * - total
     - 110

*D* is therefore at most 110 and never reaches 256, whatever the traffic at the ports, the
commits and the receivers' ready signals. Cycles in which issue is closed and cycles in which
an urgent byte event waits do not count, because no CNP or config event is issued in them,
however long they last.


Event pipeline
==============

The event pipeline applies CNP, config, byte and timer events to the contexts, one per cycle
for distinct QPs, in the priority CNP, config, byte, timer. A lower-priority event can be
issued ahead of a higher-priority event that waits on a same-QP hazard, but the events of
one QP are applied in the order they were issued into their inputs, and CNPs of one QP in
their arrival order. The exceptions to the priority are a timer event that has waited too
long, which goes first (see `Timer lateness`_), and a byte event that has waited too long,
which goes next (see `Byte event wait`_).

Event spacing
-------------

Two events of the same QP, of any kinds, are applied exactly three cycles apart when the
second is ready and neither a commit drain nor a full side-effect queue holds issue back.
Events of different QPs issue in consecutive cycles. When the heads of several inputs belong
to one QP they are issued in the priority order CNP, config, byte, timer, unless the timer
event is urgent as defined in `Timer lateness`_, in which case it is issued first, or the
byte event is urgent as defined in `Byte event wait`_, in which case it is issued ahead of the
CNP and config events. The rx
port's assumption of 16 cycles between CNPs of one QP leaves a wide margin.

Latency
-------

A CNP applied to a QP in DCQCN mode changes the interval that the pacer uses for the QP's
next departure within 32 cycles of the CNP at ``rx_i``, when no other event is waiting. The
rate change leaves the event pipeline 10 cycles after the CNP is at ``rx_i``.

Every event is committed, with its trace record, config response or count, 8 cycles after the
event pipeline issues it. Its latency is counted from a cycle seen at the ports to that commit,
leaving out the cycles listed below. We call a cycle closed when a commit drain holds issue or
a side-effect queue lacks room for the events in flight. An urgent timer or byte event is one
that has waited too long at the head of its input (see `Timer lateness`_ and `Byte event
wait`_).

.. list-table::
   :header-rows: 1

   * - event
     - counted after
     - cycles not counted
   * - CNP
     - the cycle ``rx_i`` accepts it
     - closed cycles, cycles in which an urgent timer or byte event is issued and the two
       after each, and cycles in which an urgent byte event holds CNPs back
   * - config
     - the cycle the event pipeline accepts the command
     - those of a CNP, and cycles in which a CNP is issued and the two after each
   * - byte
     - the cycle ``cpl_i`` accepts the completion that brings the QP's count to B
     - closed cycles, and cycles in which an urgent timer event is issued and the two after
       each
   * - timer
     - the cycle in which ``now_us`` reaches the deadline
     - cycles in which a commit drain holds issue

The bounds below hold for every event, whatever is queued ahead of it. Events of the same QP
ahead of it are included, since each waits out its spacing within its own share of the
bound. For example, a byte event queued behind 13 byte events of its own QP is issued 39
cycles after the first of them when nothing else holds them, well inside 138. A byte event has up to 17 byte events ahead of it at full
size (5 at the proof size) in the byte counter's queue and the byte input.

.. list-table::
   :header-rows: 1

   * - event
     - proof size
     - full size
   * - CNP
     - 32
     - 200
   * - config
     - 14
     - 14
   * - byte
     - 54
     - 138
   * - timer
     - L_low or L_max of `Timer lateness`_
     - L_low or L_max of `Timer lateness`_

Of a timer event's bound, at most 30 cycles that are not closed fall between the event
pipeline taking the event from the timing wheel and its commit, or 2,062 when the CNP FIFO is
half full in any of them.

At full size with every receiver ready only commit drains close issue, so the timer figures
are then cycles outside drains.

Byte event wait
---------------

A byte event at the head of the byte input becomes urgent once it has waited 4 open cycles
there. An urgent byte event is issued ahead of CNP and config events, after an urgent timer
event, and while it waits no CNP or config event of any QP is issued, which bounds the epoch
changes that a byte event can miss (see `Byte counter`_). It then waits only for
urgent timer events and for its QP's event spacing, after the QP's last event before the byte
event turned urgent and after every urgent timer event of the QP. The timer input can hold
two timer events of one QP, so the spacing after an urgent timer event can come twice. An
urgent byte event is therefore issued at the latest in its 7th open cycle at the head, not
counting cycles in which an urgent timer event is issued or in which its QP waits out the
spacing after an urgent timer event of its own. Four cycles leave the priority unchanged when
one CNP and one config event of the QP are ahead of the byte event.

Urgent byte events take issue cycles from CNPs. While byte events are always waiting, a CNP
stream in every cycle loses about one cycle in five, and up to three in seven when each byte
event's QP had a CNP issued just before the event turned urgent, since the CNPs then wait out
that QP's spacing too. The CNP FIFO fills and can overflow if the stream lasts.

Timer load
----------

With every QP rate-limited, K = T and CNPs for every QP at a spacing S >= K, the worst
phase gives one CNP and one combined timer event per QP per S, so the pipeline load is
``2 x num_qp / S`` events per second against a capacity of one event per cycle. At reset
defaults (K = T = 55 us, S = 56 us, 8,192 QPs) that is 293 M/s, 88% of 333 M/s. With
K != T, a QP needs up to ``1/S + 1/min(K, T)`` timer events per second. The timers of a QP
whose class has ``rp_en`` = 0 or is not in DCQCN mode never stop on their own, and with
K = T such a QP takes one timer event per K beside its ignored CNPs, ``1/S + 1/K`` events per
second (295 M/s, 89%, at reset defaults). Beyond capacity timer events are applied late,
never lost; lateness is reported by the load test.

Timer lateness
--------------

A timer event is never applied before its deadline, and however late it is applied within
the bounds below, it applies every deadline of its QP that has passed by then. A QP armed
again while its event waits gets a second event later. The first then finds no passed
deadline, unless the new deadline has passed too by the time it is applied, in which case
the first applies it and the second finds none.

Under normal load a timer event's trace record comes at most 4 us plus 30 cycles after
``now_us`` reaches its deadline, not counting closed cycles (see `Latency`_). Under that load
a closed cycle is one in which a commit drain holds issue, or one of a short run in which the
timing wheel takes arms into one bank more slowly than they come. The load is counted from the trace, for each bank of the timing wheel (the QPs with the same QPN
mod ``wheel_banks``) and each microsecond of ``now_us``:

* every record of a CNP, timer event or destroy of the bank's QPs in that microsecond, twice
  if it sets the QP's nearer armed deadline earlier than it was;
* every nearer armed deadline set by such a record that falls in that microsecond;
* every such deadline set 64 us or more ahead, once more in the first microsecond of its
  64 us block.

The bound holds while no bank counts more than the cycles of a microsecond (333 at 333 MHz)
and fewer than ``cnp_fifo_depth / 2`` CNPs are at any time between ``rx_i`` and their
outcome. With a CNP every 56 us on every QP and K = T = 55 us, a bank of 2,048 QPs counts
about 146.

Above that load two rules keep timer events moving:

* At issue, a timer event at the head of the timer input becomes urgent once it has waited
  8 cycles outside commit drains, or 1,024 such cycles while the CNP FIFO holds at least
  half of its ``cnp_fifo_depth`` entries. An urgent timer event is issued ahead of every
  other input, and while it waits no other event of its QP is issued, so it goes at the
  first cycle in which issue is open (no commit drain and room in every side-effect queue)
  after its QP's event spacing.
* In the timing wheel, the walk of a bank that has a node to surface and room for its event
  gets at least one operation in every 4 cycles, ahead of arms.

Whatever the traffic at the ports, and not counting cycles in which a commit drain holds
issue, a timer event is therefore applied at most

   L_max = 4 us + (2,080 x num_qp + 12 x num_qp / wheel_banks) cycles

after ``now_us`` reaches its deadline, and at most

   L_low = 4 us + (48 x num_qp + 12 x num_qp / wheel_banks) cycles

if the CNP FIFO stays less than half full meanwhile. That holds whenever fewer than
``cnp_fifo_depth / 2`` CNPs are at any time between ``rx_i`` and their outcome (a trace
record, an ignored or discarded CNP, or a drop), which can be counted at the ports. At full
size (8,192 QPs, four banks) L_max is 17,063,936 cycles plus 4 us (51.2 ms at 333 MHz) and
L_low is 417,792 cycles plus 4 us (1,259 us). The bounds allow for every node of a bank
surfacing three times at one operation in four, and for two events per QP ahead at the event
pipeline, each taking at most 1,040 cycles there (24 while the CNP FIFO is less than half
full). They are approached
only when every QP falls due at once while other events fill every issue cycle.

Both bounds are counted in cycles, so in microseconds they grow with ``TB_INC``. The
deadline compare of `Combined timer events`_ sees a deadline as passed for 131,072 us after
it, which is 2.56 times L_max at 333 MHz (51,246 us). L_max stays inside that range for any
``TB_INC`` below 7.68 ns per cycle, and at 333 MHz commit drains can add about 26 million
cycles of waiting on top of L_max before it is left. A timer event applied later than that
finds no passed deadline, and its decay and increase are skipped until the QP is armed
again.

Both rules take cycles from other events only when the load is above capacity. While timer
events are due and CNPs arrive in every cycle, a timer event takes one issue cycle in nine
until the CNP FIFO is half full, and then one in 1,025. A CNP stream of one per cycle
therefore fills the second half of the FIFO by one entry in 1,025 cycles, and at full size
it is not dropped for timer events within its first 32,000 cycles. Arms into one wheel bank
at one per cycle, while that bank has nodes to surface, are taken at three in four, and the
rest back up into the event pipeline, which then holds issue until the wheel takes them.
There the CNP FIFO can overflow sooner if the CNP stream lasts.


Timebase
========

The timebase counts nanoseconds in 48 bits with a 24-bit fraction. Each cycle it adds
``TB_INC`` (8.24 fixed point; 3.003003 ns at 333 MHz is 50,381,707). It also keeps
``now_us``, the whole microseconds, used by the timing wheel. ``now_us`` counts whole
microseconds since the last timebase load (the loaded value divided by 1,000) and does not
wrap when the nanoseconds wrap at 2^48. After a load it keeps its old value until the new
value is ready, and it is exact within 80 cycles of the load. The timebase is loaded by the
timebase-load command, which is refused while any QP exists and otherwise takes any value,
forward or backward. It wraps modulo 2^48 ns; every
stored timestamp compares modulo its own width.


Event trace
===========

``trace_o`` carries one record for each event the pipeline applies (CNP, timer, byte and
config), in the cycle its context is written back: ``op`` (cnp, alpha_decay, inc_timer,
inc_byte flags of what was applied), ``cfg`` (a config event), ``qpn``, ``now_us`` (the
microsecond time used for deadlines) and the context after the event. A discarded event
(stale generation or epoch, or a QP not created) produces no record. Ignored CNPs produce
no record. A record is also produced for a timer event that finds no passed deadline, for a
timer or byte event of a QP whose class has RP disabled or is not in DCQCN mode, and for
every config event that completes with ``OK``, including a context read. A config event that fails produces no record.


Registers
=========

All registers are 32 bits, at word addresses. Reads and writes to an unmapped address, and
writes to a read-only register, get SLVERR and change nothing. ``wstrb`` must be all ones;
a write with any other strobe gets SLVERR. Reserved bits read as zero.

Parameters are written to a shadow copy and take effect together at a commit. The active
copy can be read back.

The register port takes one write and one read at a time. ``awready`` and ``wready`` are
high while no write address (or write data) is held and no write response waits, and
``arready`` is high while no read is in progress. A write is performed on the first rising
edge after the later of its AW and W handshakes, and ``bvalid`` is high from that edge. A
read samples the registers on the second rising edge after its AR handshake, and ``rvalid``
is high from the third, so a read returns the effect of every write whose last handshake
was on or before its own AR handshake. With ``bready`` and ``rready`` held high, a write
takes three cycles and a read five. The two low address bits are ignored. A read of ``CMD``
or ``COMMIT`` returns zero with OKAY.

A write to ``CMD_QPN`` or ``CMD_DATA0`` to ``CMD_DATA4`` while ``CMD_BUSY``, and a write to a
shadow parameter (0x0100 to 0x0108 and the class shadow sets) while ``COMMIT_BUSY``, gets
SLVERR and changes nothing. A write to ``COMMIT`` with bit 0 clear does nothing. A mode of 3
can be written to a shadow set and reads back as written; the commit then reports
``BAD_PARAM``. The commit range check covers the class sets only.

``CMD_STATUS`` bits [3:0] and [11:8] change together when a command completes and until then
show the previous command. ``COMMIT_STATUS`` [3:0] likewise changes when a commit completes.
``CMD_DONE`` and ``COMMIT_DONE`` are set at the clock edge where ``CMD_BUSY`` or
``COMMIT_BUSY`` falls. When a set and a write-one-to-clear of the same ``IRQ_STATUS`` bit meet
in one cycle, the bit stays set. ``irq_o`` changes at the same edge as the ``IRQ_STATUS`` or
``IRQ_ENABLE`` bit that causes it.

A context read that succeeds writes all of ``CMD_DATA``, which the 160-bit context fills. A
command with an error leaves ``CMD_DATA`` unchanged. Every successful commit converts the
static rate of all eight classes, in class order, whether or not it changed. The statistics
snapshot is taken at one clock edge, two cycles after the ``CMD`` write is performed, and the
snapshot bank holds the new values by the time ``CMD_BUSY`` reads low. An event whose count
has not yet reached the statistics unit at that edge appears in the next snapshot.

.. list-table:: Block registers
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x56474343
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - specification version 1.0
   * - 0x0008
     - ``NUM_QP``
     - RO
     - ``num_qp``
     - configured QPs
   * - 0x000C
     - ``STATUS``
     - RO
     - 0
     - [0] ``INIT_DONE`` (context sweep finished), [1] ``CMD_BUSY``, [2] ``COMMIT_BUSY``
   * - 0x0010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] ``CMD_DONE``, [1] ``COMMIT_DONE``, [4] ``CNP_OVERFLOW``, [5] ``CNP_QUEUE_FULL``,
       [6] ``BAD_QPN`` (any port), [7] ``NOT_CREATED`` (any port). Sticky; write 1 to clear.
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bit positions; ``irq_o`` = OR of (``IRQ_STATUS`` AND ``IRQ_ENABLE``)
   * - 0x0018
     - ``TIME_LO``
     - RO
     - 0
     - timebase ns [31:0]; reading it captures [47:32] for ``TIME_HI``
   * - 0x001C
     - ``TIME_HI``
     - RO
     - 0
     - [15:0] timebase ns [47:32] captured by the last ``TIME_LO`` read
   * - 0x0040
     - ``CMD``
     - WO
     - --
     - [3:0] opcode, [10:8] class (create). Writing starts a command; SLVERR while
       ``CMD_BUSY``.
   * - 0x0044
     - ``CMD_QPN``
     - RW
     - 0
     - [12:0] QPN of the command
   * - 0x0048
     - ``CMD_STATUS``
     - RO
     - 0
     - [3:0] status of the last command, [11:8] its opcode, [31] busy
   * - 0x0050 to 0x0060
     - ``CMD_DATA0`` to ``CMD_DATA4``
     - RW
     - 0
     - 160-bit data word, ``CMD_DATA0`` least significant. Context read and write use the
       packed ``vg_rp_ctx_t`` (160 bits); timebase load uses ``CMD_DATA0`` as ns [31:0] and
       ``CMD_DATA1[15:0]`` as ns [47:32].
   * - 0x0080
     - ``COMMIT``
     - WO
     - --
     - write 1 to bit 0 to start a commit; SLVERR while ``COMMIT_BUSY``
   * - 0x0084
     - ``COMMIT_STATUS``
     - RO
     - 0
     - [3:0] status of the last commit, [31] busy
   * - 0x0100
     - ``CNP_CLASS``
     - RW (shadow)
     - 7
     - [2:0] class of CNP requests
   * - 0x0104
     - ``CNP_CAP``
     - RW (shadow)
     - 0x00080000
     - [15:0] ``CAP_INTERVAL`` cycles per token (0 = no cap), [23:16] ``CAP_BURST``
   * - 0x0108
     - ``TB_INC``
     - RW (shadow)
     - 50,381,707
     - ns per cycle, 8.24 fixed point
   * - 0x0180 to 0x0188
     - active copies
     - RO
     - as above
     - active values of 0x0100 to 0x0108

Class parameters
----------------

Class *c* has its shadow set at ``0x1000 + 0x40 c`` and its active set, read only, at
``0x2000 + 0x40 c``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - fields
     - reset
     - range
   * - 0x00
     - ``CTRL``
     - [1:0] mode, [4] ``rp_en``, [5] ``np_en``, [6] ``hai_en``, [7] ``tgt_clamp``,
       [11:8] ``g_shift``, [23:16] ``f_rounds``, [31:24] ``weight``
     - DCQCN, 1, 1, 1, 1, 8, 5, 1
     - mode 0 to 2; ``f_rounds`` >= 1; ``weight`` >= 1
   * - 0x04
     - ``TIMERS``
     - [11:0] ``k_us``, [27:16] ``t_us``
     - 55, 55
     - 1 to 4,095 us each
   * - 0x08
     - ``B_BYTES``
     - [25:0]
     - 4,194,304
     - 64 to 2^26 - 1
   * - 0x0C
     - ``R_AI``
     - [23:0]
     - 6,400 (200 Mb/s)
     - any
   * - 0x10
     - ``R_HAI``
     - [23:0]
     - 64,000 (2 Gb/s)
     - any
   * - 0x14
     - ``MIN_RATE``
     - [23:0]
     - 3,200 (100 Mb/s)
     - 1 to ``MAX_RATE``
   * - 0x18
     - ``MAX_RATE``
     - [23:0]
     - 12,800,000 (400 Gb/s)
     - ``MIN_RATE`` to 12,800,000
   * - 0x1C
     - ``STATIC_RATE``
     - [23:0]
     - 12,800,000
     - 1 to 12,800,000
   * - 0x20
     - ``N_NS``
     - [23:0]
     - 50,000
     - any; 0 sends a CNP for every mark that finds no request pending
   * - 0x24
     - ``ALLOWANCE_NS``
     - [15:0]
     - 256
     - any

The gain default g = 1/256 follows the DCQCN paper. R_AI and R_HAI are five times the
paper's 40 Gb/s settings; B of 4 MiB is about 84 us at 400 Gb/s, in step with T. N, K and F
are the values the requirements fix.

Statistics
----------

``CNP_IGNORED``, ``RATE_CUTS``, ``TIMER_EVENTS`` and ``BYTE_EVENTS`` count by the class
stored in the QP's context. ``TIMER_EVENTS`` counts timer events whose generation matches and
whose QP exists, including those of a class with RP disabled.

Counters are 64 bits and are read from the snapshot bank, which the snapshot command loads
from the live counters in one cycle. The low word is at the address below and the high word
4 bytes above it. Live counters start at zero after reset and wrap.

Class counter *i* of class *c* is at ``0x4000 + 0x80 c + 8 i``:

.. list-table::
   :header-rows: 1

   * - i
     - name
     - counts
   * - 0
     - ``GRANTS``
     - grants accepted at ``gnt_o``
   * - 1
     - ``GRANT_BYTES``
     - their ``len``
   * - 2
     - ``CNP_SENT``
     - CNP requests accepted at ``cnp_o``, by CNP class
   * - 3
     - ``CNP_DROPPED``
     - CNP requests dropped on a full CNP queue, by the marked packet's class
   * - 4
     - ``CNP_RX``
     - CNPs received at ``rx_i`` with the QPN in range, by ``rx_i.tc``
   * - 5
     - ``CNP_IGNORED``
     - CNPs not applied because the QP's class has RP disabled or is not in DCQCN mode
   * - 6
     - ``CE_MARKED``
     - CE-marked data packets for created QPs, by ``rx_i.tc``
   * - 7
     - ``CE_IGNORED``
     - CE-marked packets of a class with NP disabled or not in DCQCN mode
   * - 8
     - ``COMPLETIONS``
     - completions accepted for created QPs, by the QP's class
   * - 9
     - ``COMPL_BYTES``
     - their bytes
   * - 10
     - ``RATE_CUTS``
     - CNPs applied
   * - 11
     - ``TIMER_EVENTS``
     - timer events applied, including those that found no passed deadline
   * - 12
     - ``BYTE_EVENTS``
     - byte events received by the event pipeline, including stale ones
   * - 13
     - ``PAUSED_CYCLES``
     - cycles with the class's ``pfc_pause_i`` bit high

Port drop counters
------------------

Cause *k* is at ``0x4800 + 8 k``:

.. list-table::
   :header-rows: 1

   * - k
     - name
   * - 0
     - ``RX_CNP_BAD_QPN``
   * - 1
     - ``RX_CNP_NOT_CREATED``
   * - 2
     - ``RX_CNP_OVERFLOW``
   * - 3
     - ``RX_CE_BAD_QPN``
   * - 4
     - ``RX_CE_NOT_CREATED``
   * - 5
     - ``BL_BAD_QPN``
   * - 6
     - ``BL_NOT_CREATED``
   * - 7
     - ``BL_BAD_CLASS``
   * - 8
     - ``CPL_BAD_QPN``
   * - 9
     - ``CPL_NOT_CREATED``


Commands
========

A command is started by writing ``CMD`` after ``CMD_QPN`` and, where used, ``CMD_DATA``.
``CMD_BUSY`` is set from the write until the command completes; ``CMD_DONE`` is then set in
``IRQ_STATUS`` and ``CMD_STATUS`` holds the result.

.. list-table::
   :header-rows: 1

   * - opcode
     - command
     - effect
     - errors
   * - 1
     - create
     - creates QP ``CMD_QPN`` in class ``CMD[10:8]`` (see `Create, destroy and class
       modes`_); waits while the context sweep has not yet passed the QP or the pacer still
       holds a calendar entry of the QPN's last destroy (see `Destroy time`_), and completes
       once the pacer holds the QP, so every port sees it created from the cycle
       ``CMD_BUSY`` falls
     - ``BAD_QPN``, ``EXISTS``
   * - 2
     - destroy
     - destroys the QP; completes only after the pacer has taken it out of its eligible
       list, prefetch FIFO, head register and return path and withdrawn any presented
       grant (see `Destroy time`_)
     - ``BAD_QPN``, ``MISSING``
   * - 3
     - context read
     - copies the context to ``CMD_DATA`` (the context as the command leaves it)
     - ``BAD_QPN``, ``MISSING``
   * - 4
     - context write
     - writes ``rc``, ``rt``, their fractions, ``alpha``, ``tstage``, ``bstage`` from
       ``CMD_DATA``; other
       fields are kept. A new ``rc`` reaches the pacer as a rate change when the QP's
       class is in DCQCN mode.
     - ``BAD_QPN``, ``MISSING``
   * - 5
     - timebase load
     - loads the timebase from ``CMD_DATA0`` and ``CMD_DATA1``, fraction zero
     - ``QPS_EXIST``
   * - 6
     - statistics snapshot
     - copies every live counter to the snapshot bank in one cycle
     - none
   * - other
     -
     - none
     - ``BAD_OP``

.. list-table:: Status codes
   :header-rows: 1

   * - code
     - name
   * - 0
     - ``OK``
   * - 1
     - ``BAD_QPN`` (QPN at or above ``num_qp``)
   * - 2
     - ``EXISTS``
   * - 3
     - ``MISSING``
   * - 4
     - ``QPS_EXIST``
   * - 5
     - ``BAD_OP``
   * - 6
     - ``BAD_PARAM`` (commit)

A command with an error changes no state.

Destroy time
------------

A destroy takes a fixed time, whatever the backlog, and the other QPs keep being granted
throughout. The pacer flushes the QP from its class heads and its return path and unlinks it
from its eligible list if it is in one. A calendar entry of the QP stays where it is, and
the calendar walk or the cascade drops it when it reaches it. The bounds are counted from
the destroy's trace record:

.. list-table::
   :header-rows: 1

   * - event
     - at most
   * - last grant of the QP presented
     - 16 cycles
   * - ``CMD_BUSY`` falls
     - 96 cycles
   * - a create of the same QPN completes
     - 1,048,576 ns (the span of the coarse calendar at full size)

The create bound holds while the calendar walk keeps up with the timebase, and it only
matters when the destroyed QP had a calendar entry. The pacer never links one QPN twice, so
such a create waits with ``CMD_BUSY`` set until the old entry has been dropped. Otherwise a
create takes its usual time. Grants, reports and corrections that arrive during a destroy do
not lengthen it.

The 96 cycles cover the way of the destroy to the pacer, the drain of the schedule
pipeline's inserts into the calendar (up to 32 cycles), the unlink and the returns that had
already left the wait buffer at the flush. There are at most 12 of those, and the schedule
pipeline takes them within 32 cycles because reports get at most five issue slots in eight.

Commit
------

Writing ``COMMIT`` checks every shadow value against its range. If any is outside,
``COMMIT_STATUS`` reports ``BAD_PARAM`` and nothing changes. Otherwise the commit waits
until the CNP event FIFO has room for a whole drain, stops event issue, lets every event in
flight write back, switches every class's active set and the global set in one cycle, and
resumes. No event therefore sees two parameter sets. Under CNPs in every cycle each commit
leaves its drain in the CNP event FIFO, so a later commit waits, with ``COMMIT_BUSY`` set,
until the CNP stream pauses. A static rate changed by a commit is
converted to an interval and reaches the pacer a few cycles after the switch. The new K and
T apply from the next event of each QP; an armed timer keeps its deadline until then, and a
re-arm to an earlier deadline takes effect at once.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - CNP, timer and byte events of one QP in consecutive cycles
     - applied in issue order, each on the result of the one before
   * - a command and events for the same QP
     - the command is an event in the config input and is ordered with the QP's other
       events by the pipeline's priority; which one is first is free
   * - a destroy and a grant being presented for the QP
     - the grant is withdrawn unless it is accepted in the same cycle the pacer flushes it;
       an accepted grant is counted
   * - a backlog report and a destroy of the same QP
     - a report accepted before the destroy completes is discarded with the QP
   * - a CE mark and the acceptance of a CNP request for the same QP in one cycle
     - the mark sees the QP as pending and sends nothing
   * - two CE marks for one QP in consecutive cycles
     - the second sees the first's pending mark
   * - a completion and an epoch write for the same QP
     - the epoch write is applied first
   * - an AXI read and write in the same cycle
     - the write is performed first; a write performed on the edge at which a read samples
       is not seen by it
   * - commit and command together
     - both proceed; a create uses the class's active set in force when it is applied


Reset
=====

While ``rst_ni`` is low every valid and ready output is low, ``irq_o`` is low and
``trace_valid_o`` is low. ``rst_ni`` is synchronized: the block leaves reset on the second
rising edge of ``clk_i`` after ``rst_ni`` rises, and from the next cycle every ready is
high and the AXI port accepts accesses. Reset clears every register to its reset value,
the statistics, every FIFO and queue, and marks every QP not created. The per-QP tables
are then swept at one entry per cycle; ``STATUS.INIT_DONE`` rises when the sweep ends
(about ``num_qp`` cycles). Side effects of the event pipeline that reach a table still being
swept wait for its sweep, so events issued in the sweep can be applied late. A create for a QP the sweep has not reached waits. Completions
and CE-marked packets in the sweep see every QP as not created and are counted as such. A CNP
is applied to a QP whose create has completed. A
backlog report in the sweep is dropped and counted as not created if the pacer's sweep has
not reached its QP; a QP whose create has completed takes reports normally while the sweep
continues. The block has a single clock domain, so there is no partial reset.
