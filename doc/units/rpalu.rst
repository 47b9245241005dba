=================================
Reaction datapath (``vg_rpalu``)
=================================

``vg_rpalu`` applies the DCQCN reaction-point rules of the interface specification (section
"Reaction point") to one event per cycle. The event pipeline hands it the old ``rc``, ``rt``,
their fractions, ``alpha``, stage counters and ``inc_flag`` of a QP together with the class
parameter set and the operation flags, and gets the new values back ``RPALU_LAT`` = 3 cycles
later. The unit has no state of its own apart from the pipeline registers, and only the valid
bits are reset.

All rate arithmetic is done on R = ``{rc, rc_frac}`` and T = ``{rt, rt_frac}``, 32-bit values in
units of 2^-8 LSB. The class bounds and increments (``min_rate``, ``max_rate``, ``r_ai``, ``r_hai``)
are whole LSBs, and we append 8 zero bits where they meet R and T. Those bits are constant, so
synthesis drops them from the adders and comparators.

Ports
=====

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - description
   * - ``in_valid_i``
     - in
     - an event enters in this cycle; there is no ready, one event is taken in every cycle
   * - ``in_i``
     - in
     - ``vg_rpalu_in_t``: operation flags, old context fields, class parameters
   * - ``out_valid_o``
     - out
     - result valid, exactly three cycles after ``in_valid_i``
   * - ``out_o``
     - out
     - ``vg_rpalu_out_t``: new ``rc``, ``rt``, ``rc_frac``, ``rt_frac``, ``alpha``, ``tstage``,
       ``bstage``, ``inc_flag``, and ``rate_changed`` (the integer part ``rc`` differs from the
       old one)

An event presented in cycle *n* has its result on ``out_o`` in cycle *n* + 3. ``out_o`` comes
straight from flops, so the event pipeline can forward it into the next event of the same QP in
that cycle.

``rate_changed`` looks at ``rc`` only, because the pacer works on whole LSBs. A cut or an increase
that moves only ``rc_frac`` gives ``rate_changed`` = 0 and no rate update, and the fraction is
still written back with the context.

Operations
==========

The flags in ``in_i.op`` select what is applied. A CNP always comes alone (an assertion checks
this). ``alpha_decay`` and ``inc_timer`` may come together for a combined timer event, and we then
apply the decay and the increase in one pass because the increase does not read alpha.

.. list-table::
   :header-rows: 1

   * - flags
     - R
     - T
     - alpha
     - tstage, bstage
     - inc_flag
   * - ``cnp``
     - cut rounded to nearest, floored at ``min_rate``
     - old R if ``tgt_clamp`` or ``inc_flag``, else kept
     - raised, capped at 1.0
     - 0, 0
     - 0
   * - ``alpha_decay``
     - kept
     - kept
     - decayed, decrement rounded up
     - kept
     - kept
   * - ``inc_timer``
     - increase
     - fast recovery, additive or hyper
     - kept
     - ``tstage`` + 1, saturating
     - 1
   * - ``alpha_decay`` and ``inc_timer``
     - increase
     - as ``inc_timer``
     - decayed
     - ``tstage`` + 1, saturating
     - 1
   * - ``inc_byte``
     - increase
     - as ``inc_timer``
     - kept
     - ``bstage`` + 1, saturating
     - 1
   * - none
     - kept
     - kept
     - kept
     - kept
     - kept

If ``inc_timer`` and ``inc_byte`` were both set, both counters would advance and one increase would
be applied. The event pipeline does not send that combination today.

Pipeline
========

.. list-table::
   :header-rows: 1

   * - cycle
     - CNP path
     - increase path
     - other
   * - 1
     - 14 partial products of R x ``~alpha`` (16 x 4 each)
     - timer and byte cases of the stage counters, each with ``hi``, ``lo``, the choice of
       fast, additive or hyper, and ``lo`` - F; ``max_rate`` x 2^8 + R + 1; 3 x ``r_hai``
     - alpha shifted by ``g_shift``, 1.0 shifted, the bits shifted out; counters,
       ``inc_flag`` and CNP target
   * - 2
     - sum of the partial products, R and 2^24 - 1, giving the cut R
     - two partial products of (``lo`` - F) x ``r_hai`` (4 x 24 each, one add of two
       multiples picked by two-bit digits), R for a target capped at ``max_rate``, and every
       operand of the stage 3 sums except the step
     - raised and decayed alpha, capped at 1.0
   * - 3
     - floor at ``min_rate``
     - new target, average with R, clamps, each one add of the step onto an operand from
       stage 2
     - ``rate_changed``

The cut rate comes straight out of the stage 2 sum. ``R - ((R x alpha + 2^24) >> 25)`` is
equal to ``(R x (2^25 - alpha) + 2^24 - 1) >> 25`` for every R and alpha, and ``2^25 - alpha``
is ``~alpha + 1`` in 25 bits, so we multiply R by the inverted alpha and add R and the
rounding term into the same sum. No subtract follows the product, and the half rounds the cut
up as before.

The operation flags come late from the event pipeline, where the rate-timer decision for a
same-QP event three cycles behind depends on the previous result. Stage 1 therefore works
out both a timer and a byte increase from the old counters and lets the flags pick one, and
alpha is chosen in stage 2 from flags that are already registered. Every product is split so
that no stage holds more than a short multiply, and ``rate_changed`` compares each candidate
rate with the old ``rc`` beside the selects instead of after them. Each 4 x 24 product of the
hyper step takes its four bits as two digits, and each digit picks 0, 1, 2 or 3 times
``r_hai``, so a single 28-bit add follows the selects. Written as a plain multiply, it came
out of synthesis of the full top as one ripple chain and missed by 13.3 ps.

``make synth SYNTH_TOPS=vg_rpalu`` at the ASAP7 slow corner gives the unit on its own
+141.8 ps of setup slack with 900 ps of the period given to the far side of every port,
+541.4 ps between registers, and +115.6 ps by the estimate after layout. The worst path is
the ``max_rate`` x 2^8 + R + 1 add of stage 1, from the ``in_i`` port. Inside the full top
(``make synth SYNTH_TOPS=vg_top``) the unit has +194.4 ps.

Fractions
=========

The fraction keeps the half LSBs that whole-LSB rounding would throw away. For example, a CNP at
``rc`` = 6,400 (200 Mb/s), ``rc_frac`` = 0 and alpha = 1/256 cuts R by 3,200 units of 2^-8 LSB,
which is 12.5 LSB. The result is ``rc`` = 6,387 and ``rc_frac`` = 128. A rule on whole LSBs would
have to round the 12.5 one way or the other, and after many cut and recovery rounds those half
LSBs add up.

A cut is a tie when ``R x alpha`` mod 2^25 is 2^24, and the tie rounds the cut up.
The average ``(T' + R + 1) >> 1`` rounds a half up in the same way.

Values outside the committed ranges
===================================

The commit checks keep ``min_rate`` <= ``max_rate`` and ``f_rounds`` >= 1, and the update rules
keep alpha within 1.0. A context write can still store any 25-bit alpha and any rates, and the
datapath gives the specification's result for every input:

* ``min_rate`` > ``max_rate``: every increase gives R = ``max_rate`` x 2^8, as
  ``min(max(x, min_rate), max_rate)`` does.
* alpha above 1.0: the rounded CNP cut is at most R because alpha is below 2.0, so R - cut never
  wraps, and the raised alpha is capped at 1.0.
* ``f_rounds`` = 0: the first increase is already additive or hyper.
* ``rt`` above ``max_rate`` in fast recovery: T is kept as it is, only R is clamped.
* ``rc_frac`` and ``rt_frac`` can hold any value a context write gives, and they take part in the
  rules like any other bits of R and T.
