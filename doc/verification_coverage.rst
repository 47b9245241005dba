========
Coverage
========

``make coverage`` runs every simulated test of the suite in the simulator that counts
coverage, each build with line and user coverage turned on and with the cover modules of
``dv/cover`` bound into whichever units it contains. Each test leaves ``coverage.dat`` in its
folder under ``build/coverage/tests``. The script ``dv/coverage.py`` then merges the data of
all tests, writes annotated sources to ``build/coverage/report/annotated`` and prints the
report, which is also kept as ``build/coverage/report/coverage.txt``. The suite in this run
must pass as it does in ``make test``, and CI counts the target in its closing line.

We measure the RTL of ``rtl/`` only. The testbenches, the models, the proof harnesses and
the cover modules are left out. A point is merged over every instance of its module and
every test, so a line of ``vg_fifo`` counts as hit when any FIFO in any test ran it.

* A line is a source line in the statement list of a line or branch point. It is hit when
  one of those points was reached.
* A branch is each arm of an ``if`` (an implied ``else`` included), each item of a ``case``
  and each arm of a ``?:`` in procedural code.
* A cover point is a ``cover property`` of ``dv/cover``, reported by its label and summed
  over instances.

The run fails when line or branch coverage of the whole RTL is below 90%, when a simulated
test, a file of ``rtl/`` or a cover point has no data, when a cover point is never hit, when
an exclusion matches no source line, or when a test fails. The report lists every line and
branch that was not hit.

Note that the simulator places points in procedural code only. Continuous assignments,
which carry all of ``vg_top`` and much of the pacer's and arbiter's select logic, and the
functions of the packages are therefore not measured by the line and branch figures.

Exclusions
==========

Every exclusion is a row of ``dv/cover/exclusions.tsv`` with four tab-separated columns: a
file (a pattern may name several), the lines, a text that must stand on the first line, and
the reason. The lines are ``N`` or ``N-M``, ``*`` for the whole file, or ``block`` for every
block that opens on a line holding the text, up to its ``end`` or ``endif``. Because the text
is checked, a row that no longer matches its line fails the run instead of excluding the
wrong code. The report lists each excluded block with the number of points it removed.

.. list-table::
   :header-rows: 1

   * - files and lines
     - reason
   * - ``rtl/*.sv``, every ```ifndef SYNTHESIS`` block
     - The concurrent assertions at the end of each module and their helper functions. They
       are checks, not design logic, and their points are reached only when an assertion
       fails.
   * - ``rtl/vg_top.sv``, whole file
     - Instances and continuous assignments only, so the file has no points.
   * - ``rtl/vg_pkg.sv``, whole file
     - Types, constants and configurations only.
   * - ``rtl/vg_pacer_pkg.sv``, whole file
     - Types, constants and functions. The simulator places no points in package functions,
       so these are measured nowhere.

Cover points
============

The cover modules are plain modules with ``cover property`` statements, bound into the unit
that holds the signals. A point reached in a unit testbench counts as well as one reached at
the top level. The table names the test that hits each point in ``make coverage``.

.. list-table::
   :header-rows: 1

   * - cover point
     - bound into
     - hit when
     - hit by
   * - ``cp_cnp_timer_byte_inputs_one_qp``
     - ``vg_top``
     - A CNP at ``rx_i``, a timer event and a byte event for one QP are presented to the
       event pipeline within three consecutive cycles.
     - ``top_rp_same_qp``
   * - ``cp_cnp_timer_byte_records_one_qp``
     - ``vg_top``
     - CNP, timer and byte records of one QP leave in three successive same-QP slots, three
       cycles apart, in any order.
     - ``top_rp_same_qp``
   * - ``cp_decrease_at_min_rate``
     - ``vg_rpalu``
     - A CNP enters the datapath with Rc equal to the class ``min_rate``.
     - ``top_rp_min_rate``, ``top_rp_directed``, the event pipeline and datapath tests
   * - ``cp_timebase_ns_wrap_after_load``
     - ``vg_top``
     - The nanosecond timebase wraps at 2^48 after a load through the registers.
     - ``top_rp_timebase_wrap``
   * - ``cp_timebase_deadline_wrap_after_load``
     - ``vg_top``
     - The microsecond count crosses a multiple of 8,192 (the deadline wrap) after a load
       through the registers.
     - ``top_rp_timebase_wrap``
   * - ``cp_param_change_between_cnp_and_alpha_timer``
     - ``vg_top``
     - An alpha-decay record of a QP whose class parameters changed after its last CNP.
     - ``top_rp_param_change``, ``top_rp_random``, ``top_reg_commit_traffic``
   * - ``cp_destroy_pacer_fine_slot``, ``_coarse_slot``, ``_eligible_list``
     - ``vg_pacer_destroy``
     - A stale calendar entry of a destroyed QP is dropped at the eligible lists' append or at
       the cascade, or a destroy unlinks the QP from an eligible list.
     - ``top_tx_destroy``, ``pacer_unlink``, ``pacer_proof_unlink``
   * - ``cp_destroy_pacer_prefetch``, ``_head_register``, ``_ring``
     - ``vg_pacer_class``, ``vg_pacer_queue``
     - A destroy flush kills a live prefetch entry, the head register or a live ring entry of
       the QP. A queue entry counts when its live bit falls inside the occupied part.
     - ``pacer_unlink``, ``pacer_proof_unlink``, ``pacer_proof_wrap`` (the head register also in ``top_tx_destroy``)
   * - ``cp_destroy_wheel``
     - ``vg_evpipe``
     - A destroy applied while the QP has a timer armed, so its node is in the wheel.
     - ``top_rp_directed``, ``evpipe_random_few``, ``evpipe_random_many``
   * - ``cp_destroy_event_pipeline``
     - ``vg_evpipe``
     - A destroy at the rules stage with a later event of the same QP already issued behind
       it.
     - ``top_cov_destroy_in_flight``
   * - ``cp_cnp_sent_all_data_classes_paused``
     - ``vg_top``
     - A CNP request is accepted at ``cnp_o`` while every class other than the CNP class is
       paused.
     - ``top_tx_np_pause``, ``top_reg_stats``
   * - ``cp_cnp_queue_full``
     - ``vg_top``
     - A CNP request is dropped because the notification point's queue is full.
     - ``top_reg_irq``, ``top_tx_np_window``
   * - ``cp_cnp_rate_cap_holds_request``
     - ``vg_np_queue``
     - A queued request waits only for a rate-cap token.
     - ``top_cov_cnp_cap``, ``top_tx_np_window``, ``formal_sva``
   * - ``cp_grant_classC_MODE`` (24 points)
     - ``vg_top``
     - A grant in class C (0 to 7) while the class is in MODE (``dcqcn``, ``static`` or
       ``unlimited``).
     - ``top_cov_modes`` (every point), ``top_tx_mode_change`` and others for some
   * - ``cp_commit_events_in_flight``
     - ``vg_evpipe``
     - A commit raises its drain request while events are in flight in the pipeline.
     - ``top_reg_commit_traffic``, ``evpipe_random_few``, ``evpipe_storm``
   * - ``cp_axi_slverr_write_unmapped``, ``_write_read_only``, ``_write_command_busy``,
       ``_write_commit_busy``, ``_read_unmapped``
     - ``vg_csr``
     - A write to an unmapped or read-only address, to ``CMD``, ``CMD_QPN`` or ``CMD_DATA``
       while ``CMD_BUSY``, to ``COMMIT`` or a shadow register while ``COMMIT_BUSY``, and a
       read of an unmapped address, each answered with SLVERR.
     - ``top_reg_reset`` (unmapped and read-only), ``top_reg_commands`` (busy)
   * - ``cp_prompt_grant``, ``cp_prompt_grant_waits``
     - ``vg_txarb``
     - A prompt grant is taken, or presented and left waiting.
     - ``formal_sva`` (the pacer holds its prompt flags low for now)
   * - ``cp_decision_credits_headless_debt``
     - ``vg_txarb``
     - A decision credits a class that has no head and a negative deficit, which stays at
       zero or below.
     - ``formal_sva``
   * - ``cp_axi_slverr_write_strobe``
     - ``vg_csr_axil``
     - A write with a partial strobe, answered with SLVERR.
     - ``top_reg_reset``

Two directed tests exist for cover points that no other test reached. ``top_cov_modes``
keeps one QP backlogged in every class and runs all classes in DCQCN, then static, then
unlimited mode, 30,000 cycles each. Every class must be granted in every mode, and in static
mode each QP must get within 5% of its 10 Gb/s. ``top_cov_cnp_cap`` sets ``CAP_INTERVAL`` to
120 cycles and ``CAP_BURST`` to 3 and marks 24 QPs at once. Every mark must give one request,
and in any stretch of accepted requests no more may pass than ``CAP_BURST`` plus one for
each started ``CAP_INTERVAL``. ``top_cov_destroy_in_flight`` destroys eight backlogged QPs,
each while it gets a completion in every cycle with B = 64 and a CNP every 16 cycles, so its
byte events follow each other through the pipeline. After the QP's destroy record no record
of a CNP, timer or byte event of that QP may appear, and the transport flags any grant to it.

Results
=======

The figures below come from ``make coverage`` with the whole suite, run by ``.ci/run``, in
which every test passed and none is listed as a known issue.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - branches hit
   * - ``vg_csr``
     - 400 of 402
     - 209 of 212
   * - ``vg_ctx``
     - 16 of 16
     - 13 of 13
   * - ``vg_evpipe``
     - 393 of 393
     - 96 of 96
   * - ``vg_rpalu``
     - 135 of 135
     - 50 of 50
   * - ``vg_recip``
     - 312 of 312
     - 268 of 268
   * - ``vg_twheel``
     - 337 of 337
     - 114 of 114
   * - ``vg_txacct``
     - 136 of 136
     - 36 of 37
   * - ``vg_np``
     - 258 of 258
     - 108 of 108
   * - ``vg_pacer``
     - 997 of 997
     - 431 of 431
   * - ``vg_txarb``
     - 172 of 172
     - 40 of 40
   * - ``vg_stats``
     - 81 of 81
     - 20 of 20
   * - shared (FIFO, table wrapper and macro model, reset synchronizer)
     - 58 of 58
     - 28 of 28
   * - all of ``rtl/``
     - 3,295 of 3,297 (99.9%)
     - 1,413 of 1,417 (99.7%)

Four branches and two lines are not hit. Each can be reached, so none is excluded:

* ``vg_csr``, the commit waiting in its static-rate step because the reciprocal is taking an
  event input. The static conversion is never refused at that moment in the suite.
* ``vg_csr_cmd``, the pacer's destroy completion arriving while the command still waits to
  send its config event or for its response. The pacer has always finished later.
* ``vg_csr_cmd``, a config event held because the pipeline's config FIFO is full.
* ``vg_txacct``, the saturation of a byte count at 2^26 - 1. It needs a count close to
  2^26 bytes when a commit lowers B, some 0.6 ms of completions to one QP.

Note that these figures are high partly because the line points are coarse. The simulator
gives a basic block one point, so a block that runs once marks every one of its lines. The
figures also do not measure expressions, toggles, continuous assignments or package
functions.
