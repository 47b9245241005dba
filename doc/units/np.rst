=====================================
Notification point (``vg_np``)
=====================================

``vg_np`` turns CE-marked data packets into CNP requests under the N-window rule of the
interface specification (section "Notification point"). Every QP has one 32-bit entry in a
``vg_ram_1r1w`` table. A mark reads its entry, is decided in the fourth cycle after it
arrives, and either queues a request or does nothing. Requests wait in the CNP queue, pass
the rate cap into one presented register and go to the arbiter, which hands them to the
packet builder. The send time is written back into the table when the request is accepted.

Structure
=========

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``vg_np``
     - reset sweep, the mark pipeline and its decision, the scrub lane, the table's write port,
       create and destroy, stamp slots, the accept history and the counters
   * - ``vg_np_queue``
     - CNP queue with its live bits, rate cap and the presented request, which counts toward
       the queue depth

Table entry
===========

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``state``
     - 2
     - ``NP_FREE`` (0, not created), ``NP_IDLE`` (1, created, no last-CNP time),
       ``NP_STAMPED`` (2, last-CNP time valid), ``NP_PENDING`` (3, request queued or presented)
   * - ``stamp``
     - 30
     - ``now_ns[29:0]`` in the cycle the last request was accepted, used in ``NP_STAMPED`` only

While a request is pending the stamp is never looked at, so one state field covers the
created, valid and pending bits of the plan and the entry fits 32 bits (two entries per
macro word on the ASAP7 build).

Pipeline
========

Cycle 0 is the cycle the packet is on ``rx_i``.

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
   * - 0
     - input
     - CE filter and range check, ``now_ns[29:0]`` captured
   * - 1
     - read
     - table read issued; ``RX_CE_BAD_QPN`` is counted
   * - 2
     - read wait
     -
   * - 3
     - select
     - forward newer writes and waiting stamps onto the read data, age = now - stamp,
       class parameters looked up by ``rx_i.tc``
   * - 4
     - decide
     - state check, window compare, queue push or drop, table write chosen
   * - 5
     - write
     - table written; the queue head is loaded into the presented register
   * - 6
     - present
     - ``cnp_valid_o`` high

With the queue empty, a token in the bucket and the arbiter passing the request, a marked
packet in cycle 0 gives ``cnp_valid_o`` at the top in cycle 6. The counters leave one cycle
after the decision.

Write port
==========

The table has one write port, chosen in the decide cycle and applied from a register in the
next cycle. The priority is fixed:

.. list-table::
   :header-rows: 1

   * - priority
     - writer
     - data
     - when it cannot write
   * - 1
     - reset sweep
     - ``NP_FREE``
     - never blocked, runs alone
   * - 2
     - decision (mark that queues, then scrub that expires)
     - ``NP_PENDING`` or ``NP_IDLE``
     - a scrub write waits for a cycle without a queueing mark
   * - 3
     - create or destroy
     - ``NP_IDLE`` or ``NP_FREE``
     - waits in a one-entry register, ``qpctl_ready_o`` low meanwhile
   * - 4
     - stamp slot
     - ``NP_STAMPED`` with the accept time
     - waits in its slot

There are four stamp slots. A request is only loaded into the presented register while a
slot is free, and only one request is presented at a time, so an accept always finds a slot.
If decision writes keep the port busy, the slots fill, nothing new is presented, the queue
fills, and marks are then dropped without a write, which frees the port again. A create or
destroy waits only on decision writes and gets through in the same way.

Hazards
=======

The read misses the writes applied in its own cycle and the two after it (cycles 1 to 3
above). The select stage keeps the last three writes and picks the newest that hits,
and a stamp slot for the QP beats all of them because a slot is always newer than any
applied write of its QP. The decide stage also checks the write applied in cycle 4, which
covers the mark directly ahead of it.

A mark must see a request accepted in its own arrival cycle or later as still pending (the
table in "Requests that meet"). We keep the QPNs of the live accepts of the last four cycles
and treat a hit as ``NP_PENDING``. Marks measure age from their arrival time, so an accept
after arrival cannot show as an old stamp.

Two waiting stamps for one QP cannot exist. A mark that queues a new request for the QP
cancels a waiting stamp, and so does a destroy. For example, with ``n_ns`` = 0 a mark two
cycles after an accept can queue again while the stamp still waits, and the stamp must not
overwrite the new pending state afterwards.

Scrub
=====

The scrub keeps a last-CNP time from aliasing after the 2^30 ns wrap of the stamp. It runs
in a lane of its own beside the marks, with the same four stages, and reads a copy of every
entry that holds only the state and the top six stamp bits (``stamp[29:24]``). The copy
(``u_copy``, 8 bits per QP) is written with every table write, so it has the table's
contents, and its read port belongs to the scrub. Marks in every cycle therefore cannot hold
the scrub off, which they could when a scrub visit had to find a cycle with no mark read.

A visit is due every ``scrub_period`` cycles. The lane forwards the last three writes and the
stamp slots onto the copy exactly as the marks do, and compares the stamp's top bits with
``now_ns[29:24]``. A difference of three or more means the stamp is more than 2^25 ns old,
and every stamp of 2^26 ns or more shows at least three. Such a ``NP_STAMPED`` entry is
rewritten as ``NP_IDLE`` in the decision's write slot. The largest ``n_ns`` is just under
2^24 ns, and a mark still in flight measures age only a few cycles earlier than the scrub, so
the rewrite never changes a decision.

A mark that queues a request in the same cycle keeps the write slot, because its pending
state must be written at once for the marks behind it. The scrub then issues its read again
in every cycle until one visit of the same entry finds the slot free. A pass bit on each
visit tells which one completes the entry, and the extra visits of an entry that is already
done make the same decision again. A queueing mark in every cycle needs a free queue entry in
every cycle, and the queue drains at most one request every two cycles, so a run of refused
visits ends within about two queue depths. An assertion checks that a due visit completes
within 3 ``np_queue_depth`` + 4 cycles.

At full size a pass takes at most 8,192 x (4,096 + 196) cycles, about 0.106 s at 333 MHz,
against 2^30 - 2^26 - 2^24 ns (about 0.99 s) before a stamp could alias. At the proof size
(4 QPs, a visit every 16 cycles) a pass is 128 cycles at most, short enough for any
timebase increment. ``np_proof_wrap`` runs the proof size with a timebase of 255 ns per cycle
and marks in every cycle across the wrap, and the victim's mark after the wrap must send a
request. That test failed on the earlier scrub, which only used cycles without a mark.

Create, destroy and the queue
=============================

A create writes ``NP_IDLE`` and a destroy writes ``NP_FREE``. A destroy also marks every
queued request of the QP dead, which is why the queue is built here with a live bit per entry
instead of on ``vg_fifo``. Dead entries are dropped when they reach the head and still take a
queue slot until then.

The presented register is loaded as soon as a token and a stamp slot are free, which can be
long before the arbiter shows the request at ``cnp_o`` (the packet builder is not ready, or
the CNP class is paused). So the register is treated as the last queue entry until the
request's first cycle at the port, which ``vg_np`` learns from the arbiter's ``cnp_valid_o``
(``cnp_shown_i``):

* the register counts toward ``np_queue_depth``, so at most 64 requests wait at full size
  whether the head is held back by the rate cap (all 64 in the queue) or by the port (63
  in the queue and one in the register);
* until the first cycle at the port the request carries the ``CNP_CLASS`` in force, and the
  arbiter checks the pause of that class. The class is latched in ``pres_tc_q`` in that
  cycle and kept until the accept;
* a destroy of the QP before the first cycle at the port drops the request. A request loaded
  in the cycle of its destroy is hidden from the arbiter and dropped at the next edge. Once
  the request has been shown it is sent even if its QP is destroyed, and its acceptance then
  writes no stamp.

For example, with ``cnp_ready_i`` held low, marks for QP 0 and then QP 1 put QP 0 in the
register and QP 1 in the queue. A destroy of QP 0 drops the register, QP 1 is loaded in the
following cycle, and only QP 1's request is sent when the builder becomes ready. A commit
that moves ``CNP_CLASS`` from 7 to 2 in the same wait sends both with class 2.

Rate cap
========

The bucket holds up to ``CAP_BURST`` tokens. With ``CAP_INTERVAL`` = 0 it is held full.
Otherwise a token is added every ``CAP_INTERVAL`` cycles and each accept takes one. A
request is loaded only when a token is there, and the token is taken at the accept. The
presented register is reloaded at the earliest in the cycle after an accept, which gives the
limit of one request every two cycles.

Timing
======

The select stage is the longest path: the seven-way forward select followed by the 30-bit
age subtract. Synthesis of the unit alone at the ASAP7 slow corner puts it at -9.3 ps
(``wr_q`` into ``decide_q``), while in the full top no failing endpoint lies in the
notification point. If layout misses it, the subtract can be done per candidate ahead of the
select.
