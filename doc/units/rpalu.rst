=================================
Reaction datapath (``vg_rpalu``)
=================================

``vg_rpalu`` applies the DCQCN reaction-point rules of the interface specification (section
"Reaction point") to one event per cycle. The event pipeline hands it the old ``rc``, ``rt``,
``alpha``, stage counters and ``inc_flag`` of a QP together with the class parameter set and the
operation flags, and gets the new values back ``RPALU_LAT`` = 3 cycles later. The unit has no state
of its own apart from the pipeline registers, and only the valid bits are reset.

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
     - ``vg_rpalu_out_t``: new ``rc``, ``rt``, ``alpha``, ``tstage``, ``bstage``, ``inc_flag``,
       and ``rate_changed`` (new ``rc`` differs from the old one)

An event presented in cycle *n* has its result on ``out_o`` in cycle *n* + 3. ``out_o`` comes
straight from flops, so the event pipeline can forward it into the next event of the same QP in
that cycle.

Operations
==========

The flags in ``in_i.op`` select what is applied. A CNP always comes alone (an assertion checks
this). ``alpha_decay`` and ``inc_timer`` may come together for a combined timer event, and we then
apply the decay and the increase in one pass because the increase does not read alpha.

.. list-table::
   :header-rows: 1

   * - flags
     - rc
     - rt
     - alpha
     - tstage, bstage
     - inc_flag
   * - ``cnp``
     - cut, floored at ``min_rate``
     - old ``rc`` if ``tgt_clamp`` or ``inc_flag``, else kept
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
     - four partial products of ``rc`` x ``alpha`` (16 x 16, 16 x 9, 8 x 16, 8 x 9)
     - stage counters, ``hi`` and ``lo``, choice of fast, additive or hyper, ``lo`` - F,
       ``max_rate`` + ``rc`` + 1
     - new alpha, counters and ``inc_flag``, CNP target
   * - 2
     - sum of the partial products, cut = product >> 25
     - (``lo`` - F) x ``r_hai`` (8 x 24), step select, Rc for a target capped at
       ``max_rate``
     -
   * - 3
     - ``rc`` - cut, floor at ``min_rate``
     - new target, average with ``rc``, clamps
     - ``rate_changed``

In cycle 3 the increase needs ``rt`` + step, a comparison with ``max_rate``, the average
``(rt' + rc + 1) >> 1`` and two clamps, which in a row would be four adders deep. We therefore
compute the capped case (``rt'`` = ``max_rate``) a cycle early, and test the uncapped sum against the
doubled bounds (for example ``rt + step + rc + 1 < 2 min_rate``) with adders of their own that run
beside the main sum. Each stage is then at most one multiply or two adders deep. Synthesis at the slow corner
meets 3.0 ns for the unit on its own, and the estimate of a speed build shows about 1.4 ns of
slack.

Values outside the committed ranges
===================================

The commit checks keep ``min_rate`` <= ``max_rate`` and ``f_rounds`` >= 1, and the update rules
keep alpha within 1.0. A context write can still store any 25-bit alpha and any rates, and the
datapath gives the specification's result for every input:

* ``min_rate`` > ``max_rate``: every increase gives ``rc`` = ``max_rate``, as
  ``min(max(x, min_rate), max_rate)`` does.
* alpha above 1.0: the CNP cut stays below ``rc`` because alpha is below 2.0, and the raised alpha is
  capped at 1.0.
* ``f_rounds`` = 0: the first increase is already additive or hyper.
* ``rt`` above ``max_rate`` in fast recovery: ``rt`` is kept as it is, only ``rc`` is clamped.
