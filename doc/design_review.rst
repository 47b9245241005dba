=============
Design review
=============

The architecture was reviewed before design work by reading it against the requirements,
working concrete cases through it and recomputing its budgets. A second reading of the plan
later added rows 11 to 14. The changes that bound the arbiter's deficit, restart the byte count
by tag, give the notification scrub its own port, bound timer and byte waits at issue and move
the pacer's coarse heads onto a RAM were read the same way, which added rows 15 to 18. A reading of
the pacer's calendar with two fine insert families and no lap tag added row 19. A reading of the pacer's
wait buffer, narrow head loop and grant-gap rule added rows 20 to 24, of which row 21 is
open. The change that lets a grant overtake a small correction added row 25, and a reading of
that change and of the destroy rework added rows 26 to 29. A reading of the pacer's closure
plan (a fill-in grant in the arbiter, a report contract with a wait for every owed report,
heads presented from registers and a destroy that stops no mover) added rows 30 to 34. Rows 35
to 42 are faults found at the ports of the built design, with the repairs that followed; those
repairs were not read as a plan before they were built. Row 43 is a fault of that kind that is
still open. Each row below is a fault that the plan had, with the case that shows it, how bad
it is, what the design does about it, and the test or run that covers it. The tests named in
the last column are in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - 8,192 QPs of one class at equal share with 64 B payloads. Every grant needs a new QP
       from the eligible list, but a two-cycle table read lets one linked list pop only every
       two or three cycles, so grants fall to 0.33 to 0.5 per cycle. Calendar slots and timer
       wheel slots have the same limit.
     - high
     - Every list that must deliver one entry per cycle is split into four sub-lists,
       appended and walked in rotation, and each class head register is fed by a prefetch
       FIFO. The timing wheel, whose four banks walk at once, has two sub-lists per slot.
     - ``top_tx_throughput_one_64``, ``top_tx_throughput_spread_64``, ``pacer_throughput_class`` (one grant per cycle); ``twheel_load`` (walk keeps up at reset defaults)
   * - 2
     - A calendar of 1,024 slots of 16 ns spans 16.4 us, less than the 26.5 us fair-share gap
       of 8,192 QPs at 64 B, so every QP recirculates once per packet and the schedule
       pipeline needs 1.85 operations per cycle.
     - high
     - Two-level calendar: a fine level of 2,048 slots (32.8 us) and a coarse level with its
       own link tables. A packet enters the fine level once and cascades bypass the schedule
       pipeline.
     - ``top_tx_throughput_one_4k``, ``top_tx_throughput_spread_4k``, ``pacer_throughput_spread``
   * - 3
     - With separate K and T events, 8,192 QPs with a CNP every 56 us need 439 M events/s,
       132% of the event pipeline, and timers fall behind without bound.
     - high
     - One wheel node per QP at the nearer deadline; one timer event applies every passed
       deadline. The worst case at reset defaults is 88% of capacity, and the specification
       gives the load formula.
     - ``top_rp_load`` (occupancy 0.879 events per cycle against the formula's 0.879)
   * - 4
     - At congestion onset CNPs take every issue slot, the timer FIFO fills, the wheel stalls,
       its arm FIFO fills and the event pipeline stalls on an arm: a deadlock, after which
       the rx CNP FIFO overflows.
     - high
     - Units that take the event pipeline's side effects accept them ahead of their own
       work. The wheel walk pauses on a full output, and byte accounting back-pressures
       completions instead. The walk's one turn in four cycles ahead of arms is taken only
       with room for its event, so it never waits on the output.
     - ``top_rp_storm``, ``evpipe_storm``
   * - 5
     - A QP paused for 1 ms keeps its old departure time and bursts on release, about 11 Gb/s
       in the next window at Rc = 1 Gb/s. Two line-rate QPs of one class under grant
       back-pressure: the head register keeps one of them forever.
     - high
     - Next departure = max(stored, now - allowance) + gap at every point it is computed, and
       a head register keeps its QP only while no other QP of its class is eligible.
     - ``top_tx_pause_release``, ``top_tx_fair_backpressure``
   * - 6
     - A slot holds A, q, B, C. q is destroyed with its link left in place, re-created and
       activated, which rewrites q's next pointer, so B and C are lost or another list is
       entered.
     - high
     - Doubly linked lists. Destroy unlinks the QP in one operation and flushes the prefetch
       FIFOs, head registers and any presented grant before it completes.
     - ``top_tx_destroy``, ``pacer_unlink``, ``pacer_proof_unlink``
   * - 7
     - K = T = 4,000 us, a commit sets 55 us, and the next CNP asks for an earlier deadline.
       An in-place update can only move a deadline later, so about 70 decays and increases
       are missed.
     - medium
     - An arm with an earlier deadline unlinks and relinks the node.
     - ``top_rp_param_change``
   * - 8
     - A CNP request waits 300 cycles behind the rate cap while the last-CNP time holds its
       enqueue time, so two requests for one QP leave N - 292 cycles apart. Stamping in whole
       microseconds adds up to 1 us more.
     - medium
     - A pending bit set at enqueue suppresses further CNPs, and the last-CNP time is written
       in nanoseconds when the request is accepted at the port. Requests are limited to one
       per two cycles so one table write port carries both.
     - ``top_tx_np_window``
   * - 9
     - CNPs for distinct QPs arrive every cycle. A commit drain adds 8 entries to the CNP
       event FIFO that never drain, and a second commit or a same-QP pair overflows it.
     - medium
     - A commit starts only when the FIFO has room for a whole drain. The specification
       states the per-QP CNP spacing the rx port assumes (16 cycles) and counts CNPs beyond
       it as input errors.
     - ``top_rp_cnp_commit``, ``evpipe_storm``
   * - 10
     - Line-rate completions at 64 B use 0.93 operations per cycle of the byte-counter table,
       and a count restart on every CNP adds 0.49 more.
     - medium
     - The byte epoch has its own table written by the event pipeline. A completion restarts
       the count when the QP's restart tag differs from the one its count was kept under,
       and each epoch write sets the tag against a copy of the kept one, so no number of
       CNPs aliases. Stale byte events are dropped by epoch.
     - ``top_rp_bytes`` (no completion back-pressure, byte events as the model),
       ``top_rp_epoch_alias``, ``txacct_advances``, ``txacct_random``
   * - 11
     - The schedule table records which list holds a QP, but moves from a fine slot to an
       eligible list and coarse-to-fine cascades do not pass through its pipeline. A QP that
       has moved on is destroyed and the destroy edits the list it has left, so the QP is
       granted after destroy or a re-created QP is linked twice.
     - high
     - Each QP's current list and sub-list are kept in their own table, banked by QPN so
       that every move can write it. Destroy reads it only after pending moves finish.
     - ``pacer_unlink``, ``pacer_proof_unlink``, ``top_tx_destroy``
   * - 12
     - A QP at 200 Gb/s alternates 162-byte and 4,194-byte packets. A new head length takes
       effect a few cycles after the grant that exposes it, so grants charge the stale
       length and the QP sends about 372 Gb/s. Tests with one length per QP do not see it.
     - high
     - The backlog report carries a signed adjustment, the difference between the bytes
       sent and the bytes charged for an earlier grant, and the pacer moves the QP's
       departure by that many bytes at its interval.
     - ``top_tx_adj_mix`` (worst window 0.17%), ``pacer_proof_adj``, ``top_tx_adj_positive``
       (a head register holds a QP while a positive correction for it is on its way). Open:
       a QP already in a calendar slot keeps it after a negative correction, which
       ``top_tx_adj_slow_class`` shows (known issue)
   * - 13
     - One class holds a QP at 300 Gb/s and 81 QPs at 1 Gb/s. A slow QP becomes eligible
       every 16 ns and displaces the fast one from the head register, which needs at least
       7 cycles to return through the schedule and list path, so it reaches about 200 Gb/s.
     - high
     - Each class keeps a small ring in flops for displaced QPs that are due again within the
       loop time, with their departure and gap, taken in turn with the eligible list.
     - ``top_tx_fast_slow`` (fast QP within 0.11%), ``pacer_head_rule``
   * - 14
     - At K = T = 55 us and a CNP every 56 us on 8,192 QPs, a lazily re-armed node surfaces
       twice per period, so the wheel needs two arms and two surfacings per QP per 56 us,
       585 M operations/s, against one operation per cycle (333 M/s). Expiries run late and
       the next CNP restarts them, so decays and increases are lost.
     - high
     - The wheel is split into four banks by low QPN bits, each with its own node tables,
       slot lists, arm FIFO and walk, and the budget counts surfacings and relinks.
     - ``top_rp_load``, ``twheel_load`` (worst lateness 0.74 us)
   * - 15
     - CNPs in every cycle to 4,096 QPs in turn for 10 ms keep the CNP FIFO half full, so a
       due timer event issues only once per 1,025 cycles. From about the 1,333rd such event
       the wait passes 4,096 us, the 13-bit deadline compare no longer sees the deadline as
       passed, and the event's decay and increase are skipped until the QP is armed again.
       The stated bound of 51.2 ms is beyond the compare's range.
     - high
     - Deadlines are 18-bit microseconds in the context, the arms and the wheel, and
       compare modulo 2^18, so a deadline reads as passed for 131,072 us, 2.56 times the
       bound at 333 MHz (and for any ``TB_INC`` below 7.68 ns). A shorter wait at issue was
       not taken, because it makes ``top_rp_storm`` drop CNPs. A due mark carried from the
       wheel was not taken either: the wheel's own walk trails ``now_us`` by as much in this
       case, and a mark cannot tell a re-arm from the deadline it surfaced for without a
       count that can wrap just the same. The deadlines add 10 bits to the context, which
       stays on its 192 macros and within ``CMD_DATA``.
     - ``top_rp_timer_backlog`` (18 events up to 6,278 us late, each with its decay and
       increase), ``model_selftest``
   * - 16
     - CNPs of QP 7 arrive every 16 cycles and CNPs of other QPs in between. A byte event of
       QP 7 that waits behind them while its 16 CNPs are applied (about 240 cycles, less
       when the CNP FIFO drains a backlog) finds its 4-bit epoch current again and is
       applied. The specification gave 256 cycles as the threshold.
     - medium
     - A byte head that has waited 4 open cycles goes ahead of CNP and config heads, and while
       it waits no CNP or config event of any QP is issued. The epoch is 8 bits wide. A byte
       event then misses at most 110 CNPs and creates of its QP between its epoch read and its
       issue (specification, section "Byte counter"), so the epoch cannot come round under any
       load, commit or receiver stall. Holding back only the byte event's own QP, with a 4-bit
       epoch, still let a byte event behind 17 others see 16 CNPs of its QP and be applied.
     - ``evpipe_byte_wait`` (a byte event behind 17 others while its QP gets 16 CNPs, applied
       before and discarded now), ``top_rp_epoch_alias``
   * - 17
     - CNPs in every cycle keep the byte input from issue while completions arrive every
       cycle with B = 64. After 13 byte events ``cpl_ready_o`` falls, but the
       specification said it falls only while epoch writes hold the byte counter's port.
     - low
     - The specification now says ``cpl_ready_o`` falls when the byte-event queue lacks room,
       which is what the byte counter does.
     - ``top_rp_bytes`` (0 cycles low at the plan's load)
   * - 18
     - A timer head waits for QP x while CNPs of eight other QPs issue. A CNP of x reaches
       its head in the cycle the timer turns urgent, so the timer event goes first and its
       decay and increase come before the cut. The unit note said the priority is unchanged
       under the normal load.
     - low
     - The unit note now states this order. The specification already allowed it.
     - none
   * - 19
     - Without a lap tag, an insert 32 us ahead of ``now`` while the walk lags lands on a slot
       index that the walk has still to claim for the current lap, and is released 32.8 us
       early.
     - high
     - The fine ring is measured from the walk's claim pointer, so such an insert goes to the
       coarse level.
     - ``pacer_walk_lag_ring`` (a copy with the ring measured from ``now`` released QPs 1,822
       to 1,912 slots early and failed it)
   * - 20
     - Eight classes each keep one QP in their head register, reports come 40 cycles late
       with a correction on nearly every grant, so a correction enters the schedule pipeline
       every cycle or two. A destroy of a ninth QP stops the walk, cascade and pops, then
       waits for the return path and the schedule pipeline to be empty together, which never
       happens while the corrections go on. The destroy does not complete and the calendar
       stays stopped.
     - high
     - The flush drops the QP from the release registers and the wait buffer, and the
       sequencer counts the returns already past the buffer. The settle waits for that many
       returns only, and the freeze ends with the flush. The interface specification bounds a
       destroy at 2n + 96 cycles from its trace record (Commands, Destroy time).
     - ``pacer_destroy_busy`` (the RTL before took up to 134 cycles in it, 86 over its bound
       of 64 plus 2 per backlogged QP, and failed it)
   * - 21
     - The grant-gap rule of section Grants counts in *k* only QPs whose reference departure,
       which leaves out negative corrections, lies before the waiting QP's. A thousand QPs of
       a paused class placed by negative corrections just ahead of a QP of another class hold
       the walk's single append port for hundreds of cycles while *k* stays 0.
     - medium
     - Open. *k* should be counted from a lower reference that applies corrections of either
       sign and the floor.
     - none yet
   * - 22
     - A destroy under the load of ``top_tx_adj_slow_class`` ends every wait in the wait
       buffer and lets no QP wait until the destroy is done, so for a settle of thousands of
       cycles every QP is placed at its charged departure and its correction meets it in a
       calendar slot, where it is lost (32.8% off at 1 Gb/s in that window).
     - medium
     - A destroy ends the wait of the destroyed QP only, and other QPs keep waiting.
     - ``pacer_destroy_busy``, 1 to 3 Gb/s QPs within 2% of their rates (0.52% seen). The RTL
       before was 47.8% short and missed 39 folds, and a copy with the new sequencer that
       still ended every wait during a destroy was 53.5% short and missed 45
   * - 23
     - A QP kept in its head register at 2 Gb/s with a 16,383-byte head length gets five
       corrections of -16,319 bytes back to back, each below the 2^16 ns limit, and no cycle
       in between raises its narrow departure to the floor. The 19-bit difference from the
       floor wraps, the QP reads as 198 us ahead and is granted about that late.
     - low (needs reports about 200 us late)
     - A negative correction is added to the narrow departure clamped at the floor, so each
       one lands no lower than the floor. The compare with the floor runs beside the sum,
       through one carry-save row.
     - ``pacer_adj_burst`` (five corrections 6 us after a take. Before the fix the QP was not
       taken within 2,000 cycles and the full-width model check failed. After it, the QP is
       taken 12 cycles after the corrections)
   * - 24
     - A report accepted within the wait buffer's time but behind two queued entries reaches
       the check after the wait has run out, so it is not folded. The rule "a report accepted
       within about 90 cycles of its grant is folded" cannot be checked at the ports.
     - low
     - The wait is timed from the take, and a report accepted for a waiting QP extends it to
       64 cycles after the acceptance. The interface specification states the rule (Backlog
       reports).
     - ``pacer_destroy_wait_late``, reports 93 cycles after the grant, 4,830 folded of 4,830
       (the RTL before missed 89 of 2,593, some of them through row 22)
   * - 25
     - A small positive correction (below 128 ns at the QP's interval) no longer holds the
       head and is charged at a take after it reaches the head. A QP in its head register
       with several such corrections pending, or one whose take comes more than 54 cycles
       after the report, is granted before the departure the old rule of the interface
       specification gives, by up to the sum of those corrections.
     - low
     - The interface specification now states the bound (section Backlog reports): the
       correction is charged in the departure after the first grant taken 54 or more cycles
       after its report at the latest, and each such grant can come early by the sum of the
       corrections still to be charged. A pending amount of 128 ns or more in the head holds
       it, as does a correction of that size on its way.
     - ``top_tx_alt_alone``, ``top_tx_alt_alone_late``, and the departure checks once they
       follow the new rule (``top_tx_window_sweep``'s 354 Gb/s QP was up to 66.7 ns early
       against the old one)
   * - 26
     - Under the load of ``top_tx_throughput_dcqcn_settled``, a destroy that arrives while a
       long cascade runs stops the walk, the cascades and the pops until the lists have
       drained, which the destroy bound allows for 2n cycles. Once the loaded heads are
       granted the port goes idle although every QP is backlogged, which the Throughput
       section did not allow.
     - medium
     - Fixed. A destroy stops no mover. It unlinks the QP from its eligible list, flushes the
       heads and the return path, and leaves a calendar entry under a stale mark for the
       walk or the cascade to drop (row 32). The Throughput section has no destroy exception.
     - ``top_tx_destroy_loaded`` (longest run without a grant while a QP was due 1 cycle,
       584 before the destroy rework and 249 after it, the grant-gap rule counted through
       every destroy)
   * - 27
     - A QP alone in its class at 400 Gb/s, kept in its head register, is destroyed. It is
       granted until the flush takes it out of the head, 15 to 22 times after the destroy's
       trace record.
     - low
     - Fixed. The heads are flushed two cycles after the destroy reaches the pacer, and no
       grant of the QP is presented more than 16 cycles after the trace record (section
       Destroy time).
     - ``top_tx_destroy_granted`` (last grant shown 12 cycles after the trace record)
   * - 28
     - A QP at 2 Gb/s with 4,194-byte packets is kept after a take, and its report is
       accepted 90 cycles later behind ten queued entries. The QP leaves its head the cycle
       after and starts to wait, but the report was accepted while the QP was in its head,
       so it extends no wait, reaches the check about 40 cycles after the wait ran out and is
       not folded. The 8-bit take stamp also lets a QP that leaves 256 to 351 cycles after its
       grant wait.
     - low
     - Open. Reports accepted while the QP is in its head or release register should be
       marked against the last-take notes. The Pacer unit document lists both cases under
       Open issues.
     - none yet
   * - 29
     - One QP alone at 400 Gb/s switches from 162-byte to 4,194-byte packets with reports at
       once. Until the new length is in force, several grants are charged 162 bytes, and each
       correction of +4,032 bytes (80.6 ns) is below the 128 ns threshold, so none holds the
       head. They add up to about 400 ns before the head's pending amount reaches 128 ns.
     - medium
     - Open. A 100 us window across the switch is up to 0.41% fast, inside the 0.5% target
       with 0.09% to spare. With three lengths at 271.6 Gb/s (``top_tx_window_sweep``) a QP
       granted six times in a row at its short length leaves 15,024 bytes uncharged at a
       window's end, 0.51%, past the target. Holding the head once the corrections listed in the report path
       and the pending amount together reach the threshold would bound the sum.
     - ``top_tx_alt_jump`` (worst window 0.409% on the head rework, 0.026% before it)
   * - 30
     - 32 QPs at 12.5 Gb/s share a class, with 162 and 4,194-byte packets alternating and
       reports 60 cycles late. A QP that leaves its head after a 162-byte take, or is kept,
       does not wait, because its next departure at the charged length is closer than 384 ns.
       Its 4,194-byte packet is granted about 35 cycles later charged 162 bytes, the
       correction of +4,032 then meets it in a calendar slot, and a window starting at the
       early grant reads several percent low (31.9% seen).
     - high
     - A QP that leaves its head waits in the return path while a report of one of its takes
       is owed, folds every report it meets, and stops waiting at a deadline of its departure
       plus the allowance less 64 ns (section Backlog reports). The hold register for a QP
       that its head keeps is not built, so a lone QP whose head keeps it still misses.
     - ``top_tx_alt_class_late`` (worst window 0.184%). Known issues with their figures:
       ``top_tx_alt_lone_late_12g5``, ``_50g``, ``_100g`` and ``top_tx_alt_lone_400g_late``
       (a lone QP kept in its head, 1.88% to 2.72%)
   * - 31
     - 120 QPs at 1 to 10 Gb/s in one class, true head lengths, reports 40 cycles late. If
       every grant waited for its report with the wait capped only at the departure plus the
       allowance, a 10 Gb/s QP's lateness would grow to the allowance and the floor would
       eat its queueing, although its ``adj`` is always zero.
     - high
     - A QP waits only while a report of its class head's takes is owed, a report with
       ``len`` = 0 clears what it owes, and the wait ends at the deadline above, so it never
       costs rate.
     - ``top_tx_slow_class_true_late`` (every QP within 0.039%)
   * - 32
     - Class 3 is paused with its prefetch queue full, and QP q on one of its eligible lists
       is destroyed and created again in class 0 at once. Waiting for the list to drain
       blocks every command for the pause, and linking q again overwrites its one pair of
       list words, so class 3's pop later walks into class 0's list.
     - high
     - The destroy unlinks q from its eligible list in one operation, with list heads and
       tails in flops and a place table per QP. A calendar entry is marked stale and dropped
       when the walk or the cascade reaches it, and a create of a QPN with a stale entry waits
       until the entry is dropped (section Destroy time). No mover is stopped.
     - ``top_tx_destroy_paused`` (58 of 58 class-3 QPs granted after the release),
       ``top_tx_destroy_paused_recreate``, ``top_tx_destroy_loaded`` (longest run without a
       grant while a QP was due 1 cycle, was 584)
   * - 33
     - Class A (weight 2) keeps a lone 1 Gb/s QP with 4 KB packets in its head, and classes B
       and C (weight 1) are backlogged with 162-byte packets. A registered selection pointing
       at A leaves the port idle whenever A's head is not due, and a rule that lets A keep its
       turn while it is passed over either breaks the byte share bound or idles the port
       once the deficits run out.
     - medium
     - When the selected class presents nothing, a fill-in class chosen from registers among
       the classes that showed an unpaused head takes the cycle. It is credited one visit,
       charged its grant and becomes the selected class, and the class passed over loses its
       turn (section Arbitration, with both bounds derived again).
     - ``top_tx_arb_pause`` (bounds met), ``top_tx_throughput_dcqcn_settled`` (1.0000). Known
       issue: ``top_tx_arb_lone_slow`` (idle cycles after a pause of the granted class)
   * - 34
     - While 100 QPs of another class activate, reports queue behind the activations and
       ``bl_ready_o`` is low for about 20 cycles. A wait timed from the take runs out before a
       report that was sent inside the contract arrives, and its +4,032 bytes is charged a
       take late.
     - medium
     - Partly built. The wait lasts while a report is owed, and a report accepted for a
       waiting QP extends it until the report has left the input queue. Reports that activate
       nothing still queue behind activations of other QPs.
     - ``top_tx_alt_class_burst``
   * - 35
     - Classes 1 and 3 each hold a backlogged QP and ``gnt_ready_i`` is low, so QP 1's grant
       waits. Class 1 is paused, or QP 1 destroyed, and in the withdrawal cycle the fill-in
       presents QP 3 with ``gnt_valid_o`` still high. A transport that took the payload when
       valid rose sends a packet against the wrong QP.
     - high
     - No fill-in is offered in a cycle in which a grant that waited is withdrawn, so the
       withdrawal cycle stays empty. The arbiter's held-grant assertion requires the payload
       to stay or the valid to fall.
     - ``top_tx_grant_withdraw``, ``top_tx_grant_withdraw_random``, proof ``txarb_prove``
   * - 36
     - Four QPs are granted and reported in every cycle from before ``INIT_DONE``. The
       pacer's reset sweep stepped aside for every table write of the report path and the
       schedule pipeline, so it never passed QP 104, and a create of QPN 8190 waited for as
       long as the traffic ran.
     - high
     - The sweep clears only a created flag per QP in each pipeline, which creates and
       destroys alone write. It ends within ``num_qp`` cycles plus two per create or destroy.
     - ``top_tx_create_under_traffic``, ``pacer_sweep_load``
   * - 37
     - With eight QPs always eligible in one class, the four in the class head's ring overtook
       the others at every turn, because QPs on their way back through the schedule pipeline
       were not counted ahead of a ring entry (607 against 142 grants).
     - high
     - Built. A ring entry counts the QPs of its class on their way back and those in the two
       pop stages between the eligible list and the prefetch queue, a QP goes back through the
       ring only while fewer than 19 others wait, the ring holds 19 entries per class, and a
       ring entry whose slot has passed counts as waiting in the keep decision. The rule rests
       on the way back through the schedule pipeline taking 20 cycles.
     - ``top_tx_turns_*`` (2 to 40, 48, 64, 100, 300 and 1,000 QPs, late reports, two
       classes)
   * - 38
     - A 300 Gb/s QP shares a DCQCN class with 81 QPs at 1 Gb/s backlogged one every 5
       cycles. When the fast QP came back while its own report was in the head's length
       stages, the next take swapped in a gap worked out from a slow QP's interval, and the
       fast QP went round the schedule pipeline at most takes (131.7 Gb/s).
     - high
     - The head switches its gap only when the pending length differs.
     - ``top_tx_fast_slow_spread`` (0.019%)
   * - 39
     - A class of 4 us timers is committed to static mode and back within 6 us. Timer events
       of the inactive class disarmed both timers, so alpha never decayed and Rc never rose
       by timer again until the next CNP.
     - high
     - Timers of a QP in a class out of DCQCN mode or with RP disabled move their passed
       deadlines on and change nothing else, so they act within one interval plus the
       timer lateness bound of the return (section Create, destroy and class modes).
     - ``top_rp_timer_return_mode``, ``_rp_en``, ``_mode_long``, ``_mode_slow_away``
   * - 40
     - A static QP's head is shown to the arbiter while its class is unlimited and paused,
       and latched as presented. After the class returns to static mode and is released,
       the QP is granted 13 to 28 us before its departure. The same latch kept old lengths
       in heads shown while another class was granted.
     - high
     - A head is held only while the arbiter shows its grant at the port (``offer_i``), and
       a head is held back while a report of its QP with another length has waited five
       cycles or more in the report path.
     - ``top_tx_paced_mode_pause``, ``_proof``, ``_random``, ``top_tx_head_lengths_random``,
       ``_2``, the length check of every TX test
   * - 41
     - The notification point loaded its head request into the presented register while the
       arbiter could not show it. That register was not counted in the queue depth (65
       requests waited), its class was latched at the load, and a destroy did not drop it.
     - medium
     - The presented register counts toward ``np_queue_depth``, and its class and a destroy
       follow its first cycle at the port (``cnp_shown_i``).
     - ``top_tx_np_depth_builder``, ``_pause``, ``_cap``, ``top_tx_np_destroy_queued``,
       ``top_tx_np_class_change``, ``np_proof_port``
   * - 42
     - A +4,032-byte correction is reported one cycle before a rate rise of its QP. The
       schedule pipeline read the QP's interval several cycles after the report's acceptance
       and charged the correction at the new interval (137 ns instead of about 1,045 ns), so
       the QP was granted 711 ns before the reference departure of section Grants.
     - medium
     - The interval table sits in the report path and is read in the cycle the report is
       accepted, and the interval travels with the correction to the multiply.
     - ``pacer_proof_random``, the ``departures`` check of the TX tests
   * - 43
     - Eight classes of weight 1, each with two 80 Gb/s QPs of 162 to 202-byte packets and one
       or two 1 Gb/s QPs of 4,194-byte packets. A 1 Gb/s QP that falls due after its class's
       visit waits for the next visit, a round of the other classes later. The second of two
       such QPs that fall due together always waits, because one of their packets spends the
       class's visit. A round here can run up to the service bound of 189 cycles. A 100 us
       window of the QP holds only two grants at some placements, so two grants whose
       lateness differs by 56 cycles already cost 0.5%, and lateness above the allowance is
       lost as well.
     - high
     - Fixed. The bounds were the design's own, so they were changed. A class that holds a
       QP which waited for its departure is prompt and is served ahead of the round, one grant
       at a time, while its deficit is above two quanta of debt. A class without a head keeps
       its debt, and later decisions pay it back, so its bytes over *R* rounds stay within two
       quanta and one packet of *R* quanta. The service bound gains a term for the prompt
       grants of the other classes. The prompt count is armed only when the waiting QP reaches
       its class's prefetch queue and counts every take, because a count armed at the append
       ran out on ring loads ahead of the QP, and one that skipped the grants of a kept head
       let the overdue QPs of the class spend the whole debt.
     - ``top_tx_rate_slow_busy_8x1``, ``_8x2``, ``_8x3``, the ``_phase_*`` tests,
       ``top_tx_prompt_*``, ``top_tx_bound_*``, ``top_tx_destroy_corr_storm_busy``
