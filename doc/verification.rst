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
       update rules with their rounding, deadlines modulo 8,192 us, create, destroy,
       context read and write, the event-level ``ReactionPoint``, the byte counter with its
       epoch rule, and the same rules in float64 without rounding
   * - ``trace``
     - decoding of event-trace records and ``TraceChecker``, which replays them
   * - ``pacing``
     - the exact interval ``256,000 / rate``, the nearest representable interval, the
       pacer's next-departure rule, the window rate, deficit round robin and the timebase
   * - ``notify``
     - the notification point (N window, pending mark, queue-full drop), the check that no
       QP gets two requests within N, and the CNP rate cap

Rates are integers in LSB of 31.25 kb/s and alpha is an integer with 1.0 = 2^24, exactly as
in the context. The float64 rules keep rates in LSB and alpha as a fraction, and are meant
to be run along the same event sequence as the fixed-point rules.

Replaying the event trace
-------------------------

A top-level test records ``trace_o`` and feeds each record to ``TraceChecker.check``, which
returns a list of problems (empty when the record matches). The event kind is read from the
record. Config records are told apart by ``created``: a create when it rises, a destroy when
it falls, and otherwise a context read or write, whose written fields are taken from the
record. For a timer record the model decides which deadlines had passed at the record's
``now_us`` and checks the op flags against that. Every context field is compared after
every record, and the checker also runs the float64 rules so that a test can read the worst
Rc error afterwards (``worst_excess`` is the error as a fraction of 0.1% + 1 LSB).

.. code-block:: python

   checker = TraceChecker(params)          # params: 8 ClassParam, as committed
   for rec in read_trace(path):
       problems += checker.check(rec)

The specification leaves a disarmed timer's deadline as it was, and the checker compares
it. ``TraceChecker(params, strict_deadlines=False)`` skips the deadline of a timer that is
not armed, for a design that clears it.

A test that changes parameters under traffic can call ``expect(rec, params)`` with each
candidate set to find which one a record used, and then ``check(rec, that_set)``.

``parse_trace_line`` takes one record per line as hexadecimal numbers in any of these
forms: the whole 180-bit record; ``op``, ``cfg``, ``qpn``, ``now_us`` and the packed
context; the same four and then the 14 context fields; or the four op flags separately in
place of ``op``. A ``#`` starts a comment, and leading columns such as a cycle count can be
skipped with ``skip``.

Where the model decides
-----------------------

Where the specification leaves a point open, the model takes the reading below. Each one
is a question to settle in the specification, and the tests change with the answer.

* A timer event that finds no passed deadline gives a trace record with no op flags and
  an unchanged context. A timer or byte event of a class that is not in DCQCN mode gives a
  record with no op flags and both timers disarmed.
* A context read gives a config record with the context unchanged.
* ``CE_MARKED`` counts every marked packet with the QPN in range, created or not.
* A completion that takes the byte count past B sends one byte event and keeps
  ``count - B``, even when that is still B or more.
* A paused class is passed over by the round robin and keeps its deficit.
* A last-CNP time is compared with the full time since the stamp, which is what the
  background scrub guarantees across the 2^30 ns wrap. The CNP rate cap starts full.
* Pacer departures are exact fractions. The hardware keeps 16 fraction bits, so checks
  on departures allow for that rounding.

The model's own test, ``model_selftest``, runs hand-worked cases of every rule (for
example a CNP at 400 Gb/s with alpha = 1.0 gives Rc = 6,400,000 and leaves alpha at 2^24),
deadlines across the 8,192 us wrap, a replay of 3,000 random events through
``TraceChecker`` with each kind of corrupted field caught, and the helpers. It needs no
simulator.

Unit testbenches
================

Reaction datapath
-----------------

``tb_rpalu`` drives ``vg_rpalu`` with one input per cycle and expects each result exactly
``RPALU_LAT`` cycles later, taking the latency from ``vg_pkg``. The model writes the inputs
and expected outputs into the test's folder (``rpalu_vec.txt``) and the testbench compares
every output field and ``out_valid_o`` in every cycle. It also writes what it saw to
``rpalu_out.txt``.

``rpalu_exact`` has about 7,000 directed cases and 200,000 random ones. The directed cases
take every rule and option, each clamp, stage saturation, alpha at 0, 1.0 and above,
rates at 0, 1 LSB, ``min_rate`` and 400 Gb/s, and ``g_shift`` 0 to 15. The random cases
cover the full field ranges of the context and the legal parameter ranges, with every
parameter field the datapath does not use set at random. Idle cycles with random payload
are mixed into the second half. The generator prints how often each rule branch is taken
and fails if one is never taken.

``rpalu_accuracy`` runs eight flows of 12,500 events each, every flow held near its own
bottleneck from 120 Mb/s to 380 Gb/s. Its post-step runs the float64 rules along each flow
and compares the design's Rc after every event with the requirement of 0.1% + 1 LSB.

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
     - 206,940 results bit exact at a latency of ``RPALU_LAT`` = 3
   * - ``rpalu_accuracy``
     - known issue
     - worst Rc error 3.76 times the bound, 9,690 of 100,000 events outside, all in the
       flow at 120 Mb/s
   * - ``recip_sweep``
     - pass
     - worst relative error 1.526e-5 (2^-16.00) over all 2^24 rates, bound 2^-15
   * - ``recip_ports``
     - pass
     - latency 8 cycles from either input

The accuracy test fails with a bit-exact datapath, so the cause lies in the rules. Only the
flow held near 120 Mb/s leaves the bound, and the others stay below 0.6 of it. The cut
rounds Rc up and the increase rounds the average up, and Rt copies Rc at the next CNP, so a
flow that is cut and recovers again and again gains about half an LSB on the float64 result
in every round until a clamp resets both. At 120 Mb/s the bound is under 5 LSB. Rounding
the cut to nearest and the average half to even removes the drift but not the random walk
of the rounding. Over four seeds of the same flows the worst error is then 0.6 to 1.3 times
the bound.

Each of these runs with ``make test`` or by name, for example
``dv/run_tests.py recip_sweep``.
