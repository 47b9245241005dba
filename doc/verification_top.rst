Top-level testbench
===================

Every top-level test runs on one testbench, ``tb_top`` in ``dv/tb/``, built once from
``dv/tb/tb_top.f``. It instantiates ``vg_top`` in its default configuration (8,192 QPs) and
picks the test from the ``+test=NAME`` plusarg, so one simulation build serves the whole
top-level list. The only other build defines ``VG_TB_PROOF``, which selects the proof
configuration of 4 QPs. We need it for out-of-range QPNs, because at full size every 13-bit
QPN is in range.

The models are plain classes in the package ``vg_tb_pkg``. They share a state object that
holds the port bundle, the error count and the testbench's view of which QPs exist and in
which class. Each model drives its inputs with non-blocking assignments on the rising edge
and samples the block's outputs on the same edge, before they update, so a transfer is
counted exactly where valid and ready are both high.

Models
------

.. list-table::
   :header-rows: 1

   * - model
     - ports
     - behaviour
   * - AXI4-Lite driver
     - ``s_axil_*``
     - Write and read tasks with response checking. ``max_delay`` sets a random delay of
       0 to N cycles before each valid and each ready, and 0 gives back-to-back transfers.
       The edges of the last AW, W and AR handshakes are kept for ordering checks.
   * - register model
     - none
     - Every address of the register map with its access type, reset value and defined
       bits, the shadow values written so far, the active values expected after a commit,
       and the commit range rules.
   * - transport
     - ``bl_*``, ``gnt_*``, ``cpl_*``
     - Per-QP send queues of packet lengths. A report is sent whenever the head changes: a
       packet reaching an empty queue, every grant that exposes a new head, and
       ``len`` = 0 when the queue empties. A grant for an empty queue is dropped. When the
       granted length differs from the head packet, the difference goes into ``adj`` of the
       report that follows. Grants are held off at random (``ready_pct``) or fully
       (``hold``). Every transmitted packet returns a completion after 2 to 40 cycles, in
       order. Accepted grants are logged with their cycle.
   * - packet builder
     - ``cnp_*``
     - Random (``ready_pct``) or full (``hold``) back-pressure. Accepted requests are logged
       with their cycle and counted by class.
   * - MAC
     - ``pfc_pause_i``
     - A pause vector set by the test, optionally toggled at random per class. Paused cycles
       are counted per class while the block is out of reset.
   * - receive pipeline
     - ``rx_*``
     - A queue of records driven one per cycle, any mix of CNPs and CE marks. The cycle of
       the last CNP of each QP is kept, so traffic generators can respect the 16-cycle
       spacing the block assumes.
   * - trace recorder
     - ``trace_*``
     - Writes every record to ``trace.txt`` in the test's working folder and keeps it in
       memory for checks inside the simulation.

The monitors also check the port rules they can see. The transport flags a grant for a QP
that is not created, that has had no report since reset, that has the wrong class or a zero
length, or that is accepted in a class paused for three sampled cycles. A grant that falls
without a transfer must belong to a paused class or to a QP being destroyed. The packet
builder checks the cycle rule of the arbiter for CNP requests: a request is presented only
after a cycle in which the builder was ready, its class was not paused and no grant was left
waiting, never in two consecutive cycles, and a request that was not taken comes back
unchanged.

Reset and the watchdog
----------------------

A test resets the block with ``rst_ni`` falling and rising at random points inside a cycle.
The testbench keeps its own copy of the reset synchronizer, so it knows that the block
leaves reset on the second rising edge after ``rst_ni`` rises. With ``+check_reset``, which
``top_reset_traffic`` sets, every valid and ready output, ``irq_o`` and ``trace_valid_o``
are checked low 50 ps after ``rst_ni`` falls and at every falling clock edge while it stays
low, and every ready is checked low until the block leaves reset. The first check is there
because the reset is asynchronous, so an output that waits for the next clock edge to fall
is a fault. Other tests leave these checks off, so that one reset fault does not fail the
whole list, and the trace recorder ignores ``trace_valid_o`` while the block is in reset. At a reset the models drop everything in flight and forget every QP.

``rst_ni`` is high at time zero and falls 100 ps later, before the first clock edge. The
simulation starts from a random state, and a reset with no falling edge would leave the
asynchronous flops, the block's own reset synchronizer among them, at random values for the
first edge, where assertions already sample.

The watchdog fails the test after 4,000,000 cycles, or after 100,000 cycles with no
transfer on any port and no trace record. Both limits can be changed with
``+max_cycles=N`` and ``+idle_cycles=N``. Loops that poll a busy bit carry their own limit,
because polling is itself a transfer.

Trace file
----------

``trace.txt`` has one line per record. Lines starting with ``#`` are comments: the column
header, and marks the tests add (for example the cycles of a commit). The first column is
the cycle in decimal, counted in rising edges since the start of simulation. The others are
the fields of ``vg_trace_t`` in hexadecimal, in the struct's order:

.. list-table::
   :header-rows: 1

   * - column
     - field
     - bits
   * - 2
     - ``op`` (cnp, alpha_decay, inc_timer, inc_byte from the most significant bit)
     - 4
   * - 3
     - ``cfg``
     - 1
   * - 4
     - ``qpn``
     - 13
   * - 5
     - ``now_us``
     - 32
   * - 6 to 21
     - ``rc``, ``rt``, ``rc_frac``, ``rt_frac``, ``alpha``, ``tstage``, ``bstage``,
       ``inc_flag``, ``k_armed``, ``t_armed``, ``k_deadline``, ``t_deadline``, ``tc``,
       ``created``, ``gen``, ``epoch``
     - as in ``vg_rp_ctx_t``

For example, the line

.. code-block:: none

   12216 8 0 0019 00000024 000c80 000dee 00 cb 0feb7c2 00 00 0 1 1 005b 005b 0 1 0 8

is a CNP applied to QP 25 at 36 us in cycle 12,216. It left Rc at the class minimum of
3,200 (100 Mb/s), alpha just below 1.0, both timers armed for 91 us and the epoch at 8. The transport and the packet builder
write ``grants.txt`` (cycle taken, QPN, class, length, cycle first presented),
``reports.txt`` (cycle accepted, QPN, class, length, ``adj``) and ``cnp_requests.txt``
(cycle, QPN, class) in the same way, in decimal.

Register tests
--------------

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``top_reg_reset``
     - Reset value of every register, read during the context sweep, with ``CMD`` and
       ``COMMIT`` reading zero. ``INIT_DONE`` after the sweep. Write and read latency (3 and
       5 cycles). The low address bits ignored. ``TIME_LO`` advancing at ``TB_INC``. Writes
       to every read-only address get SLVERR and change nothing. Unmapped addresses (a fixed
       list and 40 random ones) get SLVERR on read and write. Every read-write and shadow
       register keeps exactly its defined bits. Partial strobes get SLVERR, also on ``CMD``
       and ``COMMIT``. Writing 0 to ``COMMIT`` does nothing. W1C of ``IRQ_STATUS``. A read
       returns every write whose last handshake came on or before its AR handshake.
   * - ``top_reg_shadow``
     - Legal sets stay in the shadow until a commit, then every active copy matches. Each
       range rule alone gives ``BAD_PARAM`` and changes no active value, in any class or the
       global set. ``CNP_CLASS`` reaches ``cnp_o.tc`` only at the commit.
   * - ``top_reg_commit_traffic``
     - 20 commits that alternate two parameter sets in classes 0 and 1 while CNPs, marks,
       grants and completions flow. A post-step replays the trace against the reaction-point
       rules and requires every record to match exactly one set in force at its cycle, never
       an older set after a newer one.
   * - ``top_reg_commands``
     - Every command and error status at full size. While a create waits on the sweep:
       ``CMD_BUSY``, ``CMD_STATUS``, SLVERR for ``CMD``, ``CMD_QPN`` and ``CMD_DATA``, and a
       commit that still completes. The create state, generation and epoch after re-create,
       the fields a context write changes, ``CMD_DATA`` after a failed and a successful
       context read, the timebase load, and SLVERR for ``COMMIT`` and for a shadow write
       while a commit is busy. ``CMD_DONE`` and ``irq_o`` with its enable.
   * - ``top_reg_bad_qpn``
     - Proof configuration. ``BAD_QPN`` for create, destroy, context read and context write,
       and from each port alone, with its counter and its interrupt bit.
   * - ``top_reg_stats``
     - Classes in every mode and with RP or NP disabled, traffic with back-pressure and
       pause. At two quiet points a snapshot must equal the testbench's own counts. In
       between, the snapshot bank is read under traffic and must not move.
   * - ``top_reg_irq``
     - Each sticky bit from its own cause (command and commit done, ``NOT_CREATED`` from
       each port, ``CNP_QUEUE_FULL``, ``CNP_OVERFLOW``), its enable and W1C, and ``irq_o``
       for random enables. ``irq_o`` is checked at the response of the write that changes
       it, since it follows the register in the same cycle.
   * - ``top_reset_traffic``
     - Four resets in mid-traffic, one of them while a create waits on the sweep and one a
       pulse shorter than a cycle. In the first cycle out of reset an AXI write and read, a
       backlog report, a completion and a CE mark are presented. They must be accepted in
       that cycle and counted as for missing QPs, and every register, statistic and context
       must be back at reset.
   * - ``top_cnp_port``
     - Mark-to-request latency, a request kept while the builder stalls, and one request
       per marked QP under random builder back-pressure and pause of the CNP class.

The statistics tests compare exact counts where the testbench can know them. Timer and
byte events are checked against the trace instead. Every counted timer event leaves a
record, so ``TIMER_EVENTS`` must lie between the timer records up to 20 cycles before the
snapshot and those up to 20 cycles after it. A stale byte event is counted but leaves no
record, so ``BYTE_EVENTS`` only has the byte records as a lower bound. Class 1 runs with
K = 3 us and T = 4 us and few CNPs, so that its timers expire during the test.

The randomized tests (``top_reg_commit_traffic``, ``top_reg_stats`` and
``top_reset_traffic``) also run with a second seed, as the tests ending in ``_2``.

Pause, epoch, timer, wrap and correction tests
----------------------------------------------

These tests go after cases where the design has been seen to break a rule of the interface
specification. Each failing one is listed in ``dv/tests_top.py`` as a known issue with its
reason, so it runs in ``make test`` without failing it.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top_tx_arb_pause``
     - All eight classes unlimited with weights 255, 1, 255, 3, 64, 1, 128 and 17, 16 QPs
       each backlogged with 162-byte packets, for 1.2 ms in rounds of 60,000 cycles. In the
       first 6,000 cycles of a round every class is paused about once per 1,500 cycles for
       about 40 cycles, and a class being granted is paused one time in 50 besides, so
       pauses find the selected class with a positive deficit. In the rest only the classes
       below weight 255 are paused, so the weight-255 classes stay unpaused for longer than
       their bound. Then 32,000 cycles without pause and with 4,194-byte packets.
     - No class goes longer without a grant than its service bound ``W_c`` (section Service
       bound of the interface specification), counting cycles with its pause bit low in the
       cycle and the one before, the transport ready and no CNP request presented. Byte
       shares over unpaused time are printed against the weight shares. Without pause every
       class gets its weight share within one quantum plus 16,383 bytes. The byte share
       bound (section Byte share bound of the interface specification) is checked over every
       span of whole rounds in that phase: each class gets R x weight x 4,096 bytes within
       4,193 bytes either way, its 4,194-byte packet less one. The rounds are counted at the
       visits of the heaviest class that cannot be prompt (a visit is a run of grants of one
       class). This works because its quantum covers a packet, so each of its visits starts
       with a grant, and the other weight-255 class is always granted between two of them.
       No grant may be longer than 4,194 bytes, which would void the bound. Every class is
       unlimited, so none is prompt and the bounds are those without prompt grants (see
       below).
   * - ``top_tx_arb_check_selftest``
     - No traffic. Figures and made-up grant traces that meet or break the bounds, listed
       below the results.
     - Each figure of ``W_c`` equals the specification's, and each trace gives a breach
       exactly when it breaks the bound.
   * - ``top_tx_adj_negative``, ``top_tx_adj_negative_late``
     - QPs at 1, 25, 100 and 400 Gb/s, one per class. The transport reports every head as
       4,194 bytes and sends shorter packets, so every report carries a negative ``adj``.
       The reports leave at once, or 40 cycles after the grant in the second test, when the
       QP has already been placed in the calendar.
     - Window rate of sent bytes within 0.5% of Rc in every 100 us window.
   * - ``top_tx_np_scrub``
     - Proof configuration with ``TB_INC`` at its largest value (about 256 ns per cycle),
       so the 2^30 ns wrap of the last-CNP time takes 4.19 M cycles. QPs 2 and 3 get a CNP
       request, then a CE mark comes in every cycle on QPs 0 and 1 until QPs 2 and 3 are
       marked again 2^30 ns plus 10 and 25 us after their stamps.
     - Both probes get a request. The replay of every mark and request against the N rule.
   * - ``top_rp_epoch_alias``
     - One QP with B = 4,096. Its count is left 100 bytes short of B, then 20, 100, 16, 32,
       64, 128 or 256 CNPs follow with no completion, then a 200-byte and a 4,096-byte
       completion.
     - Trace replay, and byte events against the byte counter model, which restarts the
       count on every CNP.
   * - ``top_rp_timer_same_qp``
     - One QP with K = 3 and T = 5 us gets a byte event every third cycle for 200 us. A
       second QP in another bank has only its timers.
     - Trace replay, byte events, and every timer record within 4 us plus the record's
       microsecond of its deadline. The wheel is lightly loaded and urgent timer events
       are issued ahead of the byte stream, so the 4 us bound of section Timer lateness
       applies.
   * - ``top_rp_timer_bank_arms``
     - A CNP in every cycle for 200 us, spread over 64 QPs of wheel bank 0, with 3 and 5 us
       timers on probe QPs of banks 0 and 1.
     - Trace replay, every CNP that was not counted as an overflow applied, none counted in
       the stream's first 32,000 cycles (a snapshot about 30,000 cycles in), and every timer
       record within ``L_max`` (51.2 ms at full size) plus one microsecond, because the
       CNP event FIFO fills.
   * - ``top_rp_timer_late``
     - ``TB_INC`` at 255 ns per cycle, so 4,096 us pass in about 16,000 cycles. Twenty probe
       QPs with 20 us timers get one CNP each, then a CNP comes in every cycle for 30,000
       cycles over 64 QPs with 4,095 us timers. The CNP event FIFO stays at least half
       full, so a due timer event is issued only once in 1,025 cycles and each probe waits
       for the others, about 5 ms.
     - Trace replay with every armed deadline kept in whole microseconds, so a timer event
       more than 4,096 us after its deadline must still apply its decay and its increase
       (sections Timer lateness and Combined timer events). At least five timer events must
       come that late, every CNP not counted as an overflow must be applied, and timers are
       held to ``L_max`` at this timebase.
   * - ``top_rp_byte_alias_overload``
     - B = 64, and 32 filler QPs send a 64-byte completion whenever the port has taken the
       last, so the byte counter's queue stays full. Commits are written back to back
       throughout. In each of 48 rounds a CNP comes in nearly every cycle for 700 cycles,
       which fills the CNP event FIFO, then in 35% of cycles for 300 and in none for 500.
       The stream goes to half of the fillers. A target QP takes a CNP every 16 cycles from
       320 cycles before the end of the fill to 320 after, and sends one completion at a
       point that moves by 5 cycles a round from the end of the fill.
     - No byte record after a CNP record of its QP that follows the QP's last completion
       before the byte record by more than 16 cycles (section Byte counter: a byte event
       still waiting when a CNP of its QP is applied is discarded, and 16 such CNPs would
       alias its epoch). CNPs must be dropped, so the FIFO did fill, and every CNP not
       counted as an overflow must be applied. The longest wait of a filler's byte event
       without CNPs is printed.
   * - ``top_rp_timer_bank_relinks``
     - 2,040 QPs of bank 0 take a CNP every other cycle. Their class switches three times
       from 2,000 us to 50 us timers, and after each switch every CNP moves its QP's
       deadline earlier, which takes an arm and a relink, so bank 0 has work in every cycle
       for one pass. Probe QPs in banks 0 and 1 with 3 and 5 us timers.
     - Trace replay, no CNP overflow, and timer lateness within ``L_low`` (1,259 us at full
       size), since the bank is busier than the 4 us bound allows for while the CNP event
       FIFO stays nearly empty.
   * - ``top_rp_timer_backlog``
     - ``TB_INC`` at its largest value (about 256 ns per cycle). 24 QPs with 20 us K and T
       timers get one CNP each, then a CNP in every cycle for 26,000 cycles goes to 32 QPs
       of a class with RP off, which keeps the CNP event FIFO half full, so timer events
       issue once per 1,025 cycles and wait behind each other for milliseconds.
     - Trace replay (each late event must apply its decay and increase, and no deadline
       twice), no CNP overflow, at least four timer events applied more than 4,096 us after
       their deadline, and every timer record and every deadline left at the end within
       ``L_max`` counted over the 24 QPs (4 us plus 50,208 cycles, 12,858 us at this
       ``TB_INC``) plus one microsecond.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``top_tx_arb_pause``
     - passes: longest counted wait 10,386 cycles against ``W_c`` = 11,869 for the weight-255
       classes (8,636 against 15,080 at weight 128). Over unpaused time the weight-255
       classes get 0.438 and 0.354 of the bytes against a weight share of 0.352. Over the
       spans of whole rounds within the 44 rounds without pause the error is at most 4,156
       bytes against the bound of 4,193 (see the table below). In the simulator that counts
       coverage the longest wait is 10,695 against 11,869 and the whole-round error at most
       4,176 bytes (class 2).
   * - ``top_tx_arb_check_selftest``
     - passes: the five figures of ``W_c`` and all ten breach counts as expected
   * - ``top_tx_adj_negative``
     - passes, worst window error 0.0048%, 0.018%, 0.037% and 0.062% at 1, 25, 100 and
       400 Gb/s
   * - ``top_tx_adj_negative_late``
     - passes, worst window error 0.0058%, 0.176%, 0.279% and 0.025% at 1, 25, 100 and
       400 Gb/s
   * - ``top_tx_np_scrub``
     - passes: both probes get their request, and the replay of 4,198,404 marks finds no
       two requests for one QP closer than N
   * - ``top_rp_epoch_alias``
     - passes: 7 byte events as the model has them from 28 completions
   * - ``top_rp_timer_same_qp``
     - passes: 168 timer events, none late, and 22,200 byte events as the model has them
   * - ``top_rp_timer_bank_arms``
     - passes: timers at most 47 us late, 162 of 66,616 CNPs dropped, none by 30,005
       cycles into the stream
   * - ``top_rp_timer_bank_relinks``
     - passes: timers at most 1 us late over 1,652 timer events
   * - ``top_rp_timer_backlog``
     - passes: 18 of 5,400 timer events applied more than 4,096 us late, the latest
       6,278 us, each with its decay and increase
   * - ``top_rp_timer_late``
     - passes in both simulators with 18-bit deadlines: 18 probe timer events come more
       than 4,096 us after their deadlines, the latest 5,208 us after, and each applies its
       decay and increase. No CNP is dropped.
   * - ``top_rp_byte_alias_overload``
     - passes: 5,062 byte events of QPs with CNPs applied, none after a CNP of their QP.
       The longest byte event wait is 192 cycles, and at most 14 CNPs of one QP were
       applied within 192 cycles of one of its completions, so the stimulus does not reach
       the 16 the alias needs. The simulator that counts coverage gives 5,130 such
       events, none stale, with at most 14 CNPs within 187 cycles. Variants with the
       stream thinned to 10 to 20% and the completion later in the round came to 16 or 17
       CNPs within the longest wait of another QP's byte event, but no target's own byte
       event was applied.

The interface specification bounds byte shares only over whole rounds without pause
(section Byte share bound), and ``top_tx_arb_pause`` holds the unpaused phase to it. For
shares under pause it gives none. A paused class keeps its deficit and a class that is
paused while others run loses its share of those cycles, so the shares over unpaused time
are printed, not checked. The bound does not grow with the number of rounds, so a class
that lost or gained one packet per round would fail within two rounds.

The ports do not show which QP waited for its departure, so the checks take the worst case
the specification allows for prompt classes. A class in DCQCN or static mode may be prompt,
and an unlimited class never is, because its backlogged QPs are eligible at once (section
Pacer). The tests set the modes before they create QPs, so no QP is left in the calendar
from an earlier mode. A class that may be prompt adds ceil(2 x ``q_j`` / ``l_j``) to ``P_c``
in the service bound of every other class, takes ``D_c`` = 2 x ``q_c`` in its own ``r_c``,
and may be off its whole-round share by 2 x ``q_c`` + ``L_c`` - 1 bytes, two quanta of its
own weight more than without prompt grants. A class that cannot be prompt is held
to ``L_c`` - 1, the error that section Byte share bound gives without prompt grants. A prompt
grant inside a visit does not end that visit, so grants of classes that may be prompt are
passed over when the visits of the lead class are counted, and the lead itself must be a
class that cannot be prompt.

In the unpaused phase of ``top_tx_arb_pause`` the classes came within these errors of
R x weight x 4,096 bytes, taken over every span of whole rounds (R from 1 to 44). The bound
is 4,193 bytes either way. The figures come from ``dv/run_tests.py`` in the default
simulator and with ``--sim verilator``, the simulator that counts coverage. Its random pauses
differ, so the unpaused phase starts from other deficits.

.. list-table::
   :header-rows: 1

   * - class
     - weight
     - least, default (bytes)
     - most, default (bytes)
     - least, coverage simulator (bytes)
     - most, coverage simulator (bytes)
   * - 0
     - 255
     - -4,002
     - +4,038
     - -4,002
     - +4,038
   * - 1
     - 1
     - -4,096
     - +4,018
     - -4,096
     - +4,116
   * - 2
     - 255
     - -3,828
     - +4,020
     - -4,176
     - +4,020
   * - 3
     - 3
     - -3,978
     - +4,116
     - -3,978
     - +4,116
   * - 4
     - 64
     - -2,876
     - +4,156
     - -2,914
     - +2,078
   * - 5
     - 1
     - -4,096
     - +4,018
     - -4,096
     - +4,018
   * - 6
     - 128
     - -1,672
     - 0
     - -988
     - +4,156
   * - 7
     - 17
     - -3,796
     - +3,332
     - -3,796
     - +3,332

``top_tx_arb_check_selftest`` shows that these checks can fail. It runs no traffic and
feeds the checks figures and made-up grant traces instead.

.. list-table::
   :header-rows: 1

   * - case
     - expected
   * - ``W_c`` of the examples of section Service bound: 189, 1,995 with every class
       prompt, 45,143 beside weight 255 and 756 with 16,383-byte heads
     - the same figures
   * - ``W_c`` of class 1 in ``top_tx_arb_lone_slow``, class 0 (weight 255, 4,194-byte
       heads) prompt
     - 12,093 + 2 x ceil(2,088,960 / 4,194) = 13,091
   * - ``W_c`` of class 0 with weights 2, 2, 1, ... and every class prompt
     - 3 x (52 + 6 x 27) + 4 x (102 + 6 x 51) = 2,274
   * - a wait of ``W_c``, then of ``W_c`` + 1
     - no breach, then one
   * - 16 rounds of 4,096-byte grants in the order 0 0 1 1 2 3 4 5 6 7 (weights 2, 2, 1, ...)
       with class 2 able to be prompt
     - no breach
   * - the same with two prompt grants of class 2 inside visits of class 0, paid back two
       rounds later
     - no breach, the visits are not split
   * - one 4,096-byte grant more for class 1 (cannot be prompt)
     - a breach, by both share checks
   * - two, then three grants more for class 2 (weight 1, may be prompt)
     - no breach at 8,192 bytes, a breach at 12,288
   * - four, then five grants more for class 1 (weight 2) with class 1 the one that may be
       prompt
     - no breach at 16,384 bytes, a breach at 20,480 by both share checks
   * - the rounds counted on class 2
     - a breach, since a class that may be prompt cannot count them

Pacing accuracy and throughput
------------------------------

Requirement 2 of the customer's requirements holds the pacer to three figures: one grant
per cycle with all 8,192 contexts backlogged, a delivered rate within 0.5% of Rc over every
100 us window for rates of 1 to 400 Gb/s and payloads of 64 bytes to 4 KB, and a CNP that
takes effect at the pacer within 32 cycles. The table shows which tests measure each of them
and what none of them measures yet.

.. list-table::
   :header-rows: 1

   * - figure
     - tests
     - not measured
   * - one grant per cycle, every QP backlogged
     - ``top_tx_throughput_one_64``, ``_one_4k``, ``_spread_64`` and ``_spread_4k`` (static
       mode, one packet length per run), ``top_tx_throughput_dcqcn_settled`` and
       ``top_tx_throughput_dcqcn`` (DCQCN mode at 32 rates, lengths mixed in every QP),
       ``top_tx_cold_start`` (unlimited and 400 Gb/s static classes, from the cycle every QP
       becomes backlogged)
     - class weights other than 1, and grant back-pressure with every QP backlogged
   * - window rate, 1 to 400 Gb/s, 64 B to 4 KB
     - ``top_tx_window_alone``, ``top_tx_window_mix``, ``top_tx_window_sweep``,
       ``top_tx_fast_slow``, ``top_tx_pause_release``, ``top_tx_mode_change``,
       ``top_tx_adj_mix``, ``top_tx_adj_negative``, ``top_tx_adj_negative_late``,
       ``top_tx_adj_positive``, ``top_tx_adj_slow_class``, ``top_tx_adj_slow_class_late``,
       ``top_tx_alt_alone``, ``top_tx_alt_alone_late``, ``top_tx_alt_class_late``,
       ``top_tx_static_lone_pause``, ``top_tx_fast_slow_spread``, and the ``top_tx_rate_``
       tests under late reports
     - windows beyond the few hundred microseconds that each test measures, a QP in a class
       loaded to one grant per cycle (``top_tx_fast_slow`` reaches about 0.9), and head
       lengths charged above 4,194 bytes (``adj`` down to -16,383)
   * - CNP to the pacer within 32 cycles
     - ``top_tx_cnp_effect`` (one QP at 10 Gb/s), ``top_tx_cnp_effect_loaded`` (QPs of a
       loaded class and a lone QP at 400 Gb/s), ``top_tx_cnp_effect_busy`` and ``_random`` (a
       lone QP at 400 Gb/s while 8,191 QPs take a CNP each per 50 us and a completion comes
       every cycle)
     - a CNP to a QP whose class is not in DCQCN mode, where the specification promises
       nothing, loads with the CNP event FIFO half full or with byte events in most cycles,
       and a probe beside backlogged classes, whose grants the round robin delays too much
       for the spacing to show the interval

``check_tx.py`` takes the window rate of section Window rate of the interface specification
over every placement of a 100 us window between the test's first and last measured cycle.
Two placements that hold the same grants give the same rate, so each run of grants that some
placement holds is evaluated once. For each grant the checker takes the starts that make it
the first grant held, and every last grant that those starts reach. A QP paced evenly gives
about one run per grant. The bytes are the granted lengths, or the bytes sent where the test
names the transport's packet pattern. The checker used to take windows starting every 10 us
only, and the worst errors of the older tests rose a little with the new check, for example
from 0.050% to 0.074% in ``top_tx_window_mix``. ``model_selftest_tx`` compares the runs
with those found by moving a window start in quarter cycles over random grants.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top_tx_adj_slow_class``, ``top_tx_adj_slow_class_late``
     - 120 QPs in class 0 at 1, 2, 5 and 10 Gb/s (64, 32, 16 and 8 QPs). Every QP sends
       162-byte packets (64-byte payloads) while its heads are reported at 4,194 bytes (4 KB
       payloads), so every grant is charged 4,194 bytes and the report after it carries
       ``adj`` = -4,032. That is the largest correction between packets of the specified
       payload range, and the lowest rates make it the largest in time (32 us at 1 Gb/s).
       The reports leave at once, or 40 cycles after the grant, once the QP is back in the
       calendar. ``+charged=N`` changes the reported length.
     - Window rate of sent bytes within 0.5% of Rc for every QP, and at least one
       corrected grant.
   * - ``top_tx_adj_positive``
     - QPs at 40, 50, 60 and 80 Gb/s alternate 162- and 4,194-byte packets with reports sent
       at once. The gap after a short packet is 5 to 11 cycles, so a long packet is now
       and then granted at 162 bytes and corrected by +4,032. Classes 0 to 3 hold one such
       QP each. Classes 4 to 7 hold the same rates with seven 1 Gb/s QPs beside each, so the
       QP leaves its class head register between grants.
     - Window rate of sent bytes within 0.5% of Rc for the eight QPs.
   * - ``top_tx_window_sweep``
     - One QP alone at 400 Gb/s with 64-byte payloads in DCQCN mode. Then 24 QPs, three per
       class, at random rates from 1 to 400 Gb/s (even in log) with three random payloads
       of 64 to 4,096 bytes each, sent in turn, with the rates scaled down together (never
       below 1 Gb/s) until they need at most 0.85 grants per cycle.
     - Window rate of sent bytes within 0.5% of Rc for every QP.
   * - ``top_tx_cnp_effect_loaded``
     - 64 QPs at 4 Gb/s with 162-byte packets in class 0, one QP at 400 Gb/s with
       1,122-byte packets alone in class 1, both classes with allowance 0 and timers and B
       out of reach, completions off. 200 CNPs, three in four to a random QP of class 0,
       with Rc restored by a context write after each. One trial in four aims its CNP at 32
       to 39 cycles ahead of the QP's next grant, predicted from its last two. The others
       come at a random phase.
     - With allowance 0 the next departure is at least ``now + L x ivl``, so a grant's
       spacing to the next shows the interval it was computed with. Every grant from 32
       cycles after the CNP at ``rx_i`` must be followed no sooner than its length times the
       new interval (from the CNP's trace record) allows, less 2^-14 of it and 0.01 ns. At
       least 10 such spacings must start within 8 cycles of the limit.
   * - ``top_tx_throughput_dcqcn_settled``
     - Every QP in DCQCN mode, spread over the 8 classes, created in four rounds with the
       class ``MAX_RATE`` changed before each, so the 32 rates run from 2.1 to 3.65 times the
       fair share (1.04 to 1.80 Gb/s). Grants are held until every first report is taken,
       then every QP sends 1,122-byte packets (20,000 cycles measured), then each QP cycles
       through 162, 1,122, 4,194 and 600 bytes (60,000 cycles measured).
     - A grant in every cycle with the transport ready and no CNP request, every QP granted.
       In the longest run without a grant the test counts the QPs whose departure had
       passed by the specification's rule, taken from each QP's last grant.
   * - ``top_tx_throughput_dcqcn``
     - The same QPs and rates with the mixed lengths from the start, so the first reports
       and those after the first grants queue together.
     - As above, and the reports waiting in the transport.
   * - ``top_tx_cold_start``
     - Every QP is created after reset, classes 0 to 3 unlimited and 4 to 7 static at
       400 Gb/s, then all 8,192 are made backlogged in one cycle, each with one length (162 or
       4,194 bytes) so that no grant needs a correction. The transport queues a report for
       every head change and presents one per cycle in order, however far behind it falls,
       so the reports that follow the first grants wait behind the 8,192 first reports.
     - A grant in every ready cycle from the first grant to the 8,192nd (the ramp) and over
       the next 100,000 cycles, and every QP granted in those 100,000 cycles. The latency
       to the first grant, the ramp counted from the backlog, and the cycle by which every
       QP has had a grant are printed.
   * - ``top_tx_static_lone_pause``
     - One QP at 1 Gb/s (static rate 32,000) with 4 KB payloads (4,194 bytes on the wire)
       alone in static class 2 with the default allowance of 256 ns. After 400 us its class
       is paused for 100 us by PFC at a random point between two departures, then released
       for another 400 us. The transport is always ready, so each grant is taken in the
       cycle it is presented.
     - Window rate within 0.5% before the pause and from the release on, no grant while the
       class is paused, and every grant at or after a lower bound of its departure by
       section Pacer of the interface specification: the bound moves at each grant of length
       L to max(d, now - allowance) + L x ivl, with now taken four cycles before the grant,
       ivl the nearest representable interval and L x ivl one fraction LSB short. The
       first grant starts the bound from now - allowance.

The results of ``top_tx_cold_start`` and ``top_tx_static_lone_pause`` come from single runs on
the current RTL in the team's simulator (seeds 131 and 132), on the machine described below.

.. list-table::
   :header-rows: 1

   * - test
     - result
     - time
   * - ``top_tx_cold_start``
     - passes: the first grant 18 cycles after the backlog, then 8,192 grants in 8,192
       cycles (1.0000 per cycle, 0.9978 counted from the backlog), and 100,000 grants in the
       next 100,000 cycles. The ramp is carried by the QPs already activated. Only 2,148 of
       the first reports are taken in it, with ``bl_ready_o`` low in 6,060 of its cycles, and
       its grants go to 1,616 QPs. Every QP has had a grant 40,601 cycles after the backlog.
       The coverage simulator gives the same figures
     - 35 s
   * - ``top_tx_static_lone_pause``
     - passes: worst window error 0.0079% before the pause and 0.363% from the release on,
       where the second grant after the release follows the first by 240 ns (80 cycles)
       less than L x ivl, within the allowance. All 25 grants after the first at or after
       their departure's lower bound, the least margin 25.4 ns. No grant while paused. The
       coverage simulator pauses at another point and gives 0.376% after the release and a
       least margin of 15.5 ns over 26 grants
     - 30 s

The departure check of ``top_tx_static_lone_pause`` was run once by hand on the same grants
with the allowance taken as 0 and once with the rate taken as 31,950 (0.16% slow). Both
reported early grants (228 and 549 ns at worst), so the check can fail.

The results below are those of the team's simulator, with the run time of each test on a
machine with a load average of about 25 on eight cores. The coverage simulator gives the same
figures except where noted, since its random numbers differ.

.. list-table::
   :header-rows: 1

   * - test
     - result
     - time
   * - ``top_tx_adj_slow_class``
     - fails (known issue): in its worst window every QP delivers between 3.9% and 38% of
       Rc, worst error 96.1% (1 Gb/s)
     - 12 s
   * - ``top_tx_adj_slow_class_late``
     - fails (known issue): in its worst window every QP delivers between 3.9% and 6.3% of
       Rc, worst error 96.1%
     - 13 s
   * - ``top_tx_adj_positive``
     - passes: the QPs beside others at 0.075%, 0.056%, 0.063% and 0.105% at 40, 50, 60
       and 80 Gb/s, the lone QPs at 0.016% to 0.024%, the same in both simulators
     - 32 s
   * - ``top_tx_window_sweep``
     - passes: 400 Gb/s alone 0.0090%, the sweep at worst 0.112% (394.0 Gb/s with 4,150-,
       1,795- and 1,904-byte packets) with 0.358 grants per cycle needed. The 71.5 Gb/s QP
       with 2,524-, 188- and 3,312-byte packets, at 0.406% before the head register waited
       for positive corrections, is at 0.055%. The coverage simulator draws other rates:
       worst 0.226% (371.8 Gb/s), 0.340 grants per cycle, in a run before that change
     - 41 s
   * - ``top_tx_cnp_effect_loaded``
     - passes: the latest grant at the old spacing came 19 cycles after the CNP (19 in the
       coverage simulator), 200 spacings checked from the limit on, 43 (40) within 8 cycles
       of it
     - 13 s
   * - ``top_tx_throughput_dcqcn_settled``
     - fails (known issue): 1.0000 grants per cycle at 1,122 bytes, 0.9529 with mixed
       lengths, in 573 single missed cycles and about ten runs of 79 or more cycles with no
       grant at all. The longest run is 524 cycles (500 in the coverage simulator), and
       5,648 QPs (5,623) were eligible by the departure rule in it
     - 27 s
   * - ``top_tx_throughput_dcqcn``
     - fails (known issue): 0.7318 grants per cycle, 11 QPs without a grant (0.7325 and 13,
       12 in the coverage simulator, before the wait for positive corrections). The
       waiting reports grow from 23,684 to 43,897 in the window and 33,987 of 43,950
       grants are charged a stale length
     - 28 s

A QP placed in a calendar slot keeps that slot when a correction arrives, which is on the
known issues list. A negative correction therefore leaves the QP waiting out the full charged
gap, which is why every QP of ``top_tx_adj_slow_class`` runs at about 162/4,194 of its rate.

``top_tx_adj_positive`` failed for another reason. A QP that shares its class falls behind
its schedule while the slow QPs take their turns, and then is granted on two consecutive
cycles. The second grant is charged 162 bytes for a 4,194-byte packet, and the QP was granted
again 7 to 12 cycles later, before its +4,032 correction had passed the schedule pipeline.
That grant was early by the correction's time, about 4,032 x 8 / Rc ns in 100 us (0.81% at
40 Gb/s). The head register now holds a QP while a positive correction for it is on its way
(interface specification, Backlog reports), and the test passes.

In ``top_tx_throughput_dcqcn`` the transport makes one report per grant and the report port
takes at most one a cycle, so the reports that wait behind the 8,192 activations never drain.
Head lengths go stale, nearly every report becomes a correction and takes one schedule slot
in four, and the grant rate settles near 0.73. The transport model sends one report per head
change, as section Backlog reports describes, and a transport that merges the waiting reports
of a QP would avoid this. The specification needs a rule here.

Correction latency
------------------

Section Backlog reports of the interface specification says when a correction takes effect.
It is applied about eight cycles after its report is accepted when nothing waits ahead of
it, never more than 52 cycles after (not counting cycles in which the schedule pipeline
issues nothing or takes a create or destroy), and a QP held in a class head register takes
it two cycles later still. ``check_tx.py`` holds every grant of a QP with a fixed interval to
that rule, with the bound of 52 + 2 cycles in ``CORRECTION_LIMIT_CYCLES``. A test names such
QPs in ``tx_expect.txt`` with a ``departures`` line. These are QPs of a static class, and
QPs of a DCQCN class with RP disabled whose Rc the test writes before their first report, so
no CNP or byte event can change it. None of these tests creates or destroys a QP while
traffic runs.

The checker rebuilds a lower bound of each departure from the rule of section Pacer. A grant
of length L gives d' = max(d, now - allowance) + L x ivl and an activation gives
max(d, now - allowance), where ivl is the interval that section Rates and intervals defines
exactly and L x ivl is truncated to 16 fraction bits. We take now four cycles before the
grant was first presented, as the soak's departure check does. Written out, d before a grant
is the largest, over every earlier grant or activation j, of the floor at j plus the steps
from j on plus the corrections that landed after j. A correction lands somewhere from the
cycle after its report to the bound. A positive correction that lands earlier can only lower
a term, and a negative one that lands later can only lower one, so each is placed where the
bound is lowest:

* a positive correction counts only for grants first presented at least 54 cycles after its
  report, and only in the terms of grants that it surely followed;
* a positive correction whose ``adj`` x I is below 128 ns, with I the interval of section
  Grants, can be overtaken by grants, so it counts only from the grant after the first one
  taken 54 or more cycles after its report, in the same terms;
* a negative correction counts for every grant presented after its report, and in the terms
  of every grant that it may have followed.

Every grant must be first presented at or after the bound. For each group of QPs the
checker prints the grants checked, the corrections reported and how many were followed by a
grant, and the least margin. A group whose corrections are never followed by a grant fails,
since the check would then test nothing. The tests that declare their QPs are
``top_tx_adj_mix``, ``top_tx_adj_negative``, ``top_tx_adj_negative_late``,
``top_tx_adj_positive``, ``top_tx_adj_slow_class``, ``top_tx_adj_slow_class_late``,
``top_tx_window_sweep``, both ``top_tx_throughput_dcqcn`` tests, the three tests below
and ``top_tx_alt_jump``.

``model_selftest_tx`` paces one QP by the rule at four rates, with corrections that land at
random within 54 cycles, reports up to 60 cycles late and grants held off at random. It
requires no early grant. It requires early grants when the checker's bound is taken as 2
cycles on the same runs, and when the paced QP drops its positive corrections. In a further
run at each rate the paced QP charges every positive correction below 128 ns in the departure
after the first grant taken 54 or more cycles after its report, the latest the rule allows,
and the selftest requires no early grant there, early grants when the same grants are held
to the rule without that case, and early grants when those corrections are never charged.
Only the 400 Gb/s run has such corrections (359 of them). A directed case at 400 Gb/s with a
+5,000-byte correction (102 ns) requires the grant that takes the correction one grant late
to pass, the same grant to fail under the older rule, and the grant after it to be the first
to fail when the correction is never charged.

To see the bound at work on the design we set it to 2 cycles and ran the checker again on
the logs of the tests in the table below. ``top_tx_adj_positive`` then fails with three
grants 3,057 to 3,660 ns early (QPs 800, 816 and 832 at cycles 10,936 to 10,940). Each came
21 to 43 cycles after +4,032 corrections of its QP whose reports had waited behind the
activations at the start of the test, so it is within the specification. The failure goes
away from a bound of 44 cycles. Every other test passes with a bound of 2 cycles, the ones
with ``+report_delay`` among them, because the block holds a QP while a positive correction
is on its way and a negative correction is counted from its report whatever the bound, so
there the bound only matters where a floor decides the departure. In another run we had the
transport send zero in place of every positive ``adj`` while it logged the real value, as a
block that loses its positive corrections would look. The checker then found 12,300 early
grants in ``top_tx_alt_class_late`` and 10,254 in ``top_tx_adj_positive``. That change to
the transport was for this run only and is not kept.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top_tx_alt_alone``, ``top_tx_alt_alone_late``
     - One QP alone in a static class at 400 Gb/s alternates 162- and 226-byte packets
       (64- and 128-byte payloads), so it is due every 1.1 to 1.5 cycles, faster than a new
       head length takes effect. The reports leave at once, or 40 cycles after the grant.
     - Window rate of sent bytes within 0.5% of 400 Gb/s over every placement of a 100 us
       window, and the departures. In the late test at least one grant must be corrected.
   * - ``top_tx_alt_class_late``
     - 32 QPs at 12.5 Gb/s in class 0 (DCQCN, RP disabled), each alternating 162- and
       4,194-byte packets, with every report 60 cycles after its grant. The next departure
       after a short packet is 104 ns away, so the long packet is charged 162 bytes and
       corrected by +4,032, and the short one after it is charged 4,194 bytes and corrected
       by -4,032.
     - Window rate of sent bytes within 0.5% of 12.5 Gb/s for every QP, the departures,
       and at least one corrected grant.

The departure check found no early grant in any test. The figures are from the team's
simulator.

.. list-table::
   :header-rows: 1

   * - test
     - grants checked
     - corrections, followed by a grant
     - least margin
   * - ``top_tx_adj_negative``
     - 26,360
     - 20,706, 20,704
     - 15.37 ns
   * - ``top_tx_adj_negative_late``
     - 26,348
     - 20,693, 20,692
     - 12.22 ns
   * - ``top_tx_adj_mix``
     - 5,346
     - 1,593, 1,592
     - 64.94 ns
   * - ``top_tx_adj_positive``
     - 10,315
     - 86, 86
     - 14.29 ns
   * - ``top_tx_adj_slow_class``
     - 36,994
     - 36,993, 36,874
     - 15.16 ns
   * - ``top_tx_adj_slow_class_late``
     - 6,780
     - 6,778, 6,660
     - 15.33 ns
   * - ``top_tx_window_sweep``
     - 101,464
     - 5,120, 5,118
     - 12.46 ns
   * - ``top_tx_throughput_dcqcn``
     - 68,192
     - 15,146, 13,308
     - 42.43 ns
   * - ``top_tx_throughput_dcqcn_settled``
     - 126,382
     - none
     - 316.06 ns
   * - ``top_tx_alt_alone``
     - 25,832
     - 12,916, 12,911
     - 267.77 ns
   * - ``top_tx_alt_alone_late``
     - 70,744
     - 35,364, 35,349
     - 258.29 ns
   * - ``top_tx_alt_class_late``
     - 10,939
     - 5,015, 4,967
     - 15.42 ns

Both ``top_tx_throughput_dcqcn`` tests fail in the simulation itself (known issues), so the
list never reaches their checker. Their figures come from running ``check_tx.py`` by hand on
their logs.

The three new tests fail on the window rate and are listed as known issues.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``top_tx_alt_alone``
     - fails (known issue): 86.13 to 86.15 Gb/s in every window, 78.5% below 400 Gb/s.
       Half of the 25,000 grants are charged the length before them.
   * - ``top_tx_alt_alone_late``
     - fails (known issue): 235.89 to 236.28 Gb/s, 41.0% below 400 Gb/s, with 34,238 of
       68,476 grants charged the length before them
   * - ``top_tx_alt_class_late``
     - fails (known issue): 10.01 to 12.88 Gb/s, every QP off by 2.73% to 19.92% (13 QPs at
       3% or less, 15 above 5%), with 4,670 grants corrected

In ``top_tx_alt_alone`` the QP is granted twice on consecutive cycles. The second grant is
charged 162 bytes because the report of the 226-byte head came one cycle earlier, and the
report after it carries +64. The QP is then not presented for about ten cycles, until the
correction has reached its departure, so it sends 388 bytes every 12 cycles. The departure
check shows every grant at least 258 ns after its bound, so it is the hold for positive
corrections (section Backlog reports) that costs the rate, not the departure rule. With the
reports 40 cycles late the QP is granted in runs of five cycles with 51 cycles between runs,
and it reaches 236 Gb/s. The specification promises the window rate with corrections, and
its own hold rule, with a correction taking about eight cycles, rules it out for this
stimulus, so the two need to be reconciled.

In ``top_tx_alt_class_late`` each QP is granted in pairs, less than 100 cycles apart, with
about 2.7 us between pairs. The long packet's grant is charged 162 bytes, so the short one is
legally due 104 ns later, before the +4,032 correction is even reported. The sent bytes
are right on average but arrive early by up to one long packet's time, which costs about
2.7% in a 100 us window. The larger errors come with 173 gaps (in 21 QPs) of about twice
the charged gap. In the one we traced (QP 1216 at cycle 155,790) a -4,032 correction that
followed a +4,032 one did not bring the QP back, and the next grant came 1,759 cycles later
instead of 894. That fits the known issue of ``top_tx_adj_slow_class``, where a negative
correction does not move a QP already placed in a calendar slot.

Destroys and corrections in a class head
----------------------------------------

Section Destroy time of the interface specification bounds a destroy: ``CMD_BUSY`` falls
at most 96 cycles after the destroy's trace record, whatever the backlog. The environment
holds every destroy of every top-level test to this bound. It takes the first record after
the ``CMD`` write that is a config record of the QP with ``created`` clear. The busy bit is
only seen by polling ``CMD_STATUS``, so a destroy fails when a sample read it busy 96 or
more cycles after the record, and a destroy with no record fails too. Every test that
destroys a QP prints how many destroys were checked and the least margin. On the RTL of the
destroy that stops no mover, ``top_tx_destroy`` and ``top_tx_destroy_loaded`` gave a least
margin of 68 cycles and the three soak seeds 58, 58 and 63. ``top_tx_destroy_granted``
fails on any grant of the QP presented more than 16 cycles after the record.

For a lone QP of a static or DCQCN class at a fixed rate, a ``latest`` line makes
``check_tx.py`` hold every grant to section Grants from the other side. It keeps *D* as the
section defines it and requires each grant by the cycle the QP became due plus 64 + 8 + 1
cycles (k is 0), with 65 cycles more for each report window (a report that changes the
length, empties the QP or carries a positive ``adj``) that ends after the due cycle. The
test reads ``TIME_LO`` and writes the cycle of its sample, and the checker takes now one
cycle early from there, so a deadline is never too early. A QP still due and not granted at
the end of the run fails as well. The test must keep ``gnt_ready_i`` high and present no CNP
request.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top_tx_destroy_corr_storm``
     - Every class (DCQCN, RP disabled) keeps one QP at 40 Gb/s in its head register. Each
       cycles through eleven lengths from 162 to 322 bytes and its reports leave 40 cycles
       after the grant, so nearly every grant is corrected. Two QPs per class at 1 Gb/s with
       4,194-byte packets wait in the calendar. A ninth QP of class 0 at 1 Gb/s is destroyed
       30,000 cycles into a run of 150,000.
     - At least 80% of the fast QPs' grants corrected, the destroy bound, a grant of every
       QP after the destroy, and the window rate of every QP over the whole run.
   * - ``top_tx_destroy_corr_storm_busy``
     - The same with two QPs per class at 80 Gb/s and eleven lengths from 162 to 202 bytes
       (``+per_class=2 +fast_gbps=80 +step=4``). They ask for 2.64 grants per cycle.
     - As above, except the fast QPs' window rates, which are checked only below 0.9 grants
       per cycle asked. Without the destroy (``+keep_victim``) the calendar QPs are within
       0.30% on the current RTL.
   * - ``top_tx_destroy_slow_class``
     - The load of ``top_tx_adj_slow_class`` with the reports 10 cycles after their grants.
       Eight QPs of class 1 at 5 Gb/s are destroyed in turn every 14,000 cycles, re-created
       and backlogged again, ten destroys in all.
     - The window rate of the 120 QPs within 0.5% and their departures.
   * - ``top_tx_head_neg_wrap``
     - One QP alone in a static class at 2 Gb/s, reported at 16,383 bytes and sending 64, so
       every report corrects its grant by -16,319 bytes (-65.3 us). The reports of its first
       five grants are held and accepted back to back 60 us after the fifth grant, 60 to
       322 us after their grants.
     - The ``latest`` check, five reports accepted in consecutive cycles.

The report delay of ``top_tx_destroy_slow_class`` is what lets the destroys show. With the
reports at once a report still meets its QP on the way back to the schedule pipeline, and the
test passed with its ten destroys (worst window 0.25%). With 10 cycles it fails as below and
passes without the destroys (``+keep_others``, worst window 0.14%). With 20 cycles the 1 Gb/s
QPs were 32.8% low with the destroys, but the 10 Gb/s QPs missed by 0.73% without them.

The load of ``top_tx_destroy_corr_storm`` does not hold a destroy up on the current RTL. With
one QP per DCQCN class kept in its head register the destroy was done within 39 cycles of its
``CMD`` write at every load we tried, up to 23,694 grants in 30,000 cycles with 96.7% of them
corrected. Two or more QPs per class, which pass through the return path after their grants,
gave destroys of 89 to 764 cycles, and only two QPs per class at 80 Gb/s held it past the
testbench's polling limit. These runs were made with the plusargs above and are not in the
list.

.. list-table::
   :header-rows: 1

   * - test
     - result on the current RTL
   * - ``top_tx_destroy_corr_storm``
     - passes: destroy done within 39 cycles of its ``CMD`` write (margin 123 cycles),
       14,880 of 14,888 fast grants corrected, window rates within 0.20% (40 Gb/s) and
       0.16% (1 Gb/s)
   * - ``top_tx_destroy_corr_storm_busy``
     - fails (known issue): one of the 16 calendar QPs at 0.503% in a 100 us window. Which
       slow QP misses depends on the phase of the rounds of the other classes
   * - ``top_tx_destroy_slow_class``
     - fails (known issue): 10 of the 120 QPs off, worst windows 16.3% low at 2 Gb/s (2 of
       32 QPs), 12.7% at 5 Gb/s (6 of 16) and 3.2% at 10 Gb/s (2 of 8), the 1 Gb/s QPs within
       0.23%, no early departure, destroys done within 59 to 89 cycles of their ``CMD``
       write (least margin 279 cycles)
   * - ``top_tx_head_neg_wrap``
     - fails (known issue): the pacer's assertion that its narrow departure matches the
       full-width model fires in every cycle from 9 cycles after the fifth report is accepted
       to the QP's next grant, which comes 65,743 cycles (197 us) after the latest cycle the
       rule allows

Length switches and destroys under load
---------------------------------------

These three tests come from the design review. The first asks whether grants that overtake
their positive corrections can make a lone QP fast over a window. The other two destroy QPs
while every other QP of the block is backlogged, once to see how long the port goes without
a grant during the destroy and once for a QP that the pacer keeps in its class head.

``top_tx_alt_jump`` sends runs of 120 packets of 162 bytes and 24 packets of 4,194 bytes in
turn, each reported at once (``+short_run=N`` and ``+long_run=N`` change the runs). The QP is
due every 1.1 cycles during a short run, and a new head length applies only some cycles
after its report, so the first grants of each long run are charged 162 bytes and corrected by
+4,032 (80.6 ns at 400 Gb/s). The window rate uses the lengths sent.

The two destroy tests build the load of ``top_tx_throughput_dcqcn`` with ``+settle`` and read
``TIME_LO`` once to place the timebase. From then on the testbench keeps *D* of section Grants
for every QP from the grants and the reports, and logs every cycle as a grant, a ready cycle
without a grant while some backlogged QP is due, a ready cycle with none due, or a cycle
without ``gnt_ready_i`` or with a CNP request. The same watch applies the grant-gap rule. A
QP counts as waiting from 64 + 4k cycles after it is due with k taken as every other
backlogged QP, which is never fewer than the rule's k, and the wait stops inside a command
window. Each command window runs from the ``CMD`` write to 64 cycles after the first
``CMD_STATUS`` read that saw the command done. A class is left out for 64 cycles after a
report that changes a length, empties a QP or carries a positive ``adj``. Note that with
8,192 QPs a QP waits 32,828 cycles before it counts, and with mixed lengths every class gets
a report that changes a length far more often than every 64 cycles. The rule therefore counts
no cycle under this load. The test still applies it and prints the count.

For ``top_tx_destroy_granted`` the fall of ``CMD_BUSY`` lies after the last ``CMD_STATUS``
read that saw it high and no later than the first that saw it low. The test polls with no
added AXI delay, so the two reads are 5 cycles apart. A grant of the destroyed QP first shown
at or after the first read that saw the command done fails. Grants taken after the ``CMD``
write, after the destroy's trace record and shown after the last busy read are printed per
destroy. Use case 4 of the requirements says that a destroyed QP is granted no further
packets, and the interface specification places that point at the fall of ``CMD_BUSY``, so
grants between the trace record and the fall are measured and not failed.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top_tx_alt_jump``
     - One QP alone in static class 3 at 400 Gb/s, 162- and 4,194-byte packets in runs of 120
       and 24, reports at once, 150,000 cycles measured.
     - At least one grant corrected, every 100 us window within 0.5%, and the departure
       check with the rule for positive corrections below 128 ns.
   * - ``top_tx_destroy_loaded``
     - 8,192 QPs over the 8 DCQCN classes at 2.1 to 3.65 times their fair share, 162 to
       4,194 bytes mixed in every QP with reports in time. 24 QPs of all classes are
       destroyed one at a time, 4,000 to 7,000 cycles apart (``+destroys=N``).
     - The destroy bound, the grant-gap rule, and a grant of every QP left in the 20,000
       cycles after the last destroy. Grants per ready cycle and the longest run without a
       grant while a QP is due are printed for each destroy's command window and for the
       2,000 cycles before and after it.
   * - ``top_tx_destroy_granted``
     - The same load on classes 0 to 6 (8,191 QPs). QP 8191 is alone in static class 7 at
       400 Gb/s with 162-byte packets, so it stays in its class head. It is destroyed 3,000
       to 4,000 cycles after it is backlogged, then re-created, four times.
     - The QP granted in the 1,000 cycles before each destroy, the destroy bound, and no
       grant of the QP shown from the first read that saw the destroy done. The
       transport model also fails any grant of a QP that is no longer created.

.. list-table::
   :header-rows: 1

   * - test
     - result on the current RTL
   * - ``top_tx_alt_jump``
     - passes: 174 of 26,944 grants corrected over 187 switches, one per switch, windows
       399.90 to 400.08 Gb/s (worst 0.026%), least departure margin 12.17 ns
   * - ``top_tx_destroy_loaded``
     - passes: destroys done within 644 cycles of their ``CMD`` write (least margin 15,832
       cycles), no cycle counted by the grant-gap rule. Inside the command windows 0.16 to
       0.71 grants per ready cycle and runs without a grant while QPs were due of 26 to
       584 cycles. In the 2,000 cycles after each window at least 1,898 grants and no such
       run over 1 cycle
   * - ``top_tx_destroy_granted``
     - passes: 498 to 577 grants of the QP in the 1,000 cycles before each destroy, 72
       grants after the ``CMD`` writes and 51 after the trace records (6 to 17 per destroy),
       none shown after the last busy read

Of the 24 destroys of ``top_tx_destroy_loaded``, 21 were seen done 94 to 109 cycles after
their ``CMD`` write and held the port back for runs of 26 to 46 cycles. The other three took
up to 214, 324 and 644 cycles, with runs of 149, 155 and 584 cycles. The bound of section
Destroy time is 16,480 cycles at this load and the grant-gap rule does not count inside a
command window, so the specification allows these runs. The results were taken with
``nice -n 10 python3 dv/run_tests.py -j 2`` and the test names above.

Report contract
---------------

The transport model keeps the report contract of section Backlog reports when a test asks
for it: each report that follows a grant is due a set number of cycles after the grant, and
it goes ahead of other QPs' activations. The model measures every report's latency without
the cycles in which ``bl_ready_o`` is low, and a test whose transport leaves the contract
fails, because it would prove nothing. The model also writes the bytes it really sent for
each grant (``sent.txt``) and marks the reports still owed at the end and those lost at a
reset or dropped with a destroyed QP.

Every transmit test that runs the TX check then gets two checks of its own. Per QP, the bytes
charged plus the sum of ``adj`` must equal the bytes sent, so every correction reached the
port exactly once (QPs with reports owed or lost are left out and counted). A grant first
shown six or more cycles after a report must carry that report's length or a newer one. The
second check fails the tests in which the block shows older lengths (see the README's known
issues), so those tests count it as a figure and run every other check, and the tests named
``_lengths`` run the same loads with the length rule checked.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result on the current RTL
   * - ``top_tx_alt_lone_late_12g5``, ``_50g``, ``_100g``
     - one QP alone in a static class at 12.5, 50 or 100 Gb/s, 162 and 4,194-byte packets
       alternating, reports 60 cycles after their grants, every 100 us window within 0.5%
     - known issues: worst window 2.72%, 2.72% and 2.38%
   * - ``top_tx_alt_lone_400g_late``
     - the same at 400 Gb/s with reports 40 cycles late
     - known issue: worst window 1.88%
   * - ``top_tx_slow_class_true_late``
     - the 120 QPs of ``top_tx_adj_slow_class`` with true constant lengths and reports 40
       cycles late
     - passes: every QP within 0.039%
   * - ``top_tx_alt_class_burst``
     - the load of ``top_tx_alt_class_late`` while another class activates 100 QPs at once
     - known issue: every QP 29.3% to 31.9% off
   * - ``top_tx_destroy_paused_recreate``
     - a QP in an eligible list of a paused class and one in a calendar slot destroyed and
       created again at once in another class and reported backlogged
     - passes: ``CMD_BUSY`` low 23 to 28 cycles after the trace record, no grant of a
       destroyed QP after it, both re-created QPs within 0.12% of their rate, no QP of the
       paused class lost
   * - ``top_tx_destroy_paused``
     - class 3 paused with 64 QPs backlogged, one of them destroyed and created again in
       class 0 in each of six rounds
     - passes: 58 of 58 class-3 QPs granted after the release
   * - ``top_tx_arb_lone_slow``
     - the checks of ``top_tx_arb_pause`` with a lone 1 Gb/s QP with 4 KB packets in the
       heaviest class, which may be prompt, and a count of cycles without a grant while an
       unpaused class is backlogged. Every class is paused while its QPs are activated,
       because the reports owed for grants go ahead of activations, and once one class is
       granted in every cycle the later classes would otherwise get no head.
     - passes: longest waits 4,715 to 8,108 cycles against bounds of 6,669 to 13,091 with
       the prompt limit of two quanta, no cycle without a grant, whole-round errors at most
       4,136 bytes against 4,193. In the simulator that counts coverage, run before the
       limit changed, the waits are 4,589 to 8,889 cycles, no cycle is idle and the error
       is at most 4,174 bytes.

Window rate under late reports
------------------------------

These tests live in ``dv/tb/vg_tx_rate_tests.svh``. They hold every 100 us window of each
measured QP to 0.5% of its rate, as section Window rate of the interface specification
asks, and give no allowance for corrections that are charged after a window's end. The
bytes of each grant are those the transport sent for it (a ``rate_sent`` line, which reads
``sent.txt``), so a grant charged a stale length counts for the packet that really went out.
The classes are in DCQCN mode with RP on, K = T = 4,095 us, B = 2^26 - 1 and no CNP, so no
rate event moves Rc, and each lone-QP test reads Rc back at the end. A lone QP is also
held to the grant-gap rule through a ``latest`` line.

The transport holds each report ``report_delay`` plus a random 0 to ``report_delay_spread``
cycles after its grant and keeps the report contract, so a delay of N cycles means the
report is accepted N + 1 cycles after the grant. A test can seed the transport's own random
numbers (``reseed``), which lets ``top_tx_rate_alt_random_12g5_seeds`` run 16 seeds one
after another in one simulation. Each seed backlogs the QP afresh, runs 120,000 cycles, lets
the QP drain and rests 2,000 cycles, and its windows are checked on their own.

In the busy-class tests the 80 Gb/s QPs ask for about 1.3 grants per cycle (4 classes) or
2.6 (8 classes), so the port cannot give them their rate and only the 1 Gb/s QPs are held to
the window rule. The grant-gap rule is applied with the port watch of
``top_tx_destroy_loaded``. Note that every class gets a report that changes a length far
more often than every 64 cycles, so the rule counts no cycle under this load. Grants are held for 2,000 cycles
after the QPs are backlogged, until the activations have left the report queue. From then
on no QP empties and no command runs, yet the block refuses reports behind corrections. At one grant per cycle a refused report is never made up, so with two or three slow
QPs in each of 8 classes the reports run up to 109 cycles behind their grants. The busy tests
print this, and ``top_tx_report_ready_busy`` fails on it.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result on the current RTL
   * - ``top_tx_rate_alt_random_12g5``
     - proof configuration, one QP alone in a DCQCN class at 12.5 Gb/s, 162 and 4,194-byte
       packets alternating, each report 0 to 60 cycles after its grant at random, 200,000
       cycles from the activation
     - known issue: windows 12.17 to 12.84 Gb/s, worst 2.73%, 121 grants corrected, no
       early departure, every grant at least 126 cycles inside the grant-gap rule
   * - ``top_tx_rate_alt_random_12g5_seeds``
     - the same on seeds 1 to 16 in one simulation, 120,000 cycles each
     - known issue: worst window per seed 2.72% or 2.73% on ten seeds, 2.89% to 2.91% on
       seeds 1, 4, 7, 9 and 12, and 5.31% low on seed 2
   * - ``top_tx_rate_alt_random_50g``, ``_100g``
     - the same at 50 and 100 Gb/s
     - known issues: worst windows 3.26% and 2.91%
   * - ``top_tx_rate_alt_random_400g``
     - the same at 400 Gb/s with reports 0 to 40 cycles after their grants
     - known issue: worst window 1.94%
   * - ``top_tx_rate_alt_gap_below_latency_100g``
     - the same at 100 Gb/s, where the mean gap is 58 cycles, with reports 40 to 64 cycles
       after their grants
     - known issue: worst window 3.25%
   * - ``top_tx_rate_alt_shared_class``
     - proof configuration, the 12.5 Gb/s QP of ``top_tx_rate_alt_random_12g5`` in one class
       with QPs at 25 and 50 Gb/s (1,122 bytes) and 100 Gb/s (4,194 bytes), every report 0
       to 60 cycles late
     - known issue: the alternating QP 2.77% off, the other three within 0.25%
   * - ``top_tx_rate_slow_busy_8x1``, ``_8x2``, ``_8x3``
     - two QPs at 80 Gb/s with eleven lengths from 162 to 202 bytes and one, two or three
       QPs at 1 Gb/s with 4,194-byte packets in each of 8 classes, reports 40 cycles late,
       150,000 cycles
     - ``_8x2`` passes. ``_8x1`` and ``_8x3`` fail (known issues), worst windows 0.774% and
       0.602%. Which QP misses depends on the phase of the rounds (design review, row 43)
   * - ``top_tx_rate_slow_busy_4x1``, ``_4x2``, ``_4x3``
     - the same in 4 classes
     - pass: slow QPs within 0.39%, 0.33% and 0.23%
   * - ``top_tx_report_ready_busy``
     - the load of ``top_tx_rate_slow_busy_8x2``, failing on any cycle in which a report is
       refused while no QP has emptied and no command runs
     - known issue: 307 such cycles. Section Backlog reports now lets ``bl_ready_o`` fall
       behind reports with non-zero ``adj`` too, which the fast QPs send, and the check has not
       been rewritten to that rule
   * - ``top_tx_rate_corr_odd_200g``
     - proof configuration, 200 Gb/s, QP 0 alone in class 0 and QPs 1 and 2 in class 1,
       1,122-byte packets with one in eight at random of 162 to 4,194 bytes, reports 60
       cycles late, so grants are taken while reports are owed. At least 20 positive and
       20 negative corrections of each QP, the balance of charges and the departures with
       the corrections.
     - known issue: QP 0 within 0.25%, QPs 1 and 2 at 1.37% and 2.77%. 6,874 grants
       corrected, every correction balanced and followed by a grant, no early departure

On seed 2 the QP is granted in three consecutive cycles just after its activation, each
grant charged 162 bytes (the allowance of 256 ns lets three through), while the transport
sends 162, 4,194 and 162 bytes. The corrections of +4,032 follow, and the next grants are spaced for
all of it, so the window that starts at the fifth grant holds 11.84 Gb/s. Which seed meets
this depends on where its run falls against the timebase, so it moves when the test's own
timing changes.

Slow QPs at every phase of the rounds
-------------------------------------

A 1 Gb/s QP with 4,194-byte packets is due every 11,170 cycles or so, and a 100 us window
holds only three of its grants. The window rule therefore leaves it about 335 ns of grant
jitter over the two gaps in a window. Beside eight busy classes a round of the other classes
takes about 180 cycles (540 ns), so whether a slow QP makes its window depends on where its
due times fall in the rounds, and a test at one fixed phase passes or fails by chance. The
``top_tx_rate_slow_busy_phase_*`` tests (``dv/tb/vg_tx_phase_tests.svh``) move the slow QPs
through the phases on purpose.

Each test runs the load of ``top_tx_rate_slow_busy_8x2``: two QPs per class at 80 Gb/s cycling
through eleven lengths from 162 to 202 bytes, one to three slow QPs per class, reports 40
cycles after their grants, all eight classes in DCQCN mode with fixed rates. The fast QPs are
made backlogged and released first. The slow QPs are activated ``+offset`` cycles after that
release, each ``+stagger`` cycles after the one before it. With ``+slow_mbps`` slow QP *i* runs
at entry *i* mod *n* of the list, and the tests use 1.00, 1.01 and 1.02 Gb/s. A 1% difference
moves two slow QPs about 110 cycles against each other per gap, so over the 600,000 measured
cycles every pair passes through each other's rounds many times. We use rates above 1 Gb/s
only, since the rule starts there. ``+weights`` sets the DRR weights of the classes.

At one grant per cycle the reports owed for grants never run out, and the transport sends
them ahead of activations, so an activation queued after the release would wait for ever. The
tests set the transport's ``activations_first``, which sends a due activation ahead of them.

Every 100 us window of every slow QP is held to 0.5% by the TX check (``rate_sent`` lines), as
are the grant-gap rule and the departure bound. At 80 Gb/s the fast QPs ask for 2.64 grants
per cycle, so no design can give them their rate and their windows are only printed. In
``_fit_drift_8x2`` they run at 25 Gb/s (0.82 grants per cycle) and are held to 0.5% as well.
Rc of every QP is read back at the end.

With ``+lateness`` the test times every slow grant of the run against two departures worked
out from the grant log: the reference departure *D* of section Grants of the interface
specification, and the pacer's *d* of section Pacer with the class allowance and the
reciprocal's interval. The lateness is the grant cycle less the first cycle whose timebase has
passed the end of the slot that holds the departure. *D* restarts at every late grant, so most
grants come before it and its figure says little about the window. Lateness against *d* is
what costs a window its rate once it passes the 256 ns allowance.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result on the current RTL
   * - ``_offset_0``, ``_offset_59``, ``_offset_131``
     - two slow QPs per class, all activated 0, 59 or 131 cycles after the release
     - fail: worst 0.774%, 0.539% and 0.668%
   * - ``_stagger_37``
     - two slow QPs per class, activated 37 cycles apart
     - fails: worst 1.151%
   * - ``_stagger_29_8x3``
     - three slow QPs per class, from 5,591 cycles after the release, 29 cycles apart
     - fails: worst 1.134%
   * - ``_drift_8x1``, ``_drift_8x2``, ``_drift_8x3``
     - one, two or three slow QPs per class at 1.00, 1.01 and 1.02 Gb/s
     - fail: worst 0.835%, 0.632% and 0.648%
   * - ``_weights_8x2``, ``_weights_drift_8x3``
     - weights 1 to 8 for classes 0 to 7, with two slow QPs per class, or three drifting
     - fail: worst 1.517% and 2.164%
   * - ``_fit_drift_8x2``
     - as ``_drift_8x2`` with the fast QPs at 25 Gb/s
     - passes: slow QPs within 0.14%, fast QPs within 0.28%
   * - ``_lateness``
     - as ``_drift_8x2`` with the slow QPs activated 3,001 cycles after the release, and
       ``+lateness``
     - fails: worst 0.593%

The SystemVerilog checks pass in every run, so each failure above is a window and nothing
else. A window can miss high as well as low: a grant up to 256 ns late keeps *d* where it was,
so the window that starts at it is short. With weights 1 to 8 the classes of weight 1 wait
longest, and a probe of ``_weights_8x2`` with ``+lateness`` found 35% of slow grants more than
256 ns after *d*, worst 1,111 ns. Note that the service bound of section Arbitration allows
far more than 335 ns here: a weight-1 class with a 4,194-byte head needs two visits, so beside
seven classes of weight 1 ``W_c`` is 378 cycles (1.1 us) without prompt classes.

With the pacer's prompt target leaving every take of the cycle of the push uncounted, all
twelve passed in the default simulator. The worst slow-QP windows were 0.062%,
0.082% and 0.103% in ``_drift_8x1``, ``_8x2`` and ``_8x3``, 0.162% to 0.180% in the three
offset tests, 0.090% and 0.098% in the stagger tests, 0.082% and 0.062% with weights, 0.048%
in ``_fit_drift_8x2`` (fast QPs included), and
0.064% in ``_lateness``, whose slow grants came at most 69.1 ns after *d*. That variant
broke the turn rule under load, and the RTL now leaves only a kept head's take uncounted.
On it ``_drift_8x1`` passes at 0.055%, and ``_offset_0`` and ``_offset_59`` pass. Before that
target was mended, ``_drift_8x1`` failed at 0.539% on QP 4124. Its grant at cycle 93,574 came
65 cycles after the QP reached the head of class 6, because a kept fast QP of the class was
granted again in the cycle of the push and that take was counted off the target, so the
count was set to zero and the QP waited for the class's turn. The next gap was then 11,113 cycles
against about 11,173.

Prompt classes beside busy classes
----------------------------------

Section Arbitration of the interface specification now serves a class ahead of the round when
it holds a QP that waited for its departure (a prompt class), so that a slow QP beside busy
classes meets the window rule at every phase of the rounds. The ``top_tx_prompt_*`` tests
(``dv/tb/vg_tx_prompt_tests.svh``) hold the paced QPs of such loads to the window rule. The
busy QPs are made backlogged and released first, and the paced QPs are activated after them,
a random 0 to 500 cycles apart. Busy QPs draw each packet length at random, so the second
seed of a test is a second draw. Rc of every QP is set by a context write and read back at the
end, the DCQCN classes have K = T = 4,095 us, and ``gnt_ready_i`` stays high. Every 100 us
window of every paced QP over 600,000 cycles is held to 0.5% (``rate_sent`` lines), with the
grant-gap rule and the departure bound as in the phase tests. The test prints what each class
was granted, so that a window below its rate can be told from a class that got less.

Random lengths make nearly every report of a busy QP carry a correction, and the block
refuses reports behind them. In the loads of eight busy classes the reports therefore run up
to about 7,500 cycles behind their grants by the end of the run. The paced QPs keep one
length and owe no correction, so this does not touch their charges. In the heavy loads
they stay within 44 cycles.

``top_tx_prompt_slow_busy`` and ``_2`` run eight DCQCN classes of weight 1, each with two
busy QPs at 80 Gb/s (162 to 202 bytes) and two paced QPs at 1.00, 1.01 or 1.02 Gb/s with
4,194-byte packets, reports 40 cycles after their grants. Each class is granted about 62 Gb/s,
against the 2 Gb/s its paced QPs ask.

``top_tx_prompt_heavy`` puts one 1 Gb/s QP with 4,194-byte packets alone in class 0 (weight
1) beside classes 6 and 7, which are unlimited, of weight 255, and hold one QP each with 162-
to 546-byte packets. In a trial with three DCQCN QPs at 400 Gb/s in each busy class, half the
visits of the busy classes ended within 20 grants, which is why they are unlimited here. Each
visit of class 6 or 7 lasts about 2,950 cycles, a round about 5,900 cycles (17.7 us), and
class 0 is credited 4,096 bytes per round, about 1.85 Gb/s. ``_fast_paced`` adds a 10 Gb/s
QP with 4,194-byte packets alone in class 1 (weight 16) and a 100 Gb/s QP with 1,122-byte
packets alone in class 2 (weight 128).

Every paced QP must ask clearly less than its class's share by weight, or no round robin by
weight could meet its window rate. The port takes a grant in every cycle, which is about
944 Gb/s at the busy lengths (each busy class was granted about 471 Gb/s). The grants of
the paced QPs stretch the round to about 5,980 cycles (18.0 us), and a round credits
4,096 bytes per unit of weight, about 1.82 Gb/s. Classes 0, 1 and 2 are therefore credited
about 1.8, 29 and 233 Gb/s, against the 1, 10 and 100 Gb/s their QPs ask, so each asks half
its share or less on this port. On a port that carried only a 400 Gb/s line the weights out
of 655 would give classes 1 and 2 only 9.8 and 78 Gb/s, and this load would not apply.

A paced QP is shown only when it is due and is then taken at once, so its class seldom has a
head at its visit and is served almost only by prompt grants. They stop once its deficit is
two quanta below zero (section Arbitration), and a visit that finds no head credits it to
zero at most. Over many rounds a paced class therefore gets its quantum per round at most,
which is its share by weight, and within one round it can take up to two quanta and one
packet. Class 2 needs about 225,000 bytes per round here against a quantum of 524,288.

``top_tx_prompt_weights`` gives classes 0 to 7 the weights 1 to 8 in a random order, each
class with two busy QPs at 80 Gb/s and two paced QPs at random rates from 1 to 5 Gb/s with
4,194-byte packets. Each report leaves a random 0 to 60 cycles after its grant. Every class
is granted 52 Gb/s or more, against at most 7.7 Gb/s that its paced QPs ask.

Prompt grants and the new bounds
--------------------------------

A class that holds a QP which waited for its departure is prompt, and its head goes ahead of
the round while its deficit is above minus two of its quanta (-2 x ``weight`` x 4,096
bytes, section Arbitration of the interface specification). The ``top_tx_bound_*`` tests in
``dv/tb/vg_tx_bound_tests.svh`` hold the ports to the bounds that come with this: the byte
share bound over whole rounds with its widening by two quanta, the upper half of that bound for a class that keeps a debt while it has
no head, the service bound ``W_c`` with its prompt term, and the grant of a lone slow QP at
every phase of the round. All the checks run inside the simulation, and none of these tests
has a post-step.

The ports do not show which grants were prompt. When every class is backlogged and none is
in debt at its visit, the round robin never puts one grant of a class between two grants of
another class. Only a prompt grant does that, or a visit that a class in debt ends without a
grant, and only prompt grants make debts. The tests count these grants and print them per
class, and the share and service tests fail when there are none, because the load would then
not have tried the new rule. The count says that prompt grants were made, not how many. A
prompt grant that falls between two visits looks like an ordinary one.

Rounds are counted in two ways. In the debt and timing tests only one class can be prompt,
and a round starts at each visit of a busy class, as in ``top_tx_arb_pause``. A visit starts
at a grant of that class whose last grant among the busy classes was of another class. Grants
of the prompt class are skipped in that search, so a prompt grant inside a visit does not
split it. Where every class can be prompt, a marker class of weight 1 sends 4,096-byte packets. Each of
its visits credits 4,096 to a deficit of zero and ends with one grant, and an unlimited class
never waits for a departure, so it is never prompt. Each marker grant then opens one round.
A prompt grant can come between the decision that selects the marker and the marker's grant,
so the spans are cut a cycle or two after the decisions of section Byte share bound. This
does not change the bound, because it rests on the deficits at both ends, and a class's
deficit outside its own visit lies between -(2 x ``q_c`` + ``L_c`` - 1) and 0 in any cycle.

The error of a class over the span from round *a* to round *b* is E(*b*) - E(*a*), where
E(*k*) is the bytes of the class up to round *k* less *k* x weight x 4,096. The worst span
both ways is found in one pass with a running minimum and maximum of E, so every span of
whole rounds is checked.

For the debt test only the upper half of the bound can be derived, because the class loses its
head after every grant. A class with no head is credited at most once per round and never
above zero, it loses only a positive deficit, and its deficit never falls below -(2 x 4,096
+ 4,194 - 1) at weight 1. Its bytes over R whole rounds are therefore at most R x 4,096 +
12,385. An arbiter
that clears the debt when the head goes away gives the class a prompt grant at every
departure, one grant of 4,194 bytes every 56 cycles or so, which passes that limit within
the first round. We cannot plant that fault in the RTL from the ports, so the reference model
stands in for it. ``dv/model/vgmodel/prompt.py`` is a grant-level model of the prompt rules
without fill-ins, and ``model_selftest_prompt`` runs the load of the debt test through it
for 9 whole rounds with the same round search and span check. With the debt kept class 0 is
at most 882 bytes over its quanta, and with the debt cleared it is 13,237,146 bytes over, so
the check fails as it should. The self-test also replays the example of section Arbitration.

The timing test follows the pacer's departure *d* from the grant log as in section Pacer. The
first grant is taken to follow an activation that set *d* to now less the allowance, and each
grant moves it to max(*d*, now - ``allowance_ns``) + L x ``ivl`` with the reciprocal's
interval. The lateness of a grant is the cycle it is first shown less the first cycle whose
timebase has passed the end of the 16 ns slot holding *d*. With the QP alone at the port this
is the pacer's own delay, and on the current RTL it is -1 to 0 cycles over 22 grants. The
slack of 4 cycles above the lone figure is our own margin for the pacer under load and for
the registered prompt flag, not a figure of the specification. A grant that waits for its
class's turn misses it by most of a round of the busy classes (50 cycles at weight 1). The
specification's own figure is checked as well: section Pacer gives ``allowance_ns`` after *d*
for a class whose head the arbiter takes at once, and a prompt class's head is taken one
cycle after it is shown. Each due cycle is placed in the round of the busy classes between
the two visits of class 1 around it, and every eighth of the round must be reached.

.. list-table::
   :header-rows: 1

   * - test
     - result on the RTL before the prompt classes
   * - ``top_tx_prompt_slow_busy``
     - fails: 9 of 16 paced QPs over 0.5%, worst 1.037% low (QP 891, class 7), windows
       from 1.04% below to 0.65% above Rc
   * - ``top_tx_prompt_slow_busy_2``
     - fails: 10 of 16 over 0.5%, worst 1.072% low (QP 190, class 0)
   * - ``top_tx_prompt_heavy``
     - fails: every window of the 1 Gb/s QP 4.64% to 5.71% low
   * - ``top_tx_prompt_heavy_fast_paced``
     - fails (with the earlier fast QPs of 10 and 100 Gb/s): the 1, 10 and 100 Gb/s QPs
       get 0.95, 1.88 and 1.51 Gb/s, worst windows 5.85%, 81.15% and 98.49% low
   * - ``top_tx_prompt_weights``
     - fails: all 16 paced QPs over 0.5%, worst 1.444% low (QP 690, class 5 of weight 8)

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top_tx_bound_share_prompt``
     - Classes 0 to 3 in DCQCN mode with weights 1, 2, 3 and 8. Each holds three QPs at
       400 Gb/s with 162-byte packets, always behind their departures, and paced QPs with
       4,194-byte packets that together ask for 75% of the class's byte share (82, 164 and
       246 Gb/s, and three QPs of 219 Gb/s in class 3, from the round's length at that mix).
       Class 4 is the unlimited marker with four QPs. 300,000 cycles are measured after
       20,000.
     - Over every span of whole rounds each of classes 0 to 3 gets R x weight x 4,096 bytes
       within two quanta and 4,193 bytes either way (12,385, 20,577, 28,769 and 69,729
       bytes), and the marker, which cannot be prompt, within 4,095. No grant is longer than
       the longest head of its class. At least one grant inside another class's
       run.
   * - ``top_tx_bound_debt_headless``
     - Class 0 in DCQCN mode with weight 1 holds one QP at 200 Gb/s with 4,194-byte packets.
       Classes 1 to 3 are unlimited with weight 255 and hold four QPs each with 162-byte
       packets. 3,000,000 cycles (about 154 rounds) are measured after 40,000.
     - Class 0 gets at most R x 4,096 + 12,385 bytes over every span of R whole rounds,
       counted at the visits of class 1. Classes 1 to 3 cannot be prompt and are held to the
       byte share bound without prompt grants, 161 bytes either way. The rate of class 0 is
       printed.
   * - ``top_tx_bound_service_prompt``, ``_ready``
     - Eight DCQCN classes of weight 1, each with three QPs at 400 Gb/s and two at 1.0 and
       1.3 Gb/s, all with 162-byte packets, for 300,000 cycles after 20,000. In ``_ready``
       ``gnt_ready_i`` is high in 75% of cycles.
     - No class goes more than ``W_c`` = 1,995 counted cycles without a grant, the example of
       section Service bound, counting cycles with ``gnt_ready_i`` high and no CNP request
       presented. The ports do not show the prompt grants, so ``D_c`` is taken as two quanta and
       every other class as prompt, the largest ``W_c`` the formula gives here. At least one
       grant inside another class's run.
   * - ``top_tx_bound_prompt_timing``, ``_weight_4``
     - The example of section Arbitration: class 0 in DCQCN mode with weight 2 holds one QP
       at 1 Gb/s with 4,194-byte packets, alone for 250,000 cycles. Classes 1 and 2 are
       unlimited with weight 1 (4 in ``_weight_4``) and then hold four QPs each with
       162-byte packets for 800,000 cycles.
     - Every grant of the QP beside the busy classes is first shown no more than 4 cycles
       later than the latest lateness seen alone, and no later than ``allowance_ns`` after
       *d* plus one cycle. Due cycles in every eighth of the round.

These figures are from the default simulator in the local run of ``.ci/run`` on commit
948c680, whose RTL is that of commit 94cd0c5: the arbiter with the prompt limit of two
quanta, its limit bit from the registered deficit and the prompt charge taken off each
round's credit, and the pacer's prompt count armed at the prefetch queue.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``top_tx_bound_share_prompt``
     - passes: over 2,937 whole rounds the classes of weight 1, 2, 3 and 8 are within
       4,840, 3,106, 4,188 and 4,192 bytes of their quanta (bounds 12,385, 20,577, 28,769
       and 69,729), the marker exactly on them, and 10,279, 20,888, 11,364 and 33,278 of
       their grants fall inside another class's run
   * - ``top_tx_bound_debt_headless``
     - passes: class 0 gets 151 grants in 154 rounds (0.566 Gb/s), -4,096 to +4,136 bytes off
       its quantum, and the heavy classes are within 156 bytes of the bound's 161
   * - ``top_tx_bound_service_prompt``, ``_ready``
     - pass: the longest waits are 177 to 223 counted cycles (181 to 224 in ``_ready``)
       against 1,995, with thousands of grants per class inside another class's run
   * - ``top_tx_bound_prompt_timing``, ``_weight_4``
     - pass: alone the grants are shown -1 to 0 cycles after the end of the slot, beside the
       busy classes 1 to 4 (2 to 4 at weight 4), none later than the allowance, and due
       cycles fall in every eighth of the round (8 to 12 in each)

The window-rate tests of the prompt loads, in the same run:

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``top_tx_prompt_slow_busy``, ``_2``
     - pass: worst window of the paced QPs 0.071% and 0.064% (1.037% and 1.072% low before
       prompt grants)
   * - ``top_tx_prompt_heavy``
     - passes: every window of the 1 Gb/s QP within 0.008% (4.64% to 5.71% low before)
   * - ``top_tx_prompt_heavy_fast_paced``
     - passes: worst window 0.021% (the 10 and 100 Gb/s QPs were 81.2% and 98.5% low before
       prompt grants, and stayed far low with a fixed limit of 8,192 bytes)
   * - ``top_tx_prompt_weights``
     - passes: worst window 0.050% (1.444% before)

Slow QPs over drawn phases
--------------------------

The phase tests place the slow QPs at a few chosen offsets of the rounds. The
``top_tx_slow_sweep_*`` tests (``dv/tb/vg_tx_slow_sweep_tests.svh``) let the seed draw the
phase instead, and hold the byte share bound of every class in the same run. Classes 0 to 6
are busy DCQCN classes, each with two QPs at 80 Gb/s and up to two slow QPs, and reports leave
40 cycles after their grants. Class 7 is an unlimited marker of weight 1 with four QPs of
4,096-byte packets, as in ``top_tx_bound_share_prompt``, so each round holds exactly one
marker grant and the spans of whole rounds are cut there. The marker takes the place of the
eighth busy class, and a round is about 160 cycles instead of 180. We measure 600,000 cycles
once the slow QPs have settled.

The seed draws one length from 162 to 202 bytes for each busy QP, the offset of the first
slow activation within one period of a slow QP, and gaps of 1 to 501 cycles between the
activations that follow. A busy QP keeps its length for the whole run. In the first trial
every busy packet drew its length, as in the prompt tests, and each busy class got only about
59% of its quantum per round beside the marker. A report that changes the head's length holds
the class head for a few cycles (Pacer unit document, section Runs without a grant), a class
that loses its head loses its positive deficit, and the byte share bound says nothing about
such intervals. The ``_mix`` tests run that load as the phase tests do, with all eight classes
busy, a new length at every busy packet and no marker, and hold only the windows.

A class is given slow QPs only while they ask for at most half of its byte share at the busy
lengths, because no round robin by weight can give a QP more than its class is credited. With
weights of 1 to 255 a class of weight 1 is credited well under 1 Gb/s and gets none. The test
prints each class's share and what its slow QPs ask. The weighted loads run the busy QPs at
400 Gb/s, because at 80 Gb/s the QPs of a class of weight 255 would catch up with their
departures during its long visits, and their class would no longer be backlogged.

Every 100 us window of every slow QP is held to 0.5% (``rate_sent`` lines), with the grant-gap
rule and the departure bound as in the phase tests. The TX check prints the first and last
grant of each QP's worst window. The test writes the lateness of every slow grant against the
pacer's *d* to ``lateness.txt`` (the phase test does the same under ``+lateness``), and the
check adds it to those two grants. Over every span of whole rounds each busy class must get
R x weight x 4,096 bytes within two quanta and its longest packet less one byte, the marker
within 4,095, and some grant must fall inside another class's run.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``top_tx_slow_sweep_seed_1`` to ``_12``
     - two 1 Gb/s QPs with 4,194-byte packets in each busy class of weight 1, seeds 261 to 272
   * - ``_drift_105``, ``_drift_105_2``
     - the same with the slow QPs at 1.00, 1.01, 1.02, 1.03, 1.04 and 1.05 Gb/s in turn
   * - ``_2g_5g_10g``
     - three slow QPs per class at 2, 5 and 10 Gb/s
   * - ``_64b_drift_105``, ``_64b_2g_5g_10g``
     - as ``_drift_105`` and ``_2g_5g_10g`` with 162-byte packets (64-byte payloads)
   * - ``_64b_5g``
     - one 5 Gb/s QP with 162-byte packets per class
   * - ``_weights_spread``, ``_2``
     - weights 1, 2, 8, 32, 96, 160 and 255 in an order drawn by the seed, busy QPs at
       400 Gb/s, slow QPs at 1.00 to 1.05 Gb/s where their class has room
   * - ``_weights_random``, ``_2``
     - the same with each weight drawn from 1 to 255
   * - ``_mix_seed_1`` to ``_8``
     - eight busy classes of weight 1 whose busy packets each draw a length from 162 to 202
       bytes, two 1 Gb/s slow QPs per class, no marker, windows only

These results are from the default simulator on the RTL of commit 94cd0c5. Each test ran
in 57 to 132 s of wall time with two simulations at a time on a shared machine, so every one
is well inside ten minutes.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - ``_seed_1`` to ``_12``
     - pass: worst window 0.044% to 0.055%, lateness at most 57 ns, every busy class within
       5,266 bytes of its quanta over 3,775 to 4,010 whole rounds (bound 12,385), and the
       marker exactly on them
   * - ``_drift_105``, ``_2``
     - pass: worst window 0.044%, busy classes within 9,086 bytes (bound 12,385)
   * - ``_2g_5g_10g``
     - passes: worst window 0.033% (the 10 Gb/s QPs need one grant in about seven rounds),
       busy classes within 5,723 bytes
   * - ``_64b_drift_105``
     - passes: worst window 0.032%, busy classes within 1,253 bytes (bound about 8,390)
   * - ``_64b_2g_5g_10g``
     - fails (known issue): the 2 Gb/s QPs are within 0.04%, but the 5 and 10 Gb/s QPs get
       3.0 to 3.3 and 4.1 to 4.5 Gb/s in their worst windows (worst 59.48% low, QP 4102 at
       10 Gb/s in class 0), and 57,863 of 94,712 slow grants come more than 256 ns after
       *d*. Every class is within 1,061 bytes of its quanta
   * - ``_64b_5g``
     - fails (known issue): no grant falls inside another class's run, and each 5 Gb/s QP
       is granted once a round, 2.754 Gb/s in every window (44.92% low, from the TX check
       run by hand, since the runner skips it after a failed simulation). Every slow grant
       is more than 256 ns after *d* (worst 477.5 ns), and every class within 200 bytes of
       its quanta
   * - ``_weights_spread``, ``_2``
     - pass: worst window 0.044% with slow QPs in the classes of weight 8 and up, every class
       within 4,758 bytes of its quanta over 47 rounds
   * - ``_weights_random``, ``_2``
     - pass: worst window 0.044% (weights 45 to 222 in the first), every class within
       9,259 bytes over 27 and 32 rounds
   * - ``_mix_seed_1`` to ``_8``
     - all eight pass on the current RTL. Before the prompt count's last change
       ``_mix_seed_2`` and ``_mix_seed_8`` failed: QP 4128 at 0.738% low, and QP 4129 at
       0.941% low, both in class 7, each in a window of two grants whose second came 300.3
       and 351.3 ns after *d*

Where the windows pass, no slow grant came more than 66 ns after *d*, and at weight 1 the
byte share error stayed within 43% of its bound (73% with the drifting rates). A slow QP
with 162-byte packets holds its rate at 2 Gb/s, about 0.7 grants per round of its class, and
falls far behind at 5 and 10 Gb/s, which need about 1.9 and 3.7 grants per round. With a new
busy length at every packet, two of the eight draws made a 1 Gb/s QP of class 7 more than
256 ns late once on the RTL before the prompt count's last change, which cost its window the
rate. The draws depend on the phases of the rounds, so other draws can still meet the case.

We also ran the ``_mix`` tests, the three ``_64b`` tests, ``_seed_1`` and
``_weights_random`` in the coverage simulator, 222 to 307 s each. Its seeds draw other
lengths and offsets, so different draws miss. There ``_mix_seed_6`` (QP 4125, class 6,
0.659% low, second grant 279.3 ns after *d*) and ``_mix_seed_7`` (QP 4101, class 0, 0.747%
low, 309.3 ns) failed there before the prompt count's last change, and all eight pass there
on the current RTL. The two failing ``_64b`` tests fail there in the
same way (worst 60.10% low), and the others pass. The remaining sweep tests have not been run
in the coverage simulator.

In the same runs every existing slow-busy, phase, prompt and bound test passed except
``top_tx_rate_slow_busy_phase_drift_8x1``, which failed twice on seed 226. QP 4124 (1 Gb/s,
class 6) is at 1.0054 Gb/s, 0.539% high, in the window of its grants at cycles 93,574 and
104,687. A third run with ``+lateness`` added shows the first of them 234.2 ns after *d*,
inside the allowance, so the gap to the second was 60 cycles short. The QP reached its head
65 cycles before that grant with its class not prompt: a fast QP kept in the head and granted
in the cycle of the push had been counted off the prompt count. The pacer now counts off a
take of that cycle only when it moved its QP out of the head, and the test passes at 0.055%.

Turns, spread departures, class returns and CNP latency under load
------------------------------------------------------------------

These tests live in ``dv/tb/vg_tx_turn_tests.svh`` and ``dv/tb/vg_rp_return_tests.svh``. The
turn tests need no post-step, because every QP in them is eligible in every cycle. An
unlimited QP is eligible at once, and a static QP at 400 Gb/s that is granted one cycle in N
keeps its departure far behind the timebase. Each report keeps the length, so nothing holds a
QP either. Turns then leave no slack, and every run of N consecutive grants of the class must
hold each of the N QPs exactly once. The same check passes with four QPs.

The timer return tests check section Create, destroy and class modes of the interface
specification. The wheel carries one QP, so a timer's trace record comes within 4 us plus 30
cycles of its deadline, and we allow K (or T) plus 5 us from the commit that brings the class
back, and between successive decays or increases while the timer stays armed. The trace
replay follows the same rule. Out of DCQCN mode a timer event re-arms its passed deadlines and
changes nothing else, and a byte event changes nothing.

The CNP latency test measures as ``top_tx_cnp_effect_loaded`` does, on a lone probe QP at
400 Gb/s with 1,122-byte packets (a grant about every 7.5 cycles) and allowance 0. A grant
whose spacing to the next is short of its length times the new interval was placed with the
old one. The latency lies between the latest such grant and the first grant at the new
spacing, so the resolution is one probe gap. B stays at its reset value, so the completions
bring almost no byte events.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result on the current RTL
   * - ``top_tx_turns_unlimited_5``, ``_8``, ``_16``
     - 5, 8 or 16 QPs of one unlimited class (QPNs 13, 80, 147 and on by 67), each always
       backlogged with 162-byte packets, the next head reported in the cycle after each
       grant, ``gnt_ready_i`` high, 3,000 cycles measured after 1,000
     - pass: 600, 375 and 187 or 188 grants per QP, and no run of N grants misses a QP
       (before the count of QPs on their way back, four QPs got 712, 607 or 385 grants)
   * - ``top_tx_turns_static_5``, ``_8``, ``_16``, ``top_tx_turns_dcqcn_8``
     - the same in a static class at 400 Gb/s, and 8 QPs in a DCQCN class with RP off and
       every Rc at 400 Gb/s
     - pass: the same figures as unlimited
   * - ``top_tx_turns_unlimited_32``, ``top_tx_turns_static_64``
     - 32 QPs of the unlimited class and 64 of the static class
     - pass: 93 or 94 and 46 or 47 grants per QP, and no run of N grants misses a QP
   * - ``top_tx_turns_unlimited_18``, ``_24``
     - 18 and 24 QPs of the unlimited class
     - pass: 166 or 167 and 125 grants per QP, and no run of N grants misses a QP (150 to
       169 and 122 to 134 grants per QP before the ring held 19 entries and counted the pop
       stages)
   * - ``top_tx_fast_slow_spread``
     - one DCQCN class with K = T = 4,095 us and B = 2^26 - 1, one QP at 300 Gb/s and 81 at
       1 Gb/s, 162-byte packets, the fast QP backlogged first and then one slow QP every
       5 cycles, every 100 us window over 140,000 cycles
     - passes: the fast QP's worst window is 0.019% off 300 Gb/s and the slow QPs are
       within 0.006%
   * - ``top_tx_head_lengths_random``, ``_2``
     - proof configuration, QPs 0 to 3 each alone in classes 0 to 3 (0 and 2 static at
       40 Gb/s, 1 and 3 unlimited), random lengths of 162 to 1,598 bytes, true reports 0 to
       20 cycles after each grant, ``gnt_ready_i`` high three cycles in four, 60,000 cycles,
       with the new-length rule on every grant
     - pass: no grant of about 45,000 carries an older report's length
   * - ``top_rp_timer_return_mode``, ``top_rp_timer_return_rp_en``,
       ``top_rp_timer_return_mode_long``
     - K = T = 4 us, one QP at 12,800,000 with alpha 0.5 cut by a CNP to 9,600,000, then its
       class is committed to static mode (or ``rp_en`` = 0) and back to DCQCN with RP on
       6 us later (30 us in the third test), followed by 400 us without a CNP. Away for
       30 us, the QP must have a timer record at least every K plus 5 us.
     - passes: the QP's timer events while away (one, or seven in 30 us) re-arm both timers,
       and in the 400 us after the return come 100 decays and 30 timer increases, at most
       1,332 cycles apart, which bring Rc back to 12,800,000
   * - ``top_rp_timer_return_mode_slow_away``
     - as the third, with K = T = 20 us while away, so the first decay and increase after
       the return may come up to 25 us after it
     - passes: two timer records while away, the first decay and increase 4,395 cycles
       after the return, then every 4 us (97 decays and 30 increases)
   * - ``top_tx_cnp_effect_busy``
     - 8,191 QPs of class 0 (DCQCN, reset timers) take one CNP each per 50 us round in a
       new random order every round, evenly spaced, so the gaps run from 0 to 100 us and the
       55 us timers fire on the longer ones. A completion is presented in every cycle. 300
       CNPs go to the probe in class 1, each followed by a context write back to 400 Gb/s.
       At least half the trials must show a grant at the old spacing after the CNP.
     - passes: in 91,263 cycles of trials 44,905 load CNPs and all 300 probe CNPs applied,
       18,896 timer records and 91,263 completions. The latest grant at the old spacing came
       8 to 15 cycles after the CNP in 189 trials and 16 to 19 in 111, and the first at the
       new spacing 16 to 23 cycles after it in 113 trials and 24 to 30 in 187
   * - ``top_tx_cnp_effect_busy_random``
     - the same with each load CNP at a uniform random time of its round, so CNPs bunch up
       at ``rx_i`` now and then
     - passes: latest grant at the old spacing 8 to 15 cycles after the CNP in 182 trials and
       16 to 20 in 118, first at the new spacing 16 to 23 cycles after it in 101 trials and
       24 to 31 in 199

Turns over QP counts and report latencies
-----------------------------------------

These tests live in ``dv/tb/vg_tx_turn_sweep_tests.svh`` (``+test=tx_turn_sweep``). One
simulation walks a list of QP counts (``+counts=2-16`` or ``+counts=100,300,1000``). For each
count N it creates N fresh QPs per class, with QPNs 13 and on by 67 so that they spread over the
QPN space, keeps them backlogged with 162-byte packets, measures for 30 cycles per QP (40 with
late reports, 2,000 at least), and lets them run dry before the next count. Each QP therefore
gets 29 turns or more, and one line per count gives the grants per QP, the runs of N grants of
the class that miss a QP, and the grants taken ahead of an eligible QP, so a designer can see at
once which counts fail. A last line lists the failing counts.

Unless ``+live`` is given, the activation reports go in while ``gnt_ready_i`` is held low. The
transport sends one report per cycle, so activations still queued when grants come in every
cycle stay ahead of every later report. With 100 QPs activated while grants flow, the reports
come 75 cycles after their grants. Each count's report latency is printed, so this can be seen.

Two checks follow the turn rule of section Throughput. The first is the one of the older turn
tests: every run of N consecutive grants of a class must hold each of its QPs, and the grants
per QP may differ by one at most. It applies wherever every QP is eligible in every cycle. That
holds with reports in the cycle after each grant, and in an unlimited class also with late
reports, because an unlimited QP is due again from each of its grants and never waits for its
reports. The second check takes a QP as eligible once the report that follows its last grant
has been accepted with a non-zero length, plus the two cycles the report needs to reach the
pacer's check. A QP must not be granted twice, its first grant at or after that point, while
such a QP of its class waits. This one applies in every test, and it is the only turn check
for a paced class with late reports, whose QPs may wait in the return path for their reports.
Every test also needs a grant in every cycle with ``gnt_ready_i`` high, to within 8, and 20
grants per QP at least.

The fast-slow tests run the load of ``top_tx_fast_slow_spread`` with the slow QPs backlogged one
every ``+spread`` cycles, and check the rate of every QP in every 100 us window through
``check_tx.py``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result on the current RTL
   * - ``top_tx_turns_sweep_2_16``
     - every count of 2 to 16 QPs of one unlimited class, the next head reported in the
       cycle after each grant, ``gnt_ready_i`` high
     - passes: 1,999 grants in 2,000 cycles at every count, the grants per QP within one
       (999 to 1,000 down to 124 to 125), no run of N grants misses a QP
   * - ``top_tx_turns_sweep_17_40``
     - the same for 17 to 40 QPs
     - passes: no count fails, 49 or 50 grants per QP at 40 QPs (17, 18, 19, 21 and 22 QPs
       failed with a ring of 16 entries)
   * - ``top_tx_turns_sweep_live_2_40``
     - every count of 2 to 40 QPs, the activations sent while grants flow (``+live``), as in
       the older turn tests. The reports then come 1 cycle after their grants up to 16 QPs
       and N - 15 cycles after them above
     - passes: no count fails (17 to 19 and 21 to 24 QPs failed with a ring of 16 entries)
   * - ``top_tx_turns_sweep_large``
     - 100, 300 and 1,000 QPs
     - passes: 29 to 30 grants per QP at every count, one grant per cycle, no run misses a QP
   * - ``top_tx_turns_late_2_16``
     - as ``top_tx_turns_sweep_2_16``, each report held 0 to 20 cycles more (1 to 21 cycles
       after its grant as measured) and free to pass the reports of other QPs, ``gnt_ready_i``
       high three cycles in four
     - passes: 1,499 or 1,500 grants in 2,000 cycles, one per ready cycle, the grants per QP
       within one, no run misses a QP
   * - ``top_tx_turns_late_17_40``
     - the same for 17 to 40 QPs
     - passes: no count fails (21 and 22 QPs missed turns with a ring of 16 entries)
   * - ``top_tx_turns_late_large``
     - the same for 100, 300 and 1,000 QPs
     - passes: 29 to 30 grants per QP, one per ready cycle, no run misses a QP
   * - ``top_tx_turns_static_20_30``, ``top_tx_turns_dcqcn_20_30``
     - 20 and then 30 QPs of a static class at 400 Gb/s, or of a DCQCN class with RP off and
       every Rc at 400 Gb/s, reports in the cycle after each grant
     - pass: 99 to 100 and 66 to 67 grants per QP, no run misses a QP
   * - ``top_tx_turns_static_late_20_30``
     - the static class with late reports and ``gnt_ready_i`` high three cycles in four
     - passes: 74 to 75 and 49 to 50 grants per QP, no grant ahead of an eligible QP
   * - ``top_tx_turns_two_classes_20``
     - two unlimited classes of 20 QPs each at the reset weights, turns checked per class
     - passes: 1,012 and 987 grants to the classes in 2,000 cycles, 50 to 51 and 49 to 50
       per QP, no run of 20 grants of a class misses a QP
   * - ``top_tx_fast_slow_spread_3``, ``_11``
     - the load of ``top_tx_fast_slow_spread`` with one slow QP backlogged every 3 or every
       11 cycles
     - pass: the fast QP's worst window is 0.0116% and 0.0120% off 300 Gb/s, and the slow
       QPs are within 0.0059% and 0.0119%

The coverage simulator gives the same failing counts and figures within one grant or one run,
except that at 21 QPs with late reports it draws other delays and sees no grant ahead of a QP
that had reported.

The checks were seen to fire. Apart from the failing counts above, a pause of the class for
300 cycles in the window failed the grant-per-cycle check (1,999 grants in 2,300 cycles), and a
window of 10 cycles per QP failed the check of 20 grants per QP (9 grants).

Turns with every class loaded
-----------------------------

These tests live in ``dv/tb/vg_tx_turn_release_tests.svh`` (``+test=tx_turns_release_busy``).
They load every class at once, so that classes are taken several times in a row while others
release QPs, and check on every grant the turn rule of the interface specification's section
Throughput. Class *c* has a
maximum rate of 50 x (*c* + 1) Gb/s and the reset weight, and DCQCN classes have K = T =
4,095 us. We create 160 QPs (QPN 1 + 21 *i* in class *i* mod the class count), so each starts at
its class maximum, and make them backlogged in one burst with every packet of random length
from 162 to 4,194 bytes. The activations go in while ``gnt_ready_i`` is held low, because with
a grant in every cycle the reports that follow grants would keep them out. After the burst we
check 100,000 cycles (``+run=N`` changes that).

Other loads are set with plusargs. ``+weights=8,7,6,5,4,3,2,1`` gives the classes those DRR
weights, ``+classes=2 +qps=320`` puts 160 QPs in each of two classes, and
``+sizes=162,4194,...`` fixes the wire length of every packet of a class (0 keeps the random
lengths). A class of a higher weight is taken on more consecutive cycles in each round, and a
class of many QPs keeps a long list of eligible QPs behind the one it shows.

The check follows each QP from the ports. A QP counts as eligible once its last grant is
taken, every report owed for its grants has reached the pacer's check (2 cycles after its
acceptance, 6 for a changed length, 52 for a positive correction), and in a paced class the
timebase has passed the end of the 16 ns slot that holds its reference departure *D*. When a
QP is granted again, no other QP of its class may have been eligible since 64 cycles or more
before the QP's previous grant without being granted in between. The 64 cycles are those that
section Grants gives for the calendar walk and the return through the schedule pipeline. We
leave out the 4k added there, because with 160 backlogged QPs it allows about 700 cycles,
more than a class needs to give every QP a turn. Each class prints how many of its grants
went to a QP again while another was eligible and the longest such wait, and each failure
names both QPs, the two grants, the cycle from which the waiting QP was eligible and its wait.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - result on the current RTL
   * - ``top_tx_turns_release_busy``
     - 8 DCQCN classes, each report 0 to 20 cycles after its grant, ``gnt_ready_i`` high
     - passes, longest wait 46 cycles (one wait of 78 cycles and a failure before the arbiter
       registered its prompt limit bit, 27 grants ahead of a waiting QP with prefetch queues of
       four entries, and 1,672 before the class heads sent a QP to the ring when its release
       register is full)
   * - ``top_tx_turns_release_busy_seed_2`` to ``_seed_5``
     - the same load on seeds 345 to 348
     - seed 345 fails: 6 grants ahead of a waiting QP (2 in class 2, 4 in class 7), waits of
       74 to 84 cycles. Seeds 346 to 348 pass with longest waits of 38, 63 and 59 cycles
   * - ``top_tx_turns_release_busy_long``
     - the same load for 1,000,000 cycles (seed 356)
     - fails: 4 grants ahead of a waiting QP, one each in classes 1, 3, 5 and 6, waits of 64
       to 66 cycles
   * - ``top_tx_turns_release_busy_4``
     - 4 DCQCN classes (40 QPs each), each report in the cycle after its grant
     - passes, longest wait 49 cycles (2 grants ahead of a waiting QP with four prefetch
       entries, 3,227 before the ring change)
   * - ``top_tx_turns_release_busy_mixed_late``
     - 8 classes, 1 and 5 static at their maximum, 3 and 7 unlimited, the others DCQCN, each
       report 40 to 60 cycles after its grant
     - passes, longest wait 16 cycles (13 grants ahead of a waiting QP with four prefetch
       entries, 1,330 before the ring change)
   * - ``top_tx_turns_release_busy_weights``
     - as the first, class *c* at weight *c* + 1
     - fails: 31 grants ahead of a waiting QP in classes 3 to 7 (2, 17, 9, 1 and 2), the
       longest wait 124 cycles in class 4, none at weights 1 to 3
   * - ``top_tx_turns_release_busy_weights_reversed``
     - class *c* at weight 8 - *c*
     - fails: 171 grants ahead of a waiting QP in classes 1 to 4 (131, 22, 15 and 3), the
       longest wait 114 cycles in class 2. Class 0 at weight 8 stays at 60 cycles
   * - ``top_tx_turns_release_busy_2_classes``
     - 2 DCQCN classes of 160 QPs each
     - fails: 24 and 29 grants ahead of a waiting QP, longest waits 291 and 306 cycles
   * - ``top_tx_turns_release_busy_3_classes``
     - 3 DCQCN classes of 100 QPs each
     - fails: 5 and 3 grants ahead of a waiting QP in classes 1 and 2 (waits up to 276 and 267
       cycles), none in class 0 (25 cycles)
   * - ``top_tx_turns_release_busy_sizes``
     - even classes send only 162-byte packets, odd classes only 4,194-byte packets
     - fails: 90 grants ahead of a waiting QP in class 0 and 1 in class 6 (waits up to 85 and
       83 cycles). Classes 2 and 4 stay at 7 and 10 cycles, and no QP of a 4,194-byte class
       waits
   * - ``top_tx_turns_release_busy_ready``
     - as the first, with ``gnt_ready_i`` low one cycle in four
     - passes: every class keeps its order, so no grant finds a QP of its class waiting
   * - ``top_tx_turns_release_busy_late_ready``
     - each report 0 to 60 cycles after its grant, ``gnt_ready_i`` low one cycle in four
     - passes the same way
   * - ``top_tx_turns_release_busy_late_ready_random``
     - the same with ``gnt_ready_i`` high in 75% of cycles at random
     - passes the same way

The longest wait counts from the cycle in which the waiting QP became eligible to the other QP's
previous grant. With 100 or 160 QPs in a class the waits of up to 306 cycles stay far below the
64 + 4k cycles that section Grants allows a due QP, since k then counts nearly every backlogged
QP. It is the turn rule of section Throughput, which has no such allowance, that these loads
break.

The coverage simulator draws other lengths and delays. Before the ring change it gave 1,636,
3,024 and 1,382 grants ahead of a waiting QP in ``top_tx_turns_release_busy``, ``_4`` and
``_mixed_late``. On the current RTL it passes the same tests as the team's simulator, except
``top_tx_turns_release_busy_seed_2``, which passes there. The failing ones give figures of the
same size: 2 grants ahead of a waiting QP in 1,000,000 cycles (64 and 65 cycles), 62 and 178
at unequal weights (up to 132 and 142 cycles), 59 with two classes (up to 310), 5 with three
(up to 284) and 88 in the 162-byte classes of the size mix (up to 117).

Soak test
---------

The soak test (``+test=soak``, in ``dv/tb/vg_soak_tests.svh``) runs every feature at once
for 666,000 cycles of traffic, 2 ms of block time, then drains the block and checks that
nothing is left behind. It runs on three fixed seeds as ``top_soak_1``, ``top_soak_2`` and
``top_soak_3``. It uses the same models as the other tests and writes the files of the
reaction-point tests (``rp_trace.txt``, ``rp_stim.txt``, ``rp_setup.txt``), so
``rp_check.py`` replays its trace, and the files of the transmit tests, so ``check_tx.py``
checks the N rule.

We keep 480 QPNs in play, spread over the wheel banks by a stride of 113. About 300 are
created at the start and the test creates and destroys QPs as it runs, never holding more
than 400. Eight QPNs near the top of the range are never created and get a little of every
kind of input, so the not-created counters move. Only the first 60 QPNs of the pool get CE
marks. That is fewer than the 64 entries of the CNP queue, so no request can be dropped on
a full queue and ``CNP_DROPPED`` must stay at zero. With 8,192 QPs the test would spend its
time creating them, and the checks would see the same traffic thinly spread, so we chose
fewer QPs and the full block time.

Stimulus
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - input
     - what the test does
   * - backlog reports
     - Packets of 64 to 300 bytes (40%), 301 to 4,200 (50%) and up to 16,383 (10%), at
       0.1 to 1.8 packets per cycle. One QP in eight reports a fixed head length, so every
       report it sends carries an ``adj``. Deep phases, half the time, fill most queues to
       24 packets of one length per QP and give unlimited classes bursts of four, so that
       the unlimited classes stay loaded.
   * - grants
     - Random back-pressure of 40 to 100%, changed every 1,000 to 6,000 cycles.
   * - completions
     - Returned 80 to 300 cycles after each grant and held back for whole phases one time in
       five. The delay keeps completions clear of their QP's CNPs, as the byte check needs.
   * - receive metadata
     - A CNP is tried in 10% of cycles on a random created QP and sent if the QP had none
       in the last 40 cycles, has no completion waiting and none in the last 72 cycles. CE
       marks go to the marked QPs in 8% of cycles, and 0.5% of cycles carry a CNP, mark,
       report or completion for a QPN that is never created.
   * - packet builder
     - Random back-pressure of 30 to 100%.
   * - PFC pause
     - Each class in a random mask toggles with a chance of up to 3 in 1,000 per cycle,
       which gives about 1,900 pauses per run.
   * - commands and commits
     - Every 500 to 4,000 cycles one of: a commit of new random sets for one to three
       classes (mode, RP and NP enable, options, gain, timers, rates, weight), a create, a
       destroy of a QP with packets still queued, a context write or read, a snapshot under
       traffic, or a snapshot at a quiet point. One commit in three also sets the CNP class
       and the rate cap (``CAP_INTERVAL`` of 20 to 400 cycles or none, ``CAP_BURST`` of 1 to
       16), and the cap is removed by a last commit before the drain. ``B_BYTES`` and
       ``N_NS`` (50 us) stay as set at the start, so the byte and N checks know them.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - check
     - how
   * - reaction-point state
     - ``rp_check.py`` replays every trace record through the model, choosing for each
       record the parameter set in force around its cycle. Rc, Rt, their fractions, alpha,
       both stage counters, flags, timers and epoch must match exactly. Timer events must be
       applied within 4 us plus the record's microsecond of their deadline.
   * - byte events
     - The byte counter model is fed the accepted completions and the epoch writes of the
       trace. A byte event of a class that is not in DCQCN mode or has RP disabled leaves a
       record without the increase flag, so it is not looked for, and one within a commit
       may show either way. Each CNP record restarts the count from the latest CNP of its QP
       at ``rx_i`` before it, so an ignored CNP, which leaves no record, is skipped.
   * - grants
     - The transport's monitors: no grant for a QP that is not created or has had no report,
       none in the wrong class, none accepted in a class paused for three sampled cycles,
       and no withdrawal except for pause or destroy.
   * - N rule
     - No two CNP requests for one QP accepted less than N apart (``check_tx.py``).
   * - statistics at quiet points
     - Inputs are held, the block settles for 300 cycles and a snapshot is taken. Every
       class counter must equal the testbench's count, except ``CE_IGNORED``, which lies
       between the marks that every candidate parameter set ignores and those that any
       ignores while a commit runs, ``TIMER_EVENTS`` and ``BYTE_EVENTS``, bounded by the
       trace records as in ``top_reg_stats``. ``CNP_IGNORED`` is the CNPs sent to created
       QPs less the CNP records of the class. Every port drop counter must be exact, except
       ``BL_NOT_CREATED``, which may count the reports of a QP that meet its destroy.
   * - statistics under traffic
     - Grants, grant bytes, CNP requests, CNPs received, completions, their bytes and paused
       cycles must lie between the testbench's counts 32 cycles before the snapshot edge
       and at it.
   * - one grant per cycle
     - See below.
   * - grant gaps
     - See below.
   * - departures of static classes
     - A QP of a static class is eligible only once the timebase has passed its departure
       *d*, and each grant of length L moves *d* to max(*d*, now - ``allowance_ns``) + L x
       ``ivl`` (section Pacer of the interface specification), so no grant comes before *d*.
       The test keeps a lower bound of *d* for each QP of a static class: now is taken four
       cycles before the grant was first presented, ``ivl`` 2^-14 short of 256,000 /
       ``static_rate`` ns, and a positive ``adj`` is left out. A negative ``adj`` gives the
       lowest *d* when it lands after every max, so it is kept apart and taken off the
       bound at each check, and folded in at the QP's first grant 40 cycles or more after
       its report. One reported outside a settled static class is taken at the slowest
       rate the soak sets (32,000 LSB), and is kept across the commit that restarts the
       bound. Every grant must be first presented at or after the bound. The bound starts
       again at a create and after every commit, and grants first presented within 64
       cycles of a commit are not counted.
   * - drain
     - After the traffic stops, with no pause and no back-pressure, every send queue, report
       and completion must empty within 300,000 cycles, no created QP may be backlogged in
       its last accepted report, and no grant or CNP request may still be presented. A CE
       mark on each marked QP of a notifying class must then give exactly one request. Two
       snapshots 3,000 cycles apart must agree in every counter except ``TIMER_EVENTS``,
       because rate timers keep running while rates recover. ``IRQ_STATUS`` must show no
       CNP overflow or full CNP queue.

The ports do not show a QP's departure time, so the one-grant-per-cycle check counts only
unlimited classes, where the interface specification makes a backlogged QP eligible at once.
A cycle is counted when the transport is ready, no CNP request is presented, no commit or
command is within 64 cycles, no pause bit has risen in the last three cycles, and an unlimited
class unpaused for four sampled cycles has had at least 24 QPs backlogged in their accepted
reports for 64 cycles (and has been unlimited for 45,000 cycles, since QPs placed in the
calendar before the switch leave at their old departure). That is more than the QPs that a
head register's return loop holds, about 18 cycles in the pacer's design. The arbiter may
lose one cycle when its selected class loses its head, so a single cycle without a grant is
allowed and two in a row fail. Cycles within 40 cycles of a report that activates, empties
or corrects a QP are counted apart and not checked, because the schedule pipeline then gives
returning QPs only part of its issue slots (three in eight at the least) and the
specification promises no grant rate there. Cycles with fewer than 24 QPs backlogged are counted apart too, because the
specification promises a grant in every cycle only with every QP backlogged or for a single
due QP.

The grant gap check holds every class mode to the rule of section Grants of the interface
specification. The testbench keeps each QP's reference departure *D* from the ports, as the
rule defines it: now at a create, max(*D*, now) at a report that activates the QP,
max(*D*, now) + L x I at each grant and *D* + ``adj`` x I at a positive ``adj``. I is the
largest interval the QP had since its previous grant, from the QP's Rc in the trace records
or the class static rate, with a replaced rate kept for 16 cycles after its successor is in
force. While a commit runs both parameter sets count, and the old set counts for 16 cycles
after it. A QP of a DCQCN or static class is due from the end of the 16 ns slot that holds
*D*, and one of an unlimited class from its activating report and again from each of its
grants (the testbench takes the cycle after the grant). A QP follows the rule of the
mode its class had at its last grant, so a class that changes mode keeps the old rule for
each QP until that QP's first grant after the commit. A grant while a commit runs may come
after the switch, so it takes the new mode's rule unless that mode is unlimited, which would
make the QP due at once.

A due QP is waiting once 64 + 4k cycles outside command windows have passed since it became
due, and until its next grant (``DUE_CYCLES`` and ``WAIT_PER_QP``). A command window runs from
a commit or a QP command until 64 cycles after it completes. k counts the other backlogged QPs,
of any class and paused or not, whose *D* was below its own *D* + A + 16 ns in the cycle it
became due, with A the largest ``allowance_ns`` of the classes (of both sets while a commit
runs). For a QP of an unlimited class k counts every other backlogged QP.

A cycle counts when the transport is ready, no CNP request is presented and a class that takes
part, with its pause bit low in the cycle and the three sampled before it, holds a waiting QP.
A class sits out for 64 cycles after a report that changes the length of a backlogged QP,
empties it or carries a positive ``adj``. We do not count a report that activates a QP as a
length change. Every class sits out in a command window. Only a grant ends a run, and the check
fails when a run reaches B + 1 counted cycles, with B = 8 (``GAP_LIMIT``). The runs are printed
as a histogram for each class mode and over all classes. Each failure names a waiting QP with
the cycle it became due, and counts the waiting QPs that still follow their class's old mode
and those whose *D* was worked out from an Rc changed outside DCQCN mode. ``+gap_due=N`` and
``+gap_limit=N`` change the 64 and B for a debugging run, and ``+gap_verbose`` prints every
waiting QP of a failing run with its *D*, I and k.

A run can be shortened with ``+soak_cycles=N`` while debugging. The results of the three
seeds are in the table below, each printed by its test in ``make test``. The wall times are
those of the simulator with two tests running at once, on a machine whose load average was
about 24 on eight cores.

.. list-table::
   :header-rows: 1

   * - figure
     - ``top_soak_1``
     - ``top_soak_2``
     - ``top_soak_3``
   * - seed
     - 101
     - 102
     - 103
   * - cycles of traffic, and in all
     - 666,000, 760,174
     - 666,000, 772,149
     - 666,000, 731,763
   * - wall time
     - 183 s
     - 164 s
     - 103 s
   * - trace records replayed, all exact
     - 49,583
     - 29,873
     - 36,190
   * - CNP records, of CNPs at ``rx_i``
     - 8,947 of 16,057
     - 6,998 of 13,487
     - 8,976 of 18,778
   * - timer events, latest
     - 19,261, 0 us late
     - 14,635, 0 us late
     - 18,881, 0 us late
   * - byte events as the model has them
     - 5,717
     - 2,359
     - 3,194
   * - grants (dropped by the transport)
     - 483,073 (21,375)
     - 475,067 (46,547)
     - 456,884 (37,752)
   * - CE marks, CNP requests, pairs closer than N
     - 30,617, 822, 0
     - 30,786, 830, 0
     - 34,252, 826, 0
   * - creates, destroys
     - 351, 36
     - 345, 40
     - 343, 39
   * - commits (mode changes, CNP class and cap changes)
     - 51 (61, 14)
     - 62 (65, 18)
     - 59 (68, 25)
   * - snapshots (at quiet points, under traffic)
     - 66 (18, 47)
     - 57 (23, 33)
     - 61 (18, 42)
   * - pauses, paused cycles
     - 1,917, 1,261,680
     - 2,021, 1,352,261
     - 1,897, 1,297,666
   * - checked cycles of the grant check, single misses, double misses
     - 23,745, 182, 0
     - 13,631, 118, 0
     - 11,575, 87, 0
   * - loaded cycles near a report that activates, empties or corrects, double misses
     - 216,786, 13
     - 199,366, 15
     - 242,874, 16
   * - grants of static classes held to their departure bound, least margin
     - 136,514, 14.9 ns
     - 63,544, 13.8 ns
     - 136,843, 12.4 ns
   * - probe marks after the drain, requests
     - 27, 27
     - 21, 21
     - 19, 19

Every check passed on all three seeds in those runs. The grant gap check came later. On the
current RTL it passes on seeds 101 and 102 and fails on seed 103, where its runs over B are
the only errors of the simulation. A failing simulation skips the post-steps, so we ran the
trace replay and the N rule by hand on the files of that run, and both passed. The table
gives the runs of counted cycles without a grant, as length:number of runs.

.. list-table::
   :header-rows: 1

   * - figure
     - ``top_soak_1``
     - ``top_soak_2``
     - ``top_soak_3``
   * - counted cycles, without a grant
     - 191,047, 4,055
     - 211,272, 5,627
     - 145,948, 5,350
   * - waits started, most QPs ahead (k)
     - 408,026, 307
     - 322,310, 297
     - 323,463, 300
   * - runs, DCQCN classes
     - 1:2,406 2:4 4:1
     - 1:2,468 2:10 3:7 4:8 5:2 6:2
     - 1:1,498 2:10 3:11 4:12 5:2 6:3 7:6 8:4 9:3 11:2 12:4 13:1 14:1 15:1 16:1 17:1 22:1
       23:1
   * - runs, static classes
     - 1:1,257
     - 1:1,684 2:2
     - 1:2,825 2:1
   * - runs, unlimited classes
     - 1:1,051 2:1
     - 1:2,504
     - 1:1,394 2:1
   * - runs over B
     - 0
     - 0
     - 16

A run counts in a mode's row when a class of that mode held a waiting QP in each of its
cycles, so one run can appear in several rows. Static and unlimited classes stay within two
cycles on every seed. The table above is of a first version of the check, in which *D* of a
DCQCN QP used the Rc at the reaction point. In all 16 runs over B of seed 103 every waiting QP
had a *D* worked out from an Rc that a context write set while its class was static or
unlimited. Such an Rc does not reach the pacer (section Commands of the interface
specification), and the rule now takes the Rc as the pacer last received it. With that, an
intermediate version of the RTL gave seed 103 two runs of 9 counted cycles while the only
waiting QP was due by the rule of its class's mode before a commit. On the RTL as it now
stands all three seeds pass in both simulators, seed 103 with a longest run of 2 counted
cycles in the team's simulator, and the case of the two runs of 9 was not explained.

``cpl_ready_o`` held no completion in any of the runs.
The CNPs at ``rx_i`` that left no record went to classes not in DCQCN mode or with RP
disabled, and ``CNP_IGNORED`` counted each of them.

The soak leaves some things unchecked. Two cycles in a row without a grant do happen while
an unlimited class is loaded and reports activate, empty or correct QPs (13 to 16 times per
run), and we do not know whether the schedule pipeline's share rule accounts for all of
them, because the specification gives no grant rate there. The grant check does not cover
DCQCN or static classes, since the specification promises them a grant in every cycle only
with every QP backlogged, and their departures are not seen at the ports. The grant gap check
covers them with the reference departure, which bounds a QP's departure only from above, so
it cannot show a pacer that grants early. For static classes
the departure check holds every grant to the rule that no grant comes before its
departure. It catches a grant more than about 12 ns before its departure. A pacer that runs
fast shows this only where a QP is granted at its departures several times in a row,
because a grant held back by pause or back-pressure restarts the bound from its own time,
so small rate errors go unseen. With the interval taken 2% long the first 60,000 cycles of
seed 101 give no early grant, and with it taken 20% long they give 9. DCQCN classes are not
covered, because their interval changes with every rate update. The specification places
a correction only at about eight cycles after its report. An earlier form of the check,
which took each negative ``adj`` off the bound at once, gave 43 grants before the bound on
seed 101, on the design before its latest pacer changes. The two we traced
(QPs 2604 and 4019 near cycle 315,600) fit a correction that reached the departure 29 or
more cycles after its report, and with corrections allowed to land until the QP's first
grant 40 cycles after the report, no grant of the three seeds comes before the bound. A
grant in the few cycles between ``CMD_BUSY`` falling at a destroy and the testbench reading
it is let through by the transport's monitor. Under traffic only the seven port counts of a
snapshot are bounded. The CNP queue never fills, timers are never late at this load, and
neither ``B_BYTES`` nor ``N_NS`` changes during a run.

Port rules under pause, destroy and commit
------------------------------------------

These tests hold the ports to rules that a pause, a destroy or a commit can upset. Each keeps
its own watch over the whole run, so the rule is checked in every cycle or at every grant or
request, not only at the instance that the stimulus sets up. They live in
``dv/tb/vg_tx_port_rule_tests.svh``.

The grant watch of ``top_tx_grant_withdraw`` is stricter than the transport's. Once a grant
has been presented and not taken, the next cycle must show either the same payload or
``gnt_valid_o`` low, whatever the reason, because section Grants lets a pause or a destroy
withdraw a grant but never replace it. A grant presented in cycle *t* must also belong to a
class whose ``pfc_pause_i`` bit was low in cycle *t*-1, as section Arbitration requires.

Section Commands gives no figure for a create that has nothing to wait for, so
``top_tx_create_under_traffic`` holds it to the bound that section Destroy time gives a
destroy, ``CMD_BUSY`` low within 96 cycles of the trace record. The test ends with a create
on the idle block for comparison, held to the same bound.

The departure watch of the ``top_tx_paced_mode_pause`` tests keeps a lower bound of each QP's
departure *d* from section Pacer. Every grant must be first shown at or after the bound (one
cycle of slack), and each grant of length L moves it to max(bound, now - ``allowance_ns``) +
L x ``ivl``, with now taken four cycles before the grant was shown and ``ivl`` 2^-14 short of
256,000 / rate ns. A grant shown while its class may be unlimited is not checked and starts
the bound again.

The notification-point tests watch each CNP request at its first presentation. Its ``tc``
must be the ``CNP_CLASS`` in force (either value while a commit runs), and its QP must not
have been destroyed before that cycle, because section Notification point lets only a request
already presented outlive a destroy. A destroy counts as done at the first ``CMD_STATUS`` read
that saw it done, which is a few cycles late and so lenient.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - ``top_tx_grant_withdraw``
     - Proof size. Classes 1 and 3 unlimited, QP 1 (300-byte packets) in class 1 and QP 3
       (400 bytes) in class 3, both backlogged. With ``gnt_ready_i`` low the class of the
       grant on show is paused and released, 24 times. QP 2 (350 bytes) then joins class 1,
       and the QP on show is destroyed while held and created again, 12 times.
     - The grant watch in every cycle, at least one withdrawal by a pause and one by a
       destroy, and at least one destroy with another QP of the class backlogged.
   * - ``top_tx_grant_withdraw_random``
     - Full size, three QPs in each class, the classes unlimited, static at 50 Gb/s or DCQCN
       in turn, packets of 64 to 4,200 bytes. For 80,000 cycles ``gnt_ready_i`` is high in
       40% of cycles and every pause bit toggles at random (4 in 1,000 per cycle). Every
       4,000 cycles the transport holds off and the QP on show is destroyed and created
       again.
     - The grant watch in every cycle, withdrawals by both causes, and a grant of every QP
       in the last 2,500 cycles.
   * - ``top_tx_np_destroy_queued``
     - Proof size, class 0 in DCQCN mode with ``N_NS`` of 1,000. With ``cnp_ready_i`` low, QPs
       0 and 1 are marked, QP 0 is destroyed and ``cnp_ready_i`` rises. Three rounds, with QP
       0 marked first, behind QP 1, and alone. QP 0 is created again after each. In a fourth
       round ``cnp_ready_i`` alternates, so QP 0's request is presented and not taken, and QP
       0 is destroyed then.
     - The request watch, no request of QP 0 accepted after its destroy in the first three
       rounds and exactly one in the fourth, exactly one of QP 1, ``CNP_SENT`` equal to the
       requests taken and ``CNP_DROPPED`` zero.
   * - ``top_tx_np_class_change``
     - Proof size. With ``cnp_ready_i`` low, QPs 0 and 1 of class 0 are marked under
       ``CNP_CLASS`` 7, a commit sets it to 2, class 7 is paused and ``cnp_ready_i`` rises.
       The pause is lifted 300 cycles later. A second round goes from 2 to 7 with class 2
       paused.
     - The request watch, both requests taken within 300 cycles while only the old class is
       paused, and ``CNP_SENT`` of every class equal to the requests taken in it.
   * - ``top_tx_np_depth_builder``, ``_pause``, ``_cap``
     - Full size, class 0 with ``N_NS`` of 1,000 and 72 QPs, each marked once, one per cycle,
       while the head of the CNP queue is held back by ``cnp_ready_i`` low, by a pause of the
       CNP class, or by the rate cap (one token per 65,535 cycles, the last one spent on
       another QP first). The hold is then lifted (``+np_hold=builder``, ``pause`` or
       ``cap``).
     - At most 64 requests (``np_queue_depth``) sent after the release, every mark either
       sent or counted in ``CNP_DROPPED``, ``CNP_QUEUE_FULL`` set and ``CNP_SENT`` equal to
       the requests taken.
   * - ``top_tx_create_under_traffic``
     - Full size. Right after reset class 0 is committed to unlimited and QPs 3, 10, 17 and
       24 are created and kept backlogged with 500-byte packets, with ``gnt_ready_i`` high
       and a report after every grant. After ``INIT_DONE`` QPs 8190, 4097 and 1000 are
       created in turn. The traffic is stopped while a create is still busy 20,000 cycles
       after its ``CMD`` write, and started again for the next. QP 8189 is created 3,000
       cycles after the traffic ends.
     - A grant and a report taken in each of the 500 cycles before each create under
       traffic, a trace record of every create, and ``CMD_BUSY`` low within 96 cycles of it.
   * - ``top_tx_paced_mode_pause``, ``_proof``
     - Full size with the timebase at 6 ns per cycle, and proof size at 30 ns
       (``+ns_per_cycle=N``). QP 20 in static class 2 and QP 40 in DCQCN class 4 (RP off),
       QPs 1 and 2 at proof size, run at 500 Mb/s with two 2,000-byte packets per round.
       After the first grants both classes are paused, committed to unlimited and back U
       cycles later, and released. Four rounds with U of 200, 50, 2,000 and 600.
     - The departure watch on every grant of both QPs, at least 14 grants held to it.
   * - ``top_tx_paced_mode_pause_random``
     - Full size at 6 ns per cycle. Classes 1 and 2 static at 1 and 2 Gb/s, classes 3 and 4
       DCQCN (RP off) with their two QPs at 1 and 3 Gb/s, every QP kept backlogged with
       2,000-byte packets. In each of 16 events a random class is paused, committed to
       unlimited and back 50 to 3,000 cycles later and released, at random points.
     - The departure watch on every grant, and at least 4 grants of every QP.

.. list-table::
   :header-rows: 1

   * - test
     - result on the current RTL
   * - ``top_tx_grant_withdraw``
     - passes: 36 withdrawals (24 pauses, 12 destroys, 7 of them beside a backlogged QP of
       the same class), none replaced
   * - ``top_tx_grant_withdraw_random``
     - passes: 175 withdrawals by pause and 19 by destroy, none replaced
   * - ``top_tx_np_destroy_queued``
     - passes: a request never presented before its QP's destroy is dropped, at the head of
       the queue or behind another, and a request presented before the destroy is sent
   * - ``top_tx_np_class_change``
     - passes: both requests go out in the new class in both rounds
   * - ``top_tx_np_depth_builder``, ``_pause``
     - pass: 64 sent after the release and 8 dropped and counted
   * - ``top_tx_np_depth_cap``
     - passes: 64 sent after the release and 8 dropped and counted
   * - ``top_tx_create_under_traffic``
     - passes: every create is seen done 24 to 29 cycles after its write, under the traffic
       and on the idle block
   * - ``top_tx_paced_mode_pause``
     - passes: every second grant 31.75 us or more after the first, against a packet time
       of 32 us less the 256 ns allowance
   * - ``top_tx_paced_mode_pause_random``
     - passes: 575 grants held to their departure bound, least margin 29.0 ns
   * - ``top_tx_paced_mode_pause_proof``
     - passes: every second grant 31.80 us or more after the first
