=====================
Formal verification
=====================

We prove five of the block's rules on the units themselves, at the proof size
(``VG_CFG_PROOF`` in ``vg_pkg``: 4 QPs, one wheel bank of 8 slots per level, 8 fine and 4
coarse calendar slots, a CNP queue of 4 and side queues of 4).
Each proof has a harness in ``dv/formal`` that instantiates the unit with that configuration,
drives every input it does not fix from the solver, and keeps a small model of the rule
being proved, written from the interface specification and the unit notes. The harness sees
only the unit's ports, so a proof checks the design against the rule and never against its
own internals. The arbiter's harness is the exception, because its rules are stated on the
deficits and the selection, and its unbounded proof needs invariants on the arbiter's
registers (Transmit arbiter below).

The solver reads the design with its SystemVerilog front end and accepts only immediate
assertions and a clocked assertion of one expression, so every rule is written twice. The
harness (``fv_<unit>.sv``) states it as immediate assertions on the model's signals. A
checker (``vg_<unit>_sva.sv``) states the same rule as concurrent assertions with
implications, for binding into a unit or top-level testbench in simulation, for example:

.. code-block:: systemverilog

   bind vg_txarb vg_txarb_sva u_txarb_sva (.*);
   bind vg_np vg_np_sva #(.CFG(CFG)) u_np_sva (.*);

The calendar proof and its checker share the per-QP bookkeeping in ``fv_calendar_model``,
which is built from the ports of the pacer and the arbiter alone.

Running the proofs
==================

``make formal`` runs ``dv/formal/run_formal.py``, which runs the proofs two at a time
(``FORMAL_JOBS``), the longest first, and prints one line per proof with its kind, result,
depth and time, then the closing ``N passed, N failed`` line. It runs in CI and counts there
as one check. A proof passes only if the solver finishes without a failed assertion. A
time-out (900 s per proof, ``--timeout``), an error or an undecided unbounded proof is a
failure. The work folders go to ``build/formal/<proof>``.

.. code-block:: none

   make formal                                                # the CI set
   /usr/bin/python3 dv/formal/run_formal.py calendar_rules    # one proof
   /usr/bin/python3 dv/formal/run_formal.py --all             # also the open ones

Each proof has one of these kinds:

.. list-table::
   :header-rows: 1

   * - kind
     - passes when
     - in CI
   * - bounded
     - no assertion fails up to the stated depth
     - yes
   * - unbounded
     - every assertion is proved for every depth
     - yes
   * - cover
     - every cover statement is reached within the stated depth
     - yes
   * - reach
     - a cover goal is met within the stated depth (see below)
     - yes
   * - undecided
     - an unbounded proof the engines leave open; never counted as a pass, and its bounded
       proof stands in the CI set
     - no
   * - known
     - fails for the reason listed in the script
     - no
   * - extra
     - as cover
     - no

Each bounded proof starts from reset, which is held low in the first cycle only, and covers
every input sequence up to its depth in cycles. Cover statements show that the checks see
the interesting cases within that depth, so a pass is not vacuous. The event pipeline and
the calendar are too large for the cover engine at the depth they need, so their goals run
as reach tasks instead, one goal per task: with ``FV_REACH`` set to the goal's number, the
harness drops its checks and asserts that the goal never happens. The bounded engine fails
that assertion in the first cycle the goal can be met, and the script counts the failure
as the pass. A reach task that finishes without a failure has not reached its goal within
the depth, and fails.

The event pipeline's order proof and reach tasks use the bounded engine of ABC, which reports a failure
without a trace here (``aigsmt none``, because converting its counterexample to a trace
stops on a signal missing from the witness map). To get a trace, run the same task with
the ``smtbmc`` engine. For ``evpipe_latency`` that engine had not finished step 21 after 20
minutes, so we converted the ABC witness with the unmapped bits left out instead. They are
the 1,208 result-register bits that the free datapath leaves undriven, and the trace then
replays in Yosys's ``sim`` with the same failing assertions.

Proofs
======

.. list-table::
   :header-rows: 1

   * - proof
     - unit
     - rule
   * - ``evpipe_order``
     - ``vg_evpipe``, ``vg_ctx``, datapath outputs left free
     - no event duplicated or reordered, no extra record
   * - ``evpipe_latency``
     - the same
     - no event lost: every event issued within the unit notes' bound and written back 8
       cycles later
   * - ``evpipe_datapath``
     - ``vg_evpipe``, ``vg_ctx``, ``vg_rpalu``
     - the same, with the real datapath
   * - ``np_drain``
     - ``vg_np``
     - a marked packet gets its CNP request within 10 cycles
   * - ``np_spacing``
     - ``vg_np``
     - no QP gets two requests closer than N
   * - ``txarb_rules``, ``txarb_prove``
     - ``vg_txarb``
     - no grant to a paused class or without a head, CNP before grants, no grant in the
       cycle a waiting grant is withdrawn, prompt grants as specified, and deficits in range
   * - ``twheel_events``, ``twheel_timely``
     - ``vg_twheel``
     - every armed node gives exactly one event, never early, at most 4 us late
   * - ``calendar_rules``
     - ``vg_pacer`` and ``vg_txarb`` together
     - every QP placed in the calendar leaves once per placement, never early and within
       a bound, no grant goes to a paused class or an ineligible QP, and a destroyed QP is
       granted nothing once its destroy completes

Event pipeline
--------------

The harness keeps one queue of expected trace records per input (CNP, config, byte, timer)
with the QPN and the cycle each event was accepted. A trace record is sorted by its flags
(``cfg``, then ``cnp``, then ``inc_byte``, otherwise a timer record) and must match the head
of its queue. So within each input the records come in acceptance order, and none is
missing or extra. Every config event must also get one response, in order, with the status
the model predicts (``OK``, ``EXISTS`` or ``MISSING``). Events that leave no record are
counted at their outputs: every byte event in ``BYTE_EVENTS``, a CNP out of range as a bad
QPN and a CNP for a QP never created as not created. No CNP may overflow or be ignored.

The latency checks state the bound of the unit notes (Event pipeline and context store,
Latency) and run in their own task, ``evpipe_latency``, while ``evpipe_order`` proves every
other check of the pipeline (order, duplicates, extra records, responses and counts). The
harness keeps one more queue per input with an entry for every accepted event, in the order
of the unit's input FIFO, each with its count of counted cycles. At the proof size the bounds
are 24 counted cycles for a CNP, 6 for a config event, 14 for a byte event and 22 for a timer
event (2,054 once the CNP FIFO held 4 entries during its wait), and every issued event must
be written back 8 cycles later with the record, response or count its outcome calls for. The
cycles the bound leaves out are seen only in the issue stage, so this check alone reads four
of its signals: the taken head, ``open_i`` and the two urgent flags. Everything else still
comes from the ports. The counters stop at 63, which the depth of 24 never reaches.

The harness used to require every record within 12 cycles of its event, a figure of its own.
The bounded engine's trace of that check shows why it failed in step 23. Creates and reads
accepted every other cycle are each issued in the next cycle, so 4 are in flight by step 9,
and at the proof size (side queues of 4) issue then closes. A config event of QP 2 accepted
in step 9 finds issue closed in steps 10, 11 and 13 (4 events in flight, or 3 with an entry
in a side queue) and a CNP issued ahead of it in step 12, is issued in step 14 and is
written back in step 22, 13 cycles after acceptance. The design keeps its rules there, and
none of those cycles counts under the unit notes' bound, so the figure was wrong and not the
design.

The outcome of an event is only predictable from the ports under these stimulus rules:

* every class is active (DCQCN, ``rp_en`` = 1), the side-effect receivers are always ready,
  no commit drain is requested and ``now_us`` stands still;
* at most one event is accepted in any two cycles, and events of one QP are at least
  ``RPALU_LAT`` cycles apart. At the proof size the pipeline issues only while fewer than
  ``side_fifo_depth`` (4) events are in flight or waiting in a side queue, which allows at
  most 4 issues in any 9 cycles, so this stream can build a backlog;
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

The pipeline needs 11 cycles after reset to answer the first create, so a CNP, byte or timer
record of a created QP appears only some ten cycles later. The reach tasks
``evpipe_reach_cnp``, ``_cfg``, ``_byte`` and ``_timer`` each require a record of their
kind to match the head of its queue, and ``evpipe_reach_read`` a context read answered with
``OK``, within the order proof's depth of 24 (their steps are in the results).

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

Outside the drain proof the harness stands in for the arbiter with a free allow bit: the
request is shown at the port (``cnp_shown_i``) and sees the builder's ready only while the
bit is high. ``CNP_CLASS`` is free in every cycle. A request must carry the class in force
until its first cycle at the port, and from then on keep its QPN and that class, and stay
presented, until it is accepted.

Transmit arbiter
----------------

Heads, prompt flags, pause bits, the CNP request and both readies are free. The CNP request is held from
its first cycle at the port until taken, as the notification point does. The weights are fixed at 1 to 3 so that the deficit
arithmetic folds into constants. The harness checks, in every cycle:

* a grant's class was not paused in the previous cycle, it has a head, and the grant
  carries that head's QPN and length;
* a CNP request and a grant are never presented together;
* the CNP request is presented exactly when the notification point has one, its class was
  not paused and the builder was ready in the previous cycle, and no grant waited then;
* ``take_o`` is the grant handshake and ``take_tc_o`` its class;
* a waiting grant stays presented while its class has a head and is not paused, and
  otherwise no grant is presented in that cycle;
* a grant is presented when no CNP is, the heads did not change since the previous cycle
  and no class with a head was paused in the two previous cycles, unless the selected class
  has no deficit left and no class of the fill-in set reaches a positive deficit in one
  visit (after a fill-in, or after a prompt take that charged a kept selected class to zero
  or below);
* the prompt class, which the harness finds from its own copy of the prompt flags and the
  fill-in set, the deficits and the class of the last prompt grant, is granted when it has
  a head, and no other grant counts as prompt. A prompt grant that is not held from the
  previous cycle belongs to a class that was prompt with a deficit above its prompt limit,
  -2 x ``weight`` x 4,096;
* a prompt take is followed by the decision of a cycle without a grant, which the harness
  computes on its own from the selection, deficits, heads and pause bits before the take.
  A selected class with a head, unpaused and above zero stays selected and every deficit
  is kept, except that a class without a head loses a positive one. Otherwise the next
  class is the first after the selected one, among those with a head that are not paused,
  that reaches a positive deficit in the fewest rounds (six at most). Classes up to it in
  the visiting order are credited that many rounds and the rest one fewer, a class without
  a head never above zero, and a paused class with a head keeps its deficit. The harness
  then checks the selection, the prompt class's deficit as the decided one less the grant's
  length (compared in the deficit's 23 bits), and every other deficit as decided;
* every deficit lies between -(2 x ``weight`` x 4,096 + 16,382) and one credit of its
  class (-24,574, -32,766 and -40,958 for weights 1 to 3), the registered limit bit
  agrees with the deficit, and a class without a head keeps no positive deficit unless it
  is the parked selected class.

The unbounded proof (``txarb_prove``) is a k-induction in the SMT engine with k = 4. Its
induction step starts from any four cycles in which every check held, which includes
states that reset never reaches, for example a one-hot selection that disagrees with
``sel_q``. The harness therefore also asserts the invariants below, and they are proved
together with the rules:

.. list-table::
   :header-rows: 1

   * - assertion
     - invariant
   * - ``copy_pause``, ``copy_builder_ready``, ``copy_grant_wait``, ``copy_prompt``,
       ``copy_prompt_wait``
     - the harness's registered pause bits, builder ready, waiting grant, prompt flags,
       waiting prompt grant and class of the last prompt grant equal the arbiter's own
   * - ``copy_fill_set``
     - the previous cycle's heads of unpaused classes equal the arbiter's fill-in set
   * - ``selection_onehot``
     - ``sel_onehot_q`` is the one-hot form of ``sel_q``
   * - unnamed, one per class
     - the registered weight and its multiples (3, 5 and the negated weight) hold the
       fixed weight
   * - ``held_prompt_limit``
     - a waiting prompt grant is also a waiting grant, and its class keeps its limit bit
   * - ``held_grant_class``
     - any other waiting grant belongs to the selected class, whose deficit is above zero

The checks are sampled at the clock edge, so the solver sees each one a step after the
state it reads, and they start in the second cycle after reset. With k = 2 the induction
step failed on the limit bits and the deficit ranges, read in a cycle whose checks it never
assumed, and k = 4 passes. The invariants name the arbiter's registers, so they have to follow any change to
them.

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

The cover task runs four steps deeper than the others. Two events taken in one microsecond
(``cover_same_microsecond``) need a microsecond more there, because the wheel's output
register presents every event one cycle after its bank's FIFO and the first such pair no
longer fits inside one microsecond.

Calendar
--------

The calendar proof runs ``vg_pacer`` and ``vg_txarb`` together and reads only their ports,
so it holds whatever lists and head units the pacer uses inside. From the ports the model
keeps, per QP: whether a create or destroy is in flight, whether the QP is live, its class
and interval, the head length in force and the one before it, and a lower bound
``earliest`` on its departure time. At every take of a QP with length L it sets::

   earliest' = max(earliest, now - allowance) + L x ivl

with the product truncated to the 16-bit fraction, which is the interface specification's
rule with ``earliest`` in place of *d*. Since the pacer's own *d* is never smaller, a QP
whose slot has passed for *d* has passed it for ``earliest`` too.

A head is held in a cycle after the arbiter showed it at the port (``gnt_valid_o``) and did
not take it. Every other presented head is new, so a head that waits unshown is checked
again in every cycle. The harness checks, in every cycle:

.. list-table::
   :header-rows: 1

   * - assertion
     - rule
   * - ``head_owner``
     - a presented head is a QP below ``num_qp`` that is live (or being destroyed), in the
       class it is presented for
   * - ``head_length``
     - a new head shows a non-zero length, which is the latest report's, or the one before
       while the latest was accepted less than six cycles ago
   * - ``head_not_early``
     - a new head of a paced class shows a QP only after ``now`` has passed the end of the
       16 ns slot holding ``earliest``
   * - ``head_held``
     - a head shown at the port and not taken stays presented and unchanged in the next
       cycle, unless its QP is being destroyed
   * - ``grant_allowed``
     - a grant goes to a class not paused in the previous cycle, is that class's head and is
       for a live QP of that class
   * - ``done_expected``
     - ``qp_done_o`` only answers a create or destroy in flight, so each completes once
   * - ``done_in_time``
     - a create or destroy completes within 32 cycles
   * - ``due_in_time``
     - a due QP (live, with a settled non-zero length, and past the slot of ``earliest``
       in a paced class) is presented within 40 cycles in which its class head moves
       and no destroy runs

A QP placed in the calendar can therefore only leave it through its class head, never
early and within the bound. A second copy of a QP would be presented again before the slot
of its new ``earliest`` has passed, which ``head_not_early`` refuses, so the proof also
finds a duplicate unless the QP's gap ``L x ivl`` is shorter than the time to the end of
its slot. A QP that became empty (a settled zero length) or was destroyed is never
presented again until it is backlogged or created again, which is the requirement that no
grant goes to an ineligible QP.

The two bounds are our own figures at the proof size. The interface specification gives a
destroy 96 cycles from its trace record, which the 32 cycles at the pacer's ports stay
well inside, and gives no bound in cycles for a due QP. The due bound counts only cycles in which the QP's class head is
empty or taken, because an arbiter that holds a class back (pause, another class's turn, a
waiting grant) holds the QP back too, and stops while a destroy runs, because the destroy
sequencer stops the walk, the pops and the returns. The longest waits seen in simulation
are given with the results.

The stimulus rules are:

* the timebase advances 3 ns per cycle from any start below 3,072 ns, which is 12 laps of
  the calendar at the proof size, with a zero fraction;
* every class is paced at its QPs' own intervals (DCQCN mode) except class 6, which is
  unlimited. Class 5 has an allowance of 32 ns and the others none;
* ``ivl_i`` carries only creates and destroys, one at a time as the command register issues
  them: the next waits for ``qp_done_o``. A create is for a QP that is not live, at 1, 2 or
  4 ns per byte; a destroy is for a live QP;
* reports have any QPN below 8, any class, a length below 64 and no correction. A report for
  a QP whose create or destroy is in flight is not sent, nor in the cycle of its create or
  destroy, and reports of one QP are at least six cycles apart, so at most one report of a
  QP is unsettled at a time. A report is held until it is accepted;
* pause bits and ``gnt_ready_i`` are free, and no CNP request is made.

The harness builds reports and commands from narrow inputs and ties off the fields these
rules fix (the correction, the interval mantissa, the generation and the upper timebase
bits), rather than assuming them. Synthesis for the solver then folds the correction and
interval logic they feed before the engine starts.

The proof also starts every register and RAM word at zero before the reset cycle
(``setundef -zero -init`` in the proof script), and the timebase start comes from an input
instead. Without that the solver has to show, in every step, that none of the pacer's RAM
words and unreset data registers left over from power-up can reach a port. A run to depth
24 that way needed about 300 s for step 17 alone, finished step 18 after 1,136 s of engine
time and was stopped in step 19 (with a load average near 100 on the shared machine). The
proof therefore holds for a pacer whose tables power up cleared. A start from unknown
contents is covered only by the reset check of the synthesized top (``make pnr-reset``),
which shows every control output known after reset, and not by these rules.

The first grant takes 20 cycles from reset. A directed simulation of the same pair with
the proof's configuration shows the steps: a create of QP 0 in step 1 completes in step 3,
its first report is accepted in step 4, the head of class 5 is presented in step 19 and
taken in step 20. Class 5 is as fast as the unlimited class 6 because its 32 ns allowance
puts the activated QP in a slot that has already passed, so it skips the calendar's slot
lists. In class 0 the QP goes through a slot, and with timebase starts from 990 to
1,020 ns in steps of 5 ns it was taken in step 20, 27, 28 or 29, depending on where the
report falls in its slot. ``calendar_rules`` runs to depth 21, which checks every rule of
the table up to the first heads presented in cycle 19 but no grant. ``calendar_grants`` is
the same proof to depth 24, which also checks the first grants of every class and the
re-grants that follow in the same head. It fails ``head_length`` in step 21 and is listed
as a known issue (Results). The two bounds (32 and 40 cycles) cannot be exceeded within 24
cycles, so they are checked in simulation only.

Each reach task narrows the stimulus further, to creates and reports of QPs 0 and 1 that are
never destroyed, in class 5 (class 6 for the unlimited grant, any class for the due wait),
with ``gnt_ready_i`` high and no pause except for the paused head. A trace under these
rules is also a trace under the proof's rules, so a goal met here is reachable in
``calendar_rules``, and the solver has far fewer choices to try.

Induction
---------

None of the unbounded proofs of the event pipeline, the notification point, the wheel or the
calendar is decided, so each is listed as undecided in the script, is not counted, and stands
on its bounded proof at the depth given in the results. The arbiter's unbounded proof
passes by k-induction with the invariants given under Transmit arbiter. For the other units
we ran k-induction in the SMT engine (k = 16) on the current design:

.. list-table::
   :header-rows: 1

   * - proof
     - outcome
   * - ``twheel_kind``
     - base case passes, the induction step fails on ``time_us`` in 11 s
   * - ``np_spacing_kind``
     - base case passes, the induction step fails on ``request_has_mark`` and
       ``window_kept`` in 27 s
   * - ``evpipe_kind``
     - stopped after 180 s without an answer

The failing induction steps start from states that reset cannot reach, where the harness's
own counters disagree with the unit's (for example its microsecond count against the
timebase's fraction, or its record of marks against the notification point's pending
bits). Invariants that close them would have to name the units' internal state, which the
harnesses avoid so that they survive a restructured unit, and we have not written them.
``np_drain_kind`` and the other units' PDR tasks (``*_prove``) were not run on the current
design. An earlier design version left PDR undecided on the event pipeline, notification
point and wheel after 10 to 40 minutes, having proved ``bad_qpn_no_extra`` and ``no_ignored_cnp``
(event pipeline), ``one_per_two_cycles`` and ``request_fields`` (notification point) and
``arm_stall``, ``time_ns`` and ``time_us`` (wheel) for every depth.

Checkers in simulation
======================

``tb_fv_sva`` (``dv/formal/sim``) runs every checker in the simulator at the proof size with
random stimulus: the arbiter, two notification points and two timing wheels with their
checkers bound, an event pipeline with its context store and datapath with
``vg_evpipe_sva`` bound, and a pacer with its own arbiter checked by ``vg_calendar_sva``. One
notification point and one wheel see an always-ready receiver, so the drain and lateness
bounds are checked there, and the other two see a random ready. The stimulus keeps to each
proof's stimulus rules, and the event pipeline's checker also asserts them, so a stimulus
fault there shows as a failure. The calendar stimulus uses the full 3.003 ns timebase
step with its fraction, any interval mantissa, exponents 22 to 27, lengths up to 200 bytes
and allowances of 16 ns per class number. The test fails if any checker fires or if a unit
saw no traffic, and it prints the longest due wait and create or destroy.

.. code-block:: none

   Test("formal_sva", "unit", top="tb_fv_sva", filelist="dv/formal/sim/fv_sva.f", seed=1,
        plusargs=["+cycles=50000"])

Results
=======

The CI set (``make formal``, 17 proofs) ran in 775 s of wall time with two proofs at a
time, on the shared 8-core machine with a load average near 28. In that run the latency
checks were still part of ``evpipe_order``, which failed on them in step 23 after 397 s;
they were then moved to ``evpipe_latency`` and ``evpipe_order`` was run again alone
(pass, 391 s). The longest single proof bounds the wall time with more proofs in parallel.
Depth is in cycles from reset, and a reach step is the first cycle in which the goal can be
met.

.. list-table::
   :header-rows: 1

   * - proof
     - kind
     - engine
     - depth
     - result
     - time
   * - ``evpipe_order``
     - bounded
     - ABC bmc3
     - 24
     - pass
     - 391 s
   * - ``evpipe_latency``
     - bounded
     - ABC bmc3
     - 24
     - pass
     - 629 s
   * - ``evpipe_datapath``
     - bounded
     - ABC bmc3
     - 14
     - pass
     - 42 s
   * - ``evpipe_reach_cfg``
     - reach
     - ABC bmc3
     - 24
     - reached in step 11
     - 10 s
   * - ``evpipe_reach_read``
     - reach
     - ABC bmc3
     - 24
     - reached in step 14
     - 10 s
   * - ``evpipe_reach_cnp``
     - reach
     - ABC bmc3
     - 24
     - reached in step 21
     - 15 s
   * - ``evpipe_reach_byte``
     - reach
     - ABC bmc3
     - 24
     - reached in step 21
     - 13 s
   * - ``evpipe_reach_timer``
     - reach
     - ABC bmc3
     - 24
     - reached in step 21
     - 13 s
   * - ``np_drain``
     - bounded
     - smtbmc, yices
     - 22
     - pass
     - 194 s
   * - ``np_spacing``
     - bounded
     - smtbmc, yices
     - 19
     - pass
     - 54 s
   * - ``txarb_rules``
     - bounded
     - smtbmc, bitwuzla
     - 20
     - pass
     - 511 s
   * - ``txarb_prove``
     - unbounded
     - smtbmc, bitwuzla
     - every depth (k-induction, k = 4)
     - pass
     - 32 s
   * - ``txarb_cover``
     - cover
     - smtbmc, bitwuzla
     - 12
     - every cover by step 5
     - 28 s
   * - ``twheel_events``
     - bounded
     - smtbmc, yices
     - 22
     - pass
     - 44 s
   * - ``twheel_timely``
     - bounded
     - smtbmc, yices
     - 22
     - pass
     - 24 s
   * - ``twheel_cover``
     - cover
     - smtbmc, yices
     - 26
     - every cover by step 25
     - 7 s
   * - ``calendar_rules``
     - bounded
     - ABC bmc3
     - 21
     - pass, steps 0 to 20 of the run below
     - not run alone
   * - ``calendar_grants``
     - known
     - ABC bmc3
     - 24
     - ``head_length`` fails in step 21
     - 1,660 s (not in CI)
   * - ``calendar_reach_take``
     - reach
     - ABC bmc3
     - 24
     - reached in step 21
     - 1,188 s
   * - ``calendar_reach_wait``
     - reach
     - ABC bmc3
     - 24
     - reached in step 12
     - 995 s
   * - ``calendar_reach_unlimited``, ``_regrant``, ``_pause``
     - extra
     - ABC bmc3
     - 24
     - not run on the current harness
     - not in CI
   * - ``evpipe_cover``
     - extra
     - smtbmc, bitwuzla
     - 24
     - not run on the current design
     - not in CI
   * - ``np_cover``
     - known
     - smtbmc, yices
     - 26
     - not run on the current design
     - not in CI
   * - ``evpipe_prove``, ``np_*_prove``, ``twheel_prove``, ``calendar_prove``
     - undecided
     - ABC pdr
     - none
     - not run on the current design (see Induction)
     - not in CI
   * - ``twheel_kind``, ``np_spacing_kind``, ``evpipe_kind``
     - undecided
     - smtbmc, yices
     - k = 16
     - induction step fails, or stopped (see Induction)
     - not in CI

After a later change to the pipeline's issue rules (a bounded wait of byte events) and to
the pacer's class unit, ``evpipe_order`` (328 s) and ``calendar_rules`` (276 s) were run
again and passed, and ``formal_sva`` passed with the same counts. The other proofs in the
table were not run again on that version.

After the arbiter gained prompt grants and kept debts, ``txarb_rules`` (198 s),
``txarb_cover`` and ``calendar_rules`` (611 s, depth 21) were run again and passed, and so
did ``formal_sva``. ``txarb_prove`` was stopped by its 1,800 s time-out. PDR had proved every
named assertion by then (the CNP and handshake rules, the held and withdrawn grants, the
prompt grant rules and both idle-cycle checks) and 32 of the unnamed per-class checks in the
loops, while eight per-class checks were still open in frame 5. The task is therefore
undecided, and ``txarb_rules`` stands for it in CI.

With the prompt limit at two quanta and 23-bit deficits, ``txarb_rules`` (129 s),
``txarb_cover`` (13 s, every cover by step 5), ``calendar_rules`` (506 s, depth 21) and
``formal_sva`` passed. ``txarb_prove`` is still undecided. The eight open checks are the
charge of a prompt take, one per class. Comparing the charge in the deficit's own width,
and recording the take from the port instead of the modelled prompt class, left them open
all the same. After about 1,000 s PDR had proved the other 48 checks and kept timing out
on these eight in frame 5. We have not yet found the invariant they need.

After a prompt take was changed to make the decision of a cycle without a grant, the
harness and the bound checker were restated for it. ``txarb_rules`` passed to depth 20
in 358 s (with ``txarb_prove`` beside it), ``txarb_cover`` reached every cover by step 5 in 19 s, and ``formal_sva``
passed in both simulators. To show that the new checks can fail, the RTL from before the
change was run against them in a copy. ``txarb_rules`` then failed ``prompt_decision`` and a
prompt charge check in step 4, and ``formal_sva`` failed the decision, charge and credit
checks of every class. A copy that charged the prompt class from its deficit before the
decision failed only the charge checks, in the bound checker and in the RTL's own
assertions. ``txarb_prove`` was stopped by its 1,500 s time-out
and stays undecided. PDR had proved ``prompt_decision``, the other named assertions except
``no_idle_cycle``, every limit flag and headless check, and the credits of six classes
after a prompt take. Still open were ``no_idle_cycle``, the eight prompt charge checks,
the credits after a prompt take of classes 1 and 4, and the deficit range of classes 2
and 4. A second run with helper assertions (fixed weights, the one-hot selection and the
prompt registers matching the harness's copies) had proved fewer of the other checks
after 17 minutes than the first run at the same point, so those assertions were not kept.

With the prompt limit bit registered from the registered deficit and the prompt charge
taken off every round's credit, ``txarb_prove`` on PDR was run alone and stopped by its
1,800 s time-out, with a load average of 40 to 78 on the machine. PDR had proved 38 of the
64 checks. Still open were the deficit range, the prompt charge and the credits after a
prompt take of all eight classes, ``prompt_decision`` and ``no_idle_cycle``. Each of these
compares a deficit or the selection with the harness's model of the cycle before, and it
only holds where the harness's port history agrees with the arbiter's registers, which PDR
had not found on its own. We added the invariants listed under Transmit arbiter and moved
the task to k-induction in the SMT engine (bitwuzla, k = 4). It passed in 32 s, base case
and induction step, with all 81 assertions. Without the invariants the induction step fails
on ``grant_is_head``. To show that the task can fail, it was run on a copy of the RTL that
charges a prompt take one byte more. The base case passed, because the earliest failure is
in step 4, and the induction step failed on that class's charge check, so the task
ends undecided and counts as a failure. The bounded task on the same copy failed the charge
check in step 4. On the unchanged RTL with the invariants added, ``txarb_rules`` passed to
depth 20 in 511 s, ``txarb_cover`` reached every cover by step 5 in 28 s and ``formal_sva``
passed (32,716 arbiter grants). ``txarb_prove`` is now in the CI set, which has 19 proofs,
and ``make formal`` as a whole was not run again.

``evpipe_latency`` with the bound of the unit notes was then run alone on the same RTL
(``dv/formal/run_formal.py evpipe_latency``) and passed to depth 24 in 629 s, with the
machine otherwise lightly loaded. An earlier form of the harness, with 12-bit counters and
the order checks in the same task, also passed to depth 24 in 937 s while unit tests ran
beside it. To show that the checks can fail, the task was run with the config bound set to
1, which failed ``cfg_issued_in_time`` in step 14, and with the write-back offset set to 7,
which failed ``byte_committed`` in step 10. The task is now in the CI set, which has 18
proofs. Only this task was run after
the change, and ``make formal`` as a whole was not run again.

Once the latency checks had joined ``evpipe_datapath``, the SMT engine (yices) took 1,359 s
on it in CI, most of it on the issue bounds. It now runs on ABC bmc3 at the same depth of 14
and with the same checks, and passed in 42 s. With the write-back offset set to 7 it fails
``byte_committed`` in step 10, as the latency task does.

The calendar rows come from runs of the calendar proofs alone on the current harness
(``dv/formal/run_formal.py calendar_rules calendar_reach_take``, two at a time, and
``calendar_reach_wait`` beside them) on the shared machine with a load average of 45 to 90. ``calendar_reach_take`` took 1,188 s of
wall time and 506 s of process time, of which the bounded engine took 13 s and synthesis
for the solver the rest, and ``calendar_reach_wait`` took 995 s of wall time and 506 s of
process time. The goal of ``calendar_reach_take`` is a take of class 5 in cycle 20, which the bounded
engine counts in step 21 because the assertion samples the cycle before the clock edge.
An earlier run with reports of one QP four cycles apart failed ``head_length`` in step 20.
Reports of QP 0 with lengths 13, 31, 15 and 15 were accepted in steps 4, 10, 14 and 18, and
class 0 presented QP 0 with 31 in step 19. The interface specification allows that,
because the report of 15 in step 14 was only five cycles old, but the model had already
dropped 31 for the report of step 18. The stimulus rule now keeps reports of one QP six
cycles apart, in the proof and in ``formal_sva``.

With that rule the run to depth 24 (now ``calendar_grants``) passed steps 0 to 20 after
207 s of engine time and failed ``head_length`` in step 21, 464 s into the engine and
1,660 s after it started. QP 0 is created in class 1, its report with length 10 is
accepted in cycle 4 and a report with length 11 in cycle 14, in the cycle after a create of
QP 2 was sent. Class 1 first presents QP 0 in cycle 20, six cycles after the second report,
with length 10. The interface specification (Backlog reports) applies a new head length
from six cycles after the report is accepted, so the head should show 11. This looks like
the README's known issue of the new head length, with the create ahead of the report in
the pacer's input queue adding a cycle, and it is not traced in the RTL yet. Because of it
``calendar_rules`` stays at depth 21, which passes, and the grant checks at depth 24 are a
known issue.

In the unbounded arbiter proof ``take_is_transfer`` is folded away before the engine runs,
because ``take_o`` is built as the grant handshake itself.

``formal_sva`` passed with seed 1 over 50,000 cycles: 29,304 arbiter grants, 7,815 event
pipeline records, 12,229 calendar grants with 214 destroys, a longest due wait of 19 cycles
and a longest create or destroy of 21 cycles, and no event waited more than one counted
cycle at issue. That run has the calendar reports of one QP six cycles apart, and an earlier
run with four cycles gave 29,545 arbiter grants, 7,938 calendar grants with 199 destroys, a
due wait of 18 cycles and a create or destroy of 26 cycles. Longer runs of the same testbench (200,000 cycles) passed with seeds 2 to 5
on an earlier merge of the design, with due waits up to 27 cycles and creates or destroys up
to 28 cycles. With seed 6 the event pipeline's checker fired twice on the harness's old
12-cycle latency. With the bound of the unit notes, the same seed over 200,000 cycles passes
with 31,644 records, due waits up to 27 cycles, creates or destroys up to 29 cycles, and
longest waits at issue of 1 counted cycle for a CNP, 2 for a config event and 3 for byte and
timer events.

Limits
======

The depths are short next to the block's own time scales. In the event pipeline
``evpipe_order`` checks order, duplication and extra records at every cycle of its depth,
and ``evpipe_latency`` checks that no event is lost within it. An event cannot wait more
than 23 cycles within a depth of 24, so the CNP bound at the proof size (24) and the timer
bound with the CNP FIFO half full (2,054) cannot fail in the proof. The random stimulus of
``formal_sva`` is light and does not approach any of the bounds either (results below). The
run with the real datapath at depth 14 sees only the creates.

The calendar is the largest harness. Its first grant comes 20 cycles after reset, so only
``calendar_grants`` (depth 24, a known issue) checks the grant rules on the first grants and
re-grants of each class, and ``calendar_rules`` (depth 21) stops at the first heads. Neither
reaches a QP placed in a later lap of
the calendar, a cascade from the coarse level, a destroy of a backlogged QP or a flush of a
presented head, and the two bounds cannot be exceeded within it. Those cases, and
departures placed beyond the fine ring (128 ns at the proof size), are checked in
simulation only, by ``vg_calendar_sva`` in ``formal_sva``. The proof starts from cleared
tables (Calendar above).

The wheel sees about 5 us of time, so only deadlines 1 to 4 us ahead can fire inside the
proof, and nodes placed on level 1 are only checked for not firing early. The timebase is
never loaded, so the wrap of the deadlines (2^18 us) is not covered.

The stimulus rules leave out destroys and context writes in the event pipeline, commit
drains, classes that are not active, side-effect receivers that are not ready, re-arms of a
node close to its deadline, rate and static interval updates in the calendar, and
corrections in backlog reports.
