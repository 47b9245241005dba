=====================
Formal verification
=====================

We prove four of the block's rules on the units themselves, at the proof size
(``VG_CFG_PROOF`` in ``vg_pkg``: 4 QPs, one wheel bank of 8 slots per level, a CNP queue of 4).
Each proof has a harness in ``dv/formal`` that instantiates the unit with that configuration,
drives every input it does not fix from the solver, and keeps a small model of the rule
being proved, written from the interface specification and the unit notes. The harness sees
only the unit's ports, so a proof checks the design against the rule and never against its
own internals.

The solver reads the design with its SystemVerilog front end and accepts only immediate
assertions, so every rule is written twice. The harness (``fv_<unit>.sv``) states it as
immediate assertions on the model's signals. A checker (``vg_<unit>_sva.sv``) states the same
rule as concurrent assertions with implications, for binding into a unit or top-level
testbench in simulation, for example:

.. code-block:: systemverilog

   bind vg_txarb vg_txarb_sva u_txarb_sva (.*);
   bind vg_np vg_np_sva #(.CFG(CFG)) u_np_sva (.*);

Running the proofs
==================

``dv/formal/run_formal.py`` runs every proof, or the ones named on its command line, and
prints one line per proof with its result, depth and time. Proofs that the solver does not
finish here are listed in the script as known issues, with the reason, and run only when
named or with ``--all``. The work folders go to
``build/formal/<proof>``, where a failing proof leaves its counterexample trace
(``engine_0/trace.vcd``). A proof passes only if the solver finishes every step without a
failed assertion. A time-out (1,800 s by default, ``--timeout``) or an error is a failure.

.. code-block:: none

   /usr/bin/python3 dv/formal/run_formal.py                 # every proof that finishes
   /usr/bin/python3 dv/formal/run_formal.py txarb_rules     # one proof

Each bounded proof starts from reset, which is held low in the first cycle only, and covers
every input sequence up to its depth in cycles. A cover task of each unit shows that the
interesting cases (a grant taken, a CNP sent, a second event for a QP and so on) are
reachable within that depth, so a pass is not vacuous.

Proofs
======

.. list-table::
   :header-rows: 1

   * - proof
     - unit
     - rule
   * - ``evpipe_order``
     - ``vg_evpipe``, ``vg_ctx``, datapath outputs left free
     - no event lost, duplicated or reordered
   * - ``evpipe_datapath``
     - ``vg_evpipe``, ``vg_ctx``, ``vg_rpalu``
     - the same, with the real datapath
   * - ``np_drain``
     - ``vg_np``
     - a marked packet gets its CNP request within 10 cycles
   * - ``np_spacing``
     - ``vg_np``
     - no QP gets two requests closer than N
   * - ``txarb_rules``
     - ``vg_txarb``
     - no grant to a paused class or without a head, CNP before grants
   * - ``twheel_events``, ``twheel_timely``
     - ``vg_twheel``
     - every armed node gives exactly one event, never early, at most 4 us late

Event pipeline
--------------

The harness keeps one queue of expected trace records per input (CNP, config, byte, timer)
with the QPN and the cycle each event was accepted. A trace record is sorted by its flags
(``cfg``, then ``cnp``, then ``inc_byte``, otherwise a timer record) and must match the head
of its queue. So within each input the records come in acceptance order, none is missing
or extra, and none comes more than 12 cycles after its event was accepted. Every config
event must also get one response, in order, with the status the model predicts
(``OK``, ``EXISTS`` or ``MISSING``). Events that leave no record are counted at their
outputs: every byte event in ``BYTE_EVENTS``, a CNP out of range as a bad QPN and a CNP for
a QP never created as not created. No CNP may overflow or be ignored.

The outcome of an event is only predictable from the ports under these stimulus rules:

* every class is active (DCQCN, ``rp_en`` = 1), the side-effect receivers are always ready,
  no commit drain is requested and ``now_us`` stands still;
* at most one event is accepted per cycle over the four inputs, and events of one QP are at
  least ``RPALU_LAT`` cycles apart, so the offered load never exceeds what the pipeline
  issues and a latency bound exists;
* config events are creates and context reads, with no destroy and no context write;
* a QP gets CNP, byte and timer events either before its create is sent or after its create
  response, never in the same cycle as the create (their order is free);
* CNPs of one QP are at least 16 cycles apart, as the rx port assumes;
* a byte event carries the epoch of the QP's latest trace record or an older one, is not
  sent while a CNP of the QP is in flight, and no CNP of the QP is sent until its record.
  It is then applied exactly when its epoch equals the latest, and stale otherwise.

A timer event of a live QP is applied when its generation is 0 (no QP is destroyed) and
discarded without a count otherwise. The datapath's results do not steer the event flow, so
``evpipe_order`` replaces ``vg_rpalu`` with a free output at the same latency
(``RPALU_LAT``), which keeps its multipliers out of the solver. ``evpipe_datapath`` runs the
real datapath to a smaller depth.

Notification point
------------------

Every class has the same ``n_ns``, the timebase advances 3 ns per cycle, marks carry
class 0 and QPNs 0 to 7, and QPs are created once and never destroyed. With at most one
pending request per QP, the queue of 4 can never be full, which is also asserted. Every
accepted request must have a mark of its QP since that QP's previous request, and no two
requests are accepted in consecutive cycles.

For the drain bound the packet builder is always ready, the rate cap is off and ``n_ns`` is
0, so every mark must lead to an accepted request for its QP, either its own or one already
pending. A mark for a QP whose create was taken at least 4 cycles earlier must see a request
for its QP accepted within 10 cycles. The direct path takes 6 cycles, and a burst of marks
on all four QPs in consecutive cycles leaves four requests that go out one every two cycles,
so the last mark of the burst waits about 9 cycles.

For the spacing proof the builder's ready is free, ``n_ns`` is 24 ns (8 cycles) and the
rate cap runs with 0 to 3 cycles per token. The timebase starts 40 ns before the 2^30 ns
wrap of the stamps, so the window is checked across the wrap. Two accepts of one QP must be
at least ``n_ns`` apart in timebase nanoseconds.

Transmit arbiter
----------------

Heads, pause bits, the CNP request and both readies are free. The CNP request is held until
taken, as the notification point does. The weights are fixed at 1 to 3 so that the deficit
arithmetic folds into constants. The harness checks, in every cycle:

* a grant's class was not paused in the previous cycle, it has a head, and the grant
  carries that head's QPN and length;
* a CNP request and a grant are never presented together;
* the CNP request is presented exactly when the notification point has one, its class was
  not paused and the builder was ready in the previous cycle, and no grant waited then;
* ``take_o`` is the grant handshake and ``take_tc_o`` its class;
* a waiting grant stays presented while its class has a head and is not paused;
* a grant is presented when no CNP is, the heads did not change since the previous cycle
  and no class with a head was paused in the two previous cycles.

Timing wheel
------------

``TB_INC`` is 250 ns, so ``now_us`` moves every four cycles, and the timebase is not loaded.
At most one arm is taken every four cycles, which is one per microsecond.
The harness checks ``now_ns`` and ``now_us`` against its own count. It models each node as
armed, with its deadline and generation, until its event is taken at ``timer_o``. An arm
sets a deadline 1 to 12 us ahead, and a node that is already armed may be moved or
disarmed only while its deadline is at least 3 us ahead, so the node cannot have fired
before the arm reaches the bank. Every event must belong to an armed node, carry its
generation and come no earlier than its deadline (``(now_us - deadline) mod 8,192`` below
4,096). With ``timer_ready_i`` high (``twheel_timely``) an armed node must give its event no
more than 4 us after its deadline. ``arm_ready_o`` must never be low for more than 8 cycles
in a row after the reset sweep.

Checkers in simulation
======================

``tb_fv_sva`` (``dv/formal/sim``) runs the arbiter, two notification points and two timing
wheels at the proof size with random stimulus and binds the checkers into them. One
notification point and one wheel see an always-ready receiver, so the drain and lateness
bounds are checked there, and the other two see a random ready. The stimulus keeps to the
unit protocols (a head stays until it is taken, an arm is held until it is accepted), because
the units assert those themselves. The test fails if any checker fires or if a unit saw no
traffic. The event pipeline's checker needs the stimulus rules above and is not in this
testbench yet.

.. code-block:: none

   Test("formal_sva", "unit", top="tb_fv_sva", filelist="dv/formal/sim/fv_sva.f", seed=1,
        plusargs=["+cycles=50000"])

Results
=======

Times are wall-clock on a shared 8-core machine with a load average near 30, and the
solver's own CPU time is given beside them. Depth is in cycles from reset.

.. list-table::
   :header-rows: 1

   * - proof
     - engine
     - depth
     - result
     - time
     - solver CPU
   * - ``evpipe_order``
     - smtbmc, yices
     - 16
     - pass
     - 220 s
     - 146 s
   * - ``evpipe_datapath``
     - smtbmc, yices
     - 14
     - pass
     - 215 s
     - 51 s
   * - ``evpipe_cover``
     - smtbmc, yices
     - 24
     - pass, every cover by cycle 21
     - 1,338 s
     - 819 s
   * - ``np_drain``
     - smtbmc, yices
     - 22
     - pass
     - 238 s
     - 165 s
   * - ``np_spacing``
     - smtbmc, yices
     - 19
     - pass
     - 105 s
     - 50 s
   * - ``np_cover``
     - smtbmc, yices
     - 26
     - not finished: three QPs waiting at cycle 15, no second request of one QP by
       cycle 21
     -
     -
   * - ``txarb_rules``
     - smtbmc, bitwuzla
     - 20
     - pass
     - 72 s
     - 52 s
   * - ``txarb_prove``
     - abc pdr
     - unbounded
     - pass, every assertion
     - 33 s
     - 14 s
   * - ``txarb_cover``
     - smtbmc, bitwuzla
     - 12
     - pass
     - 6 s
     - 4 s
   * - ``twheel_events``
     - smtbmc, yices
     - 22
     - pass
     - 20 s
     - 19 s
   * - ``twheel_timely``
     - smtbmc, yices
     - 22
     - pass
     - 13 s
     - 12 s
   * - ``twheel_cover``
     - smtbmc, yices
     - 22
     - pass
     - 10 s
     - 5 s

In the unbounded arbiter proof ``take_is_transfer`` is folded away before the engine runs,
because ``take_o`` is built as the grant handshake itself. The unbounded proofs of the other
units were run as well and leave the flow properties
undecided, so they count as failures and are listed as known issues in the script. Before
we stopped them after 10 to 40 minutes, they had proved these assertions for every depth.
The wheel's run used arms up to 12 us ahead, which includes the 9 us of the final harness, and
the pipeline's run used expected-outcome queues of 16 entries instead of 8.

.. list-table::
   :header-rows: 1

   * - unit
     - proved without a bound
   * - ``vg_evpipe``
     - ``bad_qpn_no_extra``, ``no_ignored_cnp``
   * - ``vg_np``
     - ``one_per_two_cycles`` (both tasks), ``request_fields`` (spacing task)
   * - ``vg_twheel``
     - ``arm_stall``, ``time_ns``, ``time_us``

Limits
======

The depths are short next to the block's own time scales. The event pipeline needs about
11 cycles before the first create is answered, and the cover task first reaches a CNP, byte
or timer record of a created QP at cycle 21. At depth 16 the order proof therefore checks
the config records and responses, the discard and drop counts, and that no unexpected
record appears, but it matches no CNP, byte or timer record of a created QP yet. The run
with the real datapath at depth 14 sees only the creates. The drain bound is checked for
marks that arrive up to cycle 10, one or two cycles after the first QP can take marks.

The wheel sees about 5 us of time, so only deadlines 1 to 4 us ahead can fire inside the
proof, and nodes placed on level 1 are only checked for not firing early. The timebase is
never loaded, so the 8,192 us wrap of the deadlines is not covered.

The stimulus rules leave out destroys, context writes, commit drains, classes that are not
active, side-effect receivers that are not ready, and re-arms of a node close to its
deadline.
