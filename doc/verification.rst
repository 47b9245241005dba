============
Verification
============

Reference model
===============

The block has one transaction-level reference model, the Python package ``vgmodel`` in
``dv/model``. We wrote it from the interface specification alone, without reading the RTL,
and it uses only the standard library. Every expected value in the unit and top-level tests
comes from it or from an independent computation in the testbench. A test that needs it
puts ``dv/model`` on ``sys.path`` and imports ``vgmodel``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``fields``
     - packed layouts of ``vg_class_param_t``, ``vg_rp_ctx_t``, ``vg_rp_op_t``,
       ``vg_trace_t``, the reaction datapath's input and output and the rate and interval
       updates, most significant field first as in ``vg_pkg``
   * - ``rp``
     - class parameters with their reset values and commit range check, the context, the
       update rules with their rounding, deadlines modulo 2^18 us, create, destroy,
       context read and write, the event-level ``ReactionPoint``, the byte counter with its
       restart on every CNP and create, and the same rules in float64 without rounding
   * - ``trace``
     - decoding of event-trace records and ``TraceChecker``, which replays them
   * - ``pacing``
     - the exact interval ``256,000 / rate``, the nearest representable interval, the
       pacer's next-departure rule, ``DepartureBound`` (the lowest departure a QP can have
       with its corrections in flight), the window rate over windows on a grid of starts or
       over every placement of the window, deficit round robin with prompt grants and kept
       debts, its service bound and byte share error, and the timebase
   * - ``notify``
     - the notification point (N window, pending mark, queue-full drop), the check that no
       QP gets two requests within N, and the CNP rate cap

Rates are integers in LSB of 31.25 kb/s with their 8-bit fractions in separate fields
(``rc``, ``rc_frac``, ``rt``, ``rt_frac``), and alpha is an integer with 1.0 = 2^24, exactly
as in the context. The rules join each rate and its fraction into one value in units of
2^-8 LSB, apply the specified rounding there and split the result again. For example, a CNP
with alpha = 1.0 at Rc = 3 LSB leaves ``rc`` = 1 and ``rc_frac`` = 128. ``rate_changed``
follows the integer part only, as the pacer does. The float64 rules keep rates in LSB and
alpha as a fraction, and are meant to be run along the same event sequence as the
fixed-point rules.

Replaying the event trace
-------------------------

A top-level test records ``trace_o`` and feeds each record to ``TraceChecker.check``, which
returns a list of problems (empty when the record matches). The event kind is read from the
record. Config records are told apart by ``created``: a create when it rises, a destroy when
it falls, and otherwise a context read or write, whose written fields are taken from the
record. For a timer record the model decides which deadlines had passed at the record's
``now_us`` and checks the op flags against that. The context holds deadlines modulo
2^18 us, and the checker also keeps every armed deadline in whole microseconds of
``now_us`` and decides from those. Within 131,072 us of a deadline the two agree, which
covers the lateness bound of the interface specification. Beyond it the compare would see
the deadline as still ahead while the checker would expect the decay and the increase, and
no test comes near that. Every context field is compared after
every record, and the checker also runs the float64 rules so that a test can read the worst
Rc error afterwards (``worst_excess`` is the error as a fraction of 0.1% + 1 LSB).

.. code-block:: python

   checker = TraceChecker(params)          # params: 8 ClassParam, as committed
   for rec in read_trace(path):
       problems += checker.check(rec)

By default the checker also compares the deadline of a timer that is not armed, which the
model keeps as it was. ``TraceChecker(params, strict_deadlines=False)`` skips it, because
the specification fixes it only for create and destroy.

A test that changes parameters under traffic can call ``expect(rec, params)`` with each
candidate set to find which one a record used, and then ``check(rec, that_set)``.

``parse_trace_line`` takes one record per line as hexadecimal numbers in any of these
forms: the whole 196-bit record; ``op``, ``cfg``, ``qpn``, ``now_us`` and the packed
context; the same four and then the 16 context fields; or the four op flags separately in
place of ``op``. A ``#`` starts a comment, and leading columns such as a cycle count can be
skipped with ``skip``.

Where the model decides
-----------------------

Where the specification leaves a point open, the model takes the reading below. Each one
is a question to settle in the specification, and the tests change with the answer.

* A timer that is disarmed keeps its deadline in the model, as create and destroy do in
  the specification. The design writes a new deadline when a timer event disarms K (alpha
  reached zero) or T (Rc reached the maximum). The top-level replay therefore compares a
  disarmed deadline only in config records, and prints how many event records differ.
* A paused class is passed over by the round robin and keeps its deficit.
* Pacer departures are exact fractions. The hardware keeps 16 fraction bits, so checks
  on departures allow for that rounding.

The model's own test, ``model_selftest``, runs hand-worked cases of every rule (for
example a CNP at 400 Gb/s with alpha = 1.0 gives Rc = 6,400,000 and leaves alpha at 2^24,
and R = 769 with alpha = 1.0 gives a cut of 384.5, rounded up to 385), ties of the cut and
the average, carries between fraction and integer part, deadlines across the 2^18 us wrap
and up to 51.2 ms late,
a replay of 3,000 random events through ``TraceChecker`` with each kind of corrupted field
caught, and the helpers. It needs no simulator.

Unit testbenches
================

Reaction datapath
-----------------

``tb_rpalu`` drives ``vg_rpalu`` with one input per cycle and expects each result exactly
``RPALU_LAT`` cycles later, taking the latency from ``vg_pkg``. The model writes the inputs
and expected outputs into the test's folder (``rpalu_vec.txt``) and the testbench compares
every output field and ``out_valid_o`` in every cycle. It also writes what it saw to
``rpalu_out.txt``.

``rpalu_exact`` has 12,280 directed cases and 200,000 random ones. The directed cases
take every rule and option, each clamp, stage saturation, alpha at 0, 1.0 and above,
rates at 0, 1 LSB, ``min_rate`` and 400 Gb/s, ``g_shift`` 0 to 15, fractions at 0, 1, 127,
128, 129, 254 and 255, and a cut that ends in exactly half of 2^-8 LSB for every power of
two of alpha. The random cases cover the full field ranges of the context and the legal
parameter ranges, with every parameter field the datapath does not use set at random, and
a fifth of the random CNPs are made to end in such a tie. Idle cycles with random payload
are mixed into the second half. The generator prints how often each rule branch is taken
(including a change of the fraction alone, a carry into the integer part and ties of the
cut and of the average) and fails if one is never taken.

``rpalu_accuracy`` runs ten flows of 10,000 events each, every flow held near its own
bottleneck: 100, 105, 120, 200 and 500 Mb/s, 1, 5, 50, 200 and 380 Gb/s. A CNP comes with
probability 0.4 while Rc is above the bottleneck, otherwise a decay, timer, combined or
byte event. Each flow has its own gain, F, options and R_AI (3 LSB to 200 Mb/s). The
post-step runs the float64 rules along each flow and compares the integer part ``rc`` of
the design's result after every event with the requirement of 0.1% + 1 LSB. With the
fraction bits dropped, the same flows leave the bound by up to 5.8 times, so the test
can fail.

Reciprocal
----------

``tb_recip`` computes the exact quotient itself in integers: the interval is right when
``|mant x rate x 2^exp - 256,000 x 2^40|`` is at most ``256,000 x 2^25``. It first measures
the latency of each input alone. ``recip_sweep`` then sends every 24-bit rate, one per
cycle, and checks each result's arrival cycle, normalized mantissa, error, and ``op``,
``qpn``, ``tc`` and ``gen``. ``recip_ports`` runs a million cycles of event inputs in
bursts, idle stretches and mixes with static conversions held until taken. It checks that
a static conversion is never taken while the event input is valid, that one waiting on an
idle event input is taken within 16 cycles, and that every result arrives in order at its
fixed latency.

Reaction point at the top level
===============================

These tests run on the top-level testbench (see the top-level testbench notes) and are
chosen with ``+test=rp_*``. Each one writes the raw ``vg_trace_t`` of every record with its
cycle to ``rp_trace.txt``, the CNPs and completions seen at the ports to ``rp_stim.txt``,
and the parameter sets with the cycles of each commit to ``rp_setup.txt``. The post-step
``dv/tb/rp_check.py`` replays the records in order through ``TraceChecker`` and compares
every context field, fractions included. A record written between a commit and its
completion may use either set, and the replay takes the first set that matches, never
going back to an older one. The deadline of a timer that a set leaves disarmed is not
compared in that choice, because the specification does not fix it. On top of that it checks:

* every CNP that reached ``rx_i`` for a QP in DCQCN mode gives exactly one CNP record,
* the op flags of each timer record against the deadlines that had passed, and a timer
  record at most 5 us after its oldest passed deadline (4 us to the event pipeline and the
  microsecond the record's ``now_us`` can move on in the pipeline),
* no armed deadline left behind the last record by more than that, so a lost timer fails,
* ``now_us`` never going back, except at a timebase load,
* in the tests that ask for it, no byte record after a CNP record of its QP that comes more
  than 16 cycles after the QP's last completion before the byte record, since the byte
  event was then still waiting when the CNP was applied.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks beyond the replay
   * - ``top_rp_directed``
     - Classes with short timers and small B, without target clamping, without hyper
       increase and with a 1 LSB minimum, and in static mode. A CNP burst, timers and byte
       events after a CNP, the first and second CNP after an increase, hyper increase from
       written stage counters, fractions from a context write, an increase that reaches
       the maximum, a context read, a destroy with timers running and a re-create.
     - ``CNP_IGNORED`` of the static class
   * - ``top_rp_random``
     - 48 QPs in four classes with random parameters (timers 1 to 30 us, B 64 to 16,384),
       CNPs at least 16 cycles apart, completions, and every 4,000 to 12,000 cycles a
       commit of new parameters, a context write with random fractions, a destroy and
       re-create or a context read.
     - no CNP overflow
   * - ``top_rp_accuracy``
     - 1,024 QPs in four classes with 2 and 3 us timers, each held near a bottleneck: 128
       near 100 Mb/s, 256 from 120 Mb/s to 1 Gb/s, the rest up to 400 Gb/s. A CNP comes for
       a QP whose last traced Rc is above its bottleneck, at most once per microsecond.
     - Rc within 0.1% + 1 LSB of float64 after each of 100,000 events
   * - ``top_rp_same_qp``
     - One QP with 1 us timers and B = 64 gets a completion in about one cycle of four and
       a pair of CNPs 16 cycles apart every 2 us and 3 cycles, so the CNPs sweep the
       microsecond in which its timers fire. After every other timer event of the QP one
       more CNP is aimed 2 to 16 cycles ahead of the next, one cycle earlier each time,
       because the 3-cycle steps of the sweep can miss the few cycles in which a CNP lands
       right behind a timer event.
     - events of one QP at least three cycles apart, and CNP, timer and byte records
       following each other at exactly three cycles in every order that can leave a record
   * - ``top_rp_min_rate``
     - CNPs at and just above ``min_rate``, with a fraction below it, at 1 LSB, from 0, and
       in a class whose minimum equals its maximum.
     - Rc never below the class minimum
   * - ``top_rp_param_change``
     - Gain, F and R_AI changed between a CNP and its 100 us timers. K and T cut from
       400 us to 20 and 30 us while the timers run, then a CNP that re-arms earlier and a
       byte event that arms nothing. K and T lengthened from 20 to 500 us while a timer
       runs.
     - old deadlines kept until the next event, the earlier re-arm on time
   * - ``top_rp_timebase_wrap``
     - A load refused while a QP exists. A load 40 us before ``now_us`` crosses a multiple
       of 8,192, then one 60 us before the nanoseconds wrap at 2^48, each followed by 16
       QPs with 10 and 12 us timers, CNPs and completions for 120 us.
     - ``now_us`` of every record against the loaded value, ``TIME_LO`` and ``TIME_HI``
       against the load before and after the wrap
   * - ``top_rp_load``
     - 8,192 QPs at reset parameters, one CNP for each every 56 us (18,648 cycles), spread
       evenly, for six periods.
     - occupancy over periods three to five within 2% of ``2 x num_qp / S``, timer lateness
   * - ``top_rp_storm``
     - 8,192 QPs with K = T = 5 us, which asks for about five timer events per cycle, then
       16,384 CNPs in consecutive cycles, each QP's every 24.6 us. A commit to 400 us timers
       then brings the load below capacity.
     - no CNP dropped or counted as an overflow, no hang, lateness bound from 120 us after
       the commit
   * - ``top_rp_cnp_commit``
     - A CNP in every cycle for 40,000 cycles over 1,024 QPs while commits are written one
       after the other, then 300 CNPs for one QP in consecutive cycles.
     - no drop under the stream, and a commit still waiting when it stops finishes within
       2,000 cycles; then ``RX_CNP_OVERFLOW`` equal to the CNPs without a record,
       ``CNP_OVERFLOW`` set and ``irq_o`` following its enable
   * - ``top_rp_bytes``
     - 8,192 QPs with B = 2,048 cut once per 50 us, completions of 64 to 2,000 bytes in
       92.6% of cycles (308.6 M/s), never within 64 cycles of the QP's own CNP.
     - byte records of every QP against the byte counter model fed with the accepted
       completions and the CNP cycles, ``BYTE_EVENTS`` against the model, cycles with
       ``cpl_ready_o`` low

The QP counts are the full 8,192 wherever the figure depends on them. ``top_rp_cnp_commit``
uses 1,024 QPs, because beyond the 16-cycle spacing the CNP FIFO sees the same stream.

Results
-------

.. list-table::
   :header-rows: 1

   * - test
     - result
     - figure
   * - ``model_selftest``
     - pass
     -
   * - ``rpalu_exact``
     - pass
     - 212,280 results bit exact at a latency of ``RPALU_LAT`` = 3
   * - ``rpalu_accuracy``
     - pass
     - worst Rc error 0.236 of the bound over 100,000 events, none outside
   * - ``recip_sweep``
     - pass
     - worst relative error 1.526e-5 (2^-16.00) over all 2^24 rates, bound 2^-15
   * - ``recip_ports``
     - pass
     - latency 8 cycles from either input
   * - ``top_rp_directed``
     - pass
     - 184 event records bit exact, timers on time
   * - ``top_rp_random``
     - pass
     - 18,470 event records over 10 parameter sets bit exact
   * - ``top_rp_accuracy``
     - pass
     - worst Rc error 0.232 of the bound over 100,251 events, none outside
   * - ``top_rp_same_qp``
     - pass
     - 13,917 same-QP events three cycles apart, none closer, 21 of them a CNP right
       behind a timer event
   * - ``top_rp_min_rate``
     - pass
     - 42 CNPs at the minimum, Rc never below it
   * - ``top_rp_param_change``
     - pass
     - every timer within its microsecond
   * - ``top_rp_timebase_wrap``
     - pass
     - ``now_us`` of 1,431 records as loaded, across both wraps
   * - ``top_rp_load``
     - pass
     - occupancy 0.8786 events per cycle, formula 0.8786, busiest microsecond 0.883,
       timer lateness 0 us over 41,447 timer events
   * - ``top_rp_storm``
     - pass
     - 24,576 CNPs applied, none dropped, timers up to 44 us late under the storm, where
       they wait up to 1,024 cycles at issue once the CNP FIFO is half full
   * - ``top_rp_cnp_commit``
     - pass
     - 4 commits done under the stream (27 cycles each), the fifth waits until the stream
       stops and is done 30 cycles later; 136 of 300 same-QP CNPs counted as overflows
   * - ``top_rp_bytes``
     - pass
     - 16,073 byte events as the model has them from 61,746 completions, ``cpl_ready_o``
       never low

The top-level figures come from a build whose file list adds the pacer's submodules, which
the shared RTL list did not yet name.

The design writes a new deadline when a timer event disarms K or T, while the model keeps
the old one (see `Where the model decides`_). ``top_rp_cnp_commit`` shows that under a CNP
in every cycle the CNP event FIFO never drains, so each commit leaves one more drain in it
and the fifth commit waits for the stream to end. No CNP is lost, as specified.

Each of these runs with ``make test`` or by name, for example
``dv/run_tests.py recip_sweep``.

Gate-level runs
===============

``make pnr`` runs ``top_cnp_port`` on the synthesized netlist of the top at the layout size,
and ``tb_gate_reset`` (in ``dv/gate``) takes a netlist from unknown state through reset and
checks that every handshake and the interrupt stay known. Neither is part of ``make test``.
The Layout document describes both under Gate-level runs, with their results.
