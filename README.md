# verdigris-cc

DCQCN congestion control and transmit pacing for a 400 Gb/s RoCEv2 NIC, in SystemVerilog.
The block keeps reaction-point state for 8,192 queue pairs, paces every backlogged QP at its
current rate, issues one transmit grant per 333 MHz clock over 8 traffic classes, and runs
the notification point that turns ECN-marked arrivals into CNP requests.

The ports, registers and rules are specified in `doc/interface.rst`. Unit design notes are in
`doc/units/`, the review of the architecture in `doc/design_review.rst`, the verification plan
and environment in `doc/verification*.rst`, synthesis in `doc/synthesis.rst` and layout in
`doc/layout.rst`.

This is not release 1.0. The features of the requirements are all in the RTL, but these are
still missing: the pacer's layout has never closed (it routes clean on the platform's macro
abstract but misses setup by 815 ps), the reaction datapath misses hold at BC by 11.4 ps, the
full top misses 3.0 ns in synthesis by 75.7 ps (arbiter and pacer), one grant per cycle is not
sustained from a cold start with packet lengths mixed in every QP, the window rate misses 0.5%
for a QP granted again before its reports with alternating lengths arrive, for a class whose
reports queue behind another class's activations and for slow QPs with short packets beside
busy classes, and QPs of a fully loaded class do not always take turns.
Each is in the known-issues list below with its figure.

## Block diagram

```
               AXI4-Lite
                  |
              +--------+ parameters, commands, snapshots   +----------+
              | vg_csr |---------------------------------->| vg_stats |<-- counts
              +--------+                                   +----------+
                  | config events
 rx metadata      v
 --+--CNP--> +-----------+  read/write  +--------+
   |         | vg_evpipe |<------------>| vg_ctx |
   |   +---->|           |<--> vg_rpalu +--------+
   |   |  +->|           |
   |   |  |  +-----------+
   |   |  |    | arm   | new Rc, create, destroy
   |   |  |    v       v
   |   |  | +-----------+  +----------+  interval  +----------+ heads +----------+  grant
   |   |  +-| vg_twheel |  | vg_recip |----------->| vg_pacer |------>| vg_txarb |--------->
   |   |    +-----------+  +----------+            +----------+       +----------+ CNP req
   |   | byte events                      backlog reports --^      PFC --^  ^    ------->
   |   +---- vg_txacct <--- completions                                    |
   +--CE---> vg_np ---- CNP queue -----------------------------------------+
```

| unit | job |
|---|---|
| vg_csr | AXI4-Lite registers, shadow and active class parameters, commit, commands |
| vg_ctx | per-QP reaction-point context table with its reset sweep |
| vg_evpipe | read-modify-write event pipeline for CNP, config, byte and timer events |
| vg_rpalu | fixed-point DCQCN update rules |
| vg_recip | rate to per-byte interval, one per cycle |
| vg_twheel | timebase and the banked two-level timing wheel for the K and T timers |
| vg_txacct | per-QP byte counters against B |
| vg_np | notification point, last-CNP table, CNP queue and rate cap |
| vg_pacer | departure schedule, two-level calendar, eligible lists, class heads |
| vg_txarb | CNP first, then deficit round robin over classes, PFC masking |
| vg_stats | 64-bit counters with a snapshot bank |

## Building and testing

The test command is

    make test

It builds every testbench in the simulator and prints one line per test and a closing
`N passed, N failed` line. These targets run beside it:

| target | what it runs | in CI |
|---|---|---|
| `make lint` | the two linters and the format check on each shipped file list | yes |
| `make elab` | synthesis reads the whole design and finds no unintended latch, loop, undriven or multiply driven net | yes |
| `make mutants` | the 30 one-line faults of `dv/mutants/table.tsv`, each on a copy of the tree | yes |
| `make coverage` | the whole suite again in the simulator that counts line, branch and cover-point coverage (`doc/verification_coverage.rst`) | yes |
| `make formal` | the proofs at the proof size with their covers (`doc/verification_formal.rst`) | yes |
| `make synth` | synthesis of every unit and the full-size top at the ASAP7 slow corner (`doc/synthesis.rst`) | no |
| `make pnr` | layout of every unit at the layout size with the routed netlist's equivalence, and the top-level test and reset from unknown state on the synthesized top (`doc/layout.rst`) | no |

`.ci/run` runs the first six and counts lint, elaboration, mutants, coverage and proofs in the
closing line of `make test`. The tools and the step each one runs are listed in
`tools/README.rst`.

The software view of the registers is `sw/vg_regs.h`.

## Features

Everything listed here is in the RTL and exercised by `make test`.

- DCQCN reaction point for 8,192 QPs: CNP cut, alpha raise and decay, fast recovery,
  additive and hyper increase, both stage counters, minimum and maximum rate clamps, the
  target-clamping and hyper-increase options, per-class RP enable and mode. Rc and Rt carry
  8 bits below the 31.25 kb/s LSB so that rounding does not accumulate.
- Event pipeline with one event per cycle for distinct QPs, forwarding between same-QP
  events three cycles apart, the priority CNP, config, byte, timer, commit drains, and
  bounded waits at issue: a timer event that has waited 8 open cycles (1,024 while the CNP
  FIFO is half full) goes ahead of the other inputs, and a byte event that has waited 4 goes
  next and holds back CNP and config events meanwhile. Byte events carry an 8-bit epoch, which
  the bounded wait keeps from coming round.
- Pipelined reciprocal (8 cycles) from Rc to a per-byte interval.
- Timebase with a fractional per-cycle increment and a four-bank two-level timing wheel
  with combined K and T events, lazy re-arm, and a walk that gets one operation in four
  ahead of arms. Deadlines are 18-bit microseconds, so a timer event applied up to 131 ms
  late still finds its deadline passed. A QP's timers keep moving on while its class is out
  of DCQCN mode or has RP disabled, so they act again within one interval of the return.
- Byte accounting against B, restarted on every CNP and create through a tag that cannot
  alias however many CNPs arrive without a completion.
- Pacer with 48-bit departure times and a 16-bit fraction, a 2,048-slot fine calendar with
  separate sub-lists and append ports for new placements and for cascades from the coarse
  level, a coarse level, linked lists built on one shared module, four-way split lists, per-class
  prefetch and head registers with a one-cycle re-grant loop on a 35-bit departure, the
  backlog-report path with the `adj` correction, a wait buffer that holds a QP leaving its
  head register until every report it owes has come, up to a deadline after its departure,
  so that their corrections are folded into its next departure, class heads whose valid and
  QP come from registers and a timebase registered at the pacer's input, a head held only
  while the arbiter shows it at the port and held back while a late report of its QP with
  another length is still in the report path, a ring of 16 entries per class in which QPs
  take turns, a reset sweep of created flags that no report or return holds up, and a
  destroy that unlinks the QP from its eligible list, flushes the heads and leaves a calendar
  entry to be dropped by the walk, so that no mover stops.
- Transmit arbiter: CNP first, deficit round robin by bytes over unpaused classes, a fill-in
  class from registers when the selected class has nothing to present, grant withdrawal on
  pause or destroy with the withdrawal cycle left empty, a deficit bounded by construction
  and stated service and byte share bounds.
- Notification point with the N window, pending mark, stamping at acceptance, a scrub with
  its own read port that CE traffic cannot hold off, CNP queue and global rate cap. The
  presented request counts toward the queue depth, and its class and a destroy of its QP
  follow its first cycle at the port.
- Registers: shadow and active parameter sets with an atomic commit, commands for create,
  destroy, context read and write, timebase load and statistics snapshot, interrupt with
  enables and sticky errors. 64-bit statistics with a one-cycle snapshot.

## Measured results

Every figure below was printed by a test of `make test` (the test is named) or by the
target named. The targets are the requirements' figures.

| figure | measured | target | measured by |
|---|---|---|---|
| Rc, Rt, alpha and stage counters against the reference model | bit exact on every record (25,208 random, 186 directed) | bit exact | `make test`: `top_rp_random`, `top_rp_directed` |
| Rc against float64 over 100,000 mixed events, 100 Mb/s to 400 Gb/s | worst 0.234 of the bound, none outside | within 0.1% + 1 LSB | `make test`: `top_rp_accuracy`, `rpalu_accuracy` |
| grants per cycle, 8,192 QPs backlogged, one class and spread, 64 B and 4 KB | 1.0000 in all four | 1 | `make test`: `top_tx_throughput_one_64`, `_one_4k`, `_spread_64`, `_spread_4k` |
| grants per cycle, 8,192 QPs backlogged at DCQCN rates over 8 classes, lengths of 162 to 4,194 bytes mixed in every QP, after a settled start and from a cold start | 0.99998 settled, one ready cycle without a grant in 60,000 (fails, known issue; 1.0000 before the prompt count's last change), 0.8942 from a cold start (fails, known issue) | 1 | `make test`: `top_tx_throughput_dcqcn_settled`, `top_tx_throughput_dcqcn` |
| window rate error over every placement of a 100 us window, 1 to 400 Gb/s, 64 B to 4 KB payloads | worst 0.074% | 0.5% | `make test`: `top_tx_window_mix` |
| window rate error, one QP at 400 Gb/s in DCQCN mode and 24 QPs at random rates of 1 to 400 Gb/s with random payloads of 64 B to 4 KB | worst 0.484% (one QP at 271.6 Gb/s; see small corrections) | 0.5% | `make test`: `top_tx_window_sweep`, `_lengths` |
| window rate error, one QP alone at 400 Gb/s, 64 B payloads | 0.0090% | 0.5% | `make test`: `top_tx_window_alone` |
| window rate error after a class is paused for 1 ms and released | worst 0.24% | 0.5% | `make test`: `top_tx_pause_release` |
| window rate error, a 300 Gb/s QP sharing its class with 81 QPs at 1 Gb/s | 0.108% | 0.5% | `make test`: `top_tx_fast_slow` |
| window rate error, the same load with the slow QPs backlogged one every 5 cycles, so that they fall due in successive slots, and one every 3 and every 11 cycles | 0.019% (was 56.6% low), 0.012% and 0.013% | 0.5% | `make test`: `top_tx_fast_slow_spread`, `_3`, `_11` |
| grants per QP in 3,000 cycles, 5, 8, 16, 18, 24, 32 and 64 QPs of one class always eligible, unlimited, static and DCQCN at 400 Gb/s, 162-byte packets | equal to within one grant, and every run of N grants holds each of the N QPs (8 QPs got 607 against 142 before, 18 QPs 150 to 169) | QPs take turns (section Throughput) | `make test`: `top_tx_turns_unlimited_*`, `_static_*`, `_dcqcn_8` |
| turns over every count of 2 to 40 QPs and 100, 300 and 1,000 QPs of one unlimited class, activated before or while grants flow, reports in the next cycle or 1 to 21 cycles late with `gnt_ready_i` high three cycles in four; 20 and 30 QPs of a static or DCQCN class; two classes of 20 | every count takes turns: every run of N grants holds each QP and no QP is granted twice while another eligible one waits (17 to 24 QPs missed before) | QPs take turns | `make test`: `top_tx_turns_sweep_*`, `top_tx_turns_late_*`, `_static_20_30`, `_dcqcn_20_30`, `_static_late_20_30`, `_two_classes_20` |
| regrants of a QP while another QP of its class has been eligible for 64 cycles, 160 QPs at their class maximum in 8 or 4 DCQCN classes or 8 mixed classes, random lengths, every class taken in turn at one grant per cycle | none on seed 341, in the 4-class and mixed loads or with `gnt_ready_i` low one cycle in four (27, 2 and 13 with prefetch queues of four entries) | none (section Throughput) | `make test`: `top_tx_turns_release_busy`, `_4`, `_mixed_late`, `_ready` |
| the same rule on the 8-class load on four more seeds and for 1,000,000 cycles, at unequal weights, with 2 classes of 160 QPs or 3 of 100, with 162-byte and 4,194-byte packets in separate classes, and with reports 0 to 60 cycles late and ready gaps | 6 on seed 345 (waits up to 84 cycles) and none on three others, 4 in 1,000,000 cycles (64 to 66), 31 and 171 at unequal weights (up to 124), 53 with 2 classes (up to 306), 8 with 3 classes (up to 276), 91 in the 162-byte classes of the size mix (up to 85), none with late reports and ready gaps; each failing one is a known issue | none (section Throughput) | `make test`: `top_tx_turns_release_busy_seed_*`, `_long`, `_weights`, `_weights_reversed`, `_2_classes`, `_3_classes`, `_sizes`, `_late_ready`, `_late_ready_random` |
| held grants replaced at a withdrawal, at pauses and destroys (proof size), and under random pauses, back-pressure and destroys (full size) | none of 36 and none of 194 withdrawals (every one before this release) | none (section Grants) | `make test`: `top_tx_grant_withdraw`, `_random` |
| grants earlier than their departure after the class went unlimited and back while paused | none, least margin 29.0 ns over 575 grants of the random variant (18 to 30 us early before) | none | `make test`: `top_tx_paced_mode_pause`, `_proof`, `_random` |
| grants showing a head length older than six cycles after its report (section Backlog reports), every TX test and the soaks | none (17,086 of 87,258 before in `top_tx_destroy_corr_storm`), none of 45,018 with random lengths at the proof size | none | `make test`: the length check of every TX test, `top_tx_head_lengths_random`, `_2`, `*_lengths` |
| create after `INIT_DONE` with a grant and a report accepted in every cycle | done 24 to 29 cycles after its CMD write (over 19,995 before) | no wait beyond section Commands | `make test`: `top_tx_create_under_traffic`, unit test `pacer_sweep_load` |
| window rate error, 162 and 4,194-byte packets alternating at 200 Gb/s with late head reports | 0.020% | 0.5% | `make test`: `top_tx_adj_mix` |
| window rate error, QPs at 40 to 80 Gb/s alternating 162 and 4,194-byte packets, alone or sharing a class with seven 1 Gb/s QPs, positive corrections | worst 0.105% | 0.5% | `make test`: `top_tx_adj_positive` |
| window rate error, 120 QPs of one class at 1 to 10 Gb/s, heads reported at 4,194 bytes and 162-byte packets sent, corrections at once | worst 0.106% (was 96.1%) | 0.5% | `make test`: `top_tx_adj_slow_class` |
| the same with corrections 40 cycles late | 1 to 5 Gb/s within 0.11%, 10 Gb/s QPs at 6.85 Gb/s, 31.5% low (fails, known issue) | 0.5% | `make test`: `top_tx_adj_slow_class_late` |
| window rate error, one QP alone at 400 Gb/s, 162- and 226-byte packets alternating, reports at once and 40 cycles late | 0.0095% and 0.0243% (were 78.5% and 41.0% low) | 0.5% | `make test`: `top_tx_alt_alone`, `top_tx_alt_alone_late` |
| window rate error, 32 QPs at 12.5 Gb/s in one class, 162- and 4,194-byte packets alternating, reports 60 cycles late | worst 0.184% (was 31.9%) | 0.5% | `make test`: `top_tx_alt_class_late` |
| window rate error, a lone 1 Gb/s QP with 4 KB packets in a static class, before and after its class is paused for 100 us | 0.0079% and 0.363%, no grant before its departure | 0.5% | `make test`: `top_tx_static_lone_pause` |
| grants per cycle, 8,192 QPs of unlimited and 400 Gb/s static classes backlogged at once after reset, one report per cycle | 1.0000 over the first 8,192 grants and the next 100,000 cycles | 1 | `make test`: `top_tx_cold_start` |
| grants earlier than the departure that the specification's rule gives with every correction reported 54 cycles before, and a positive correction below 128 ns from the grant after the first grant taken 54 cycles after its report (Backlog reports), in every test that sets its rates | none | none | `make test`: the `departures` check of `top_tx_adj_*`, `top_tx_window_sweep`, `top_tx_alt_*` |
| window rate error, one QP alone at 400 Gb/s switching between runs of 162-byte and 4,194-byte packets, reports at once | worst 0.409% (0.026% before small corrections stopped holding the head; design review, row 29) | 0.5% | `make test`: `top_tx_alt_jump` |
| destroy time, from the trace record to `CMD_BUSY` low, against 96 cycles whatever the backlog (section Destroy time), every destroy of every top-level test | all within it, least margin 58 cycles (soaks) and 68 with 8,192 QPs backlogged | the specification's bound | `make test`: `top_tx_destroy`, `top_tx_destroy_loaded`, `top_soak_*` |
| window rate error of QPs in one class through ten destroys of other QPs, `top_tx_adj_slow_class` load with reports 10 cycles late | worst 0.18% (was 16.3%) | 0.5% | `make test`: `top_tx_destroy_slow_class` |
| last grant of a QP held in its class head after its destroy, against 16 cycles after the trace record | 12 cycles (was 15 to 22 grants after it) | the specification's bound | `make test`: `top_tx_destroy_granted` |
| grants per cycle through 24 destroys with 8,192 QPs backlogged | 0.93 to 1.00 from each CMD write to 64 cycles after it completes, longest run without a grant while a QP was due 15 cycles (was 584) | no stop of the port | `make test`: `top_tx_destroy_loaded` |
| a destroy on an eligible list of a paused class, the QPN created again in another class at once | 58 of 58 QPs of the paused class granted after its release, the re-created QP granted at its rate | no list corrupted, no QP lost | `make test`: `top_tx_destroy_paused`, `top_tx_destroy_paused_recreate` |
| window rate error, 120 QPs of one class at 1 to 10 Gb/s with true head lengths and reports 40 cycles late | worst 0.039% | 0.5% | `make test`: `top_tx_slow_class_true_late` |
| window rate error, one QP alone at 12.5, 50, 100 and 400 Gb/s, 162 and 4,194-byte packets alternating, reports 60 cycles late (40 at 400 Gb/s) | worst 2.72%, 2.72%, 2.38% and 1.81% (fail, known issues) | 0.5% | `make test`: `top_tx_alt_lone_late_12g5`, `_50g`, `_100g`, `top_tx_alt_lone_400g_late` |
| window rate error, the same loads with each report 0 to 60 cycles late at random (0 to 40 at 400 Gb/s), one seed and 16 seeds at 12.5 Gb/s; 100 Gb/s with reports 40 to 64 cycles late; the 12.5 Gb/s QP sharing its class with three others; QPs sharing a class at 200 Gb/s with odd lengths and reports 60 cycles late | 2.73%, 2.73% to 5.31% over the seeds, 3.26% at 50, 2.91% at 100 and 1.94% at 400 Gb/s; 3.25%; 2.77%; 2.77% (fail, known issues) | 0.5% | `make test`: `top_tx_rate_alt_random_*`, `top_tx_rate_alt_gap_below_latency_100g`, `top_tx_rate_alt_shared_class`, `top_tx_rate_corr_odd_200g` |
| window rate error of 1 Gb/s QPs with 4,194-byte packets beside two 80 Gb/s QPs in each of 8 or 4 classes, 1 to 3 slow QPs a class | worst 0.055%, 0.153% and 0.180% with 1, 2 and 3 a class in 8 classes (0.774% and 0.602% with 1 and 3 before prompt grants), within 0.12% in every 4-class load | 0.5% | `make test`: `top_tx_rate_slow_busy_8x*`, `_4x*` |
| the same load with the slow QPs started at shifted phases of the rounds, spaced apart, at 1.00, 1.01 and 1.02 Gb/s so that they drift through every phase, and under weights of 1 to 8 | worst 0.048% to 0.180% with the prompt target leaving every take of the cycle of the push uncounted, and `_drift_8x1` at 0.055%, `_offset_0` and `_offset_59` passing on this RTL. `_drift_8x1` was at 0.539% while the pacer's prompt target counted off a kept head granted again in the cycle of the push. Before prompt grants 11 of the 12 failed at 0.539% to 2.164% | 0.5% | `make test`: `top_tx_rate_slow_busy_phase_*` |
| window rate error of paced QPs beside busy classes with prompt grants: two 1.00 to 1.02 Gb/s QPs beside two 80 Gb/s QPs in each of eight classes (two draws), a 1 Gb/s QP alone in a weight-1 class beside two classes of weight 255 (and 10 and 100 Gb/s QPs in classes of weight 16 and 128), weights 1 to 8 with paced QPs at 1 to 5 Gb/s and reports 0 to 60 cycles late | worst 0.071%, 0.053%, 0.008%, 0.021% and 0.050% | 0.5% | `make test`: `top_tx_prompt_*` |
| byte share over whole rounds with prompt grants, the debt of a class whose only QP is paced at 200 Gb/s beside classes of weight 255, the service bound beside prompt classes, and the grant of a lone slow QP at every phase of the round | every class within its bound of two quanta and one packet; the paced class within its share over whole rounds; longest waits within `W_c` (1,995 cycles); the lone QP granted 0 to 1 cycles after its slot at every phase | the specification's bounds (sections Arbitration, Service bound, Byte share bound) | `make test`: `top_tx_bound_*` |
| window rate and byte share of slow QPs beside seven busy classes and a round marker, over 12 drawn busy lengths and start offsets, at 1.00 to 1.05, 2, 5 and 10 Gb/s, with 64-byte payloads and weights up to 255, and the phase tests' load over 8 draws | the 4,194-byte loads and weights pass (worst window 0.055%, share errors within 73% of the bound); 64-byte QPs at 5 and 10 Gb/s get 44% to 59% less than their rate; the 8 draws of the phase load pass on the default simulator (two missed by 0.738% and 0.941% before the prompt count's last change), and on the coverage simulator, where two others had missed before that change | 0.5%, and the byte share bound | `make test`: `top_tx_slow_sweep_*` |
| every correction charged once: bytes charged plus `adj` against the bytes sent, per QP, every transmit test that runs the TX check | balanced in every QP of every such test (QPs with reports owed at the end, lost at a reset or dropped with a destroy are left out and counted) | exact | `make test`: the contract check of every TX test |
| grant of a QP after five -16,319-byte corrections back to back in its head | 127 cycles before the grant-gap rule's deadline (was 197 us after it) | by the deadline | `make test`: `top_tx_head_neg_wrap` |
| window rate error at 1, 25, 100 and 400 Gb/s, heads reported at 4,194 bytes and shorter packets sent, corrections at once and 40 cycles late | worst 0.062% and 0.28% | 0.5% | `make test`: `top_tx_adj_negative`, `top_tx_adj_negative_late` |
| CNP at rx to the new rate at the pacer | 20 cycles, and 19 in a loaded class | 32 cycles | `make test`: `top_tx_cnp_effect`, `top_tx_cnp_effect_loaded` |
| the same under one CNP per QP per 50 us over 8,191 QPs, a completion every cycle and 55 us timers, 300 trials each | new spacing from at most 30 and 31 cycles, old spacing up to 19 and 20 cycles (the probe resolves about 7.5 cycles) | 32 cycles | `make test`: `top_tx_cnp_effect_busy`, `_busy_random` |
| CNP requests that can wait behind the packet builder, a pause of the CNP class or the rate cap, 72 marks | 64 in each case, 8 dropped and counted (65 before behind the builder or a pause) | `np_queue_depth`, 64 | `make test`: `top_tx_np_depth_builder`, `_pause`, `_cap` |
| a destroyed QP's request not yet shown at the port, and the CNP class of a request first shown after a commit of `CNP_CLASS` | dropped, and the new class, in every round | as specified (section Notification point) | `make test`: `top_tx_np_destroy_queued`, `top_tx_np_class_change` |
| timers of a QP whose class leaves DCQCN mode or RP for 6 or 30 us and returns | 100 decays and 30 timer increases in 400 us after the return, longest gap 1,332 cycles against 2,997 (none before) | within K or T plus the timer lateness bound | `make test`: `top_rp_timer_return_mode`, `_rp_en`, `_mode_long`, `_mode_slow_away` |
| CE-marked packet to CNP request | 7 cycles | 64 cycles | `make test`: `top_tx_np_latency` |
| CNP requests for one QP closer than N | none in 1,595 | none | `make test`: `top_tx_np_window` |
| CNP requests closer than N or missing, CE marks in every cycle across a whole last-CNP time wrap (proof size, fast timebase) | none in 41,367 | none | `make test`: `top_tx_np_scrub` |
| longest wait of a backlogged unpaused class, eight classes of weight 1 to 255 under random pauses for 1.2 ms | 10,386 cycles against bounds of 11,869 to 18,291 | the specification's service bound | `make test`: `top_tx_arb_pause` |
| bytes per class over every span of whole rounds without pause (44 rounds, 4,194-byte packets) against R x weight x 4,096 | off by -4,096 to +4,038 bytes (checked) | the specification's byte share bound for classes that cannot be prompt, one packet less one byte (4,193) | `make test`: `top_tx_arb_pause` |
| byte events after bursts of 16 to 256 CNPs with no completion | bit exact (7 of 7) | bit exact | `make test`: `top_rp_epoch_alias` |
| timer lateness, one QP with a byte event every third cycle for 200 us | 0 us | 4 us | `make test`: `top_rp_timer_same_qp` |
| timer lateness, one wheel bank with an operation in every cycle | worst 1 us | 4 us | `make test`: `top_rp_timer_bank_relinks` |
| timer lateness, a CNP in every cycle to one bank for 200 us | worst 47 us, 162 of 66,616 CNPs dropped | the specification's 51.2 ms | `make test`: `top_rp_timer_bank_arms` |
| timer events applied more than 4,096 us after their deadline (fast timebase, CNP FIFO held half full) | 18 such events, up to 5,208 and 6,278 us late, every one applies its decay and increase | never skipped | `make test`: `top_rp_timer_late`, `top_rp_timer_backlog` |
| byte events applied after a CNP of their QP, under CNP overload with the byte queue full and commits back to back | none of 5,006 | none | `make test`: `top_rp_byte_alias_overload` |
| event-pipeline occupancy, 8,192 QPs, CNPs every 56 us, K = T = 55 us | 0.8786 events per cycle, formula 0.8786 | formula | `make test`: `top_rp_load` |
| timer lateness at that load | 0 us at the event trace | 4 us (specification) | `make test`: `top_rp_load` |
| timer lateness at the wheel, same load | worst 0.74 us | 4 us | `make test`: `twheel_load` |
| completion back-pressure, 8,192 QPs cut every 50 us, completions every cycle | 0 cycles | none | `make test`: `top_rp_bytes` |
| every feature at once for 2 ms on three seeds (480 QPNs): RP state, grants, N rule, statistics, drain, no grant of a static class before its departure, the grant-gap rule of section Grants (at most 8 counted cycles without a grant) | every check passes; the longest run without a grant is 2 counted cycles on seed 3 | no failure | `make test`: `top_soak_1`, `top_soak_2`, `top_soak_3` |
| Jain's index, two line-rate QPs of one class under grant back-pressure | 1.000000 | reported | `make test`: `top_tx_fair_backpressure` |
| Jain's index and queue depth, four senders through a RED switch model | 0.99996, mean 153 B, max 3,366 B | reported | `make test`: `top_tx_red` |
| reciprocal worst relative error over all 2^24 rates | 1.53e-5 (2^-16.0) | 2^-15 (specification) | `make test`: `recip_sweep` |
| same-QP event spacing | exactly 3 cycles | at most 2 bubbles | `make test`: `evpipe_order`, `top_rp_same_qp` |
| AXI write and read latency | 3 and 5 cycles | specification | `make test`: `top_reg_reset` |
| mutants of the 30-row table (M04, M08, M18 and M32 left it with their lines; M33 and M34 were drawn in their places) | 28 killed, 2 waived (M25 equivalent, M27 argued) | at most 2 waived | `make mutants` |
| line and branch coverage of rtl/, whole suite (commit 30f4d37) | 99.7% of lines (4,074 of 4,087), 99.4% of branches (1,732 of 1,742); six tests listed as known issues that fail in the simulator give no data | 90% each | `make coverage` |
| cover points of the test plan (the same run) | 48 of 48 hit | every point hit | `make coverage` |
| proofs at the proof size | 19 pass: bounded proofs at depths of 14 to 24 (the calendar rules at 21), 1 unbounded (arbiter), cover runs and reach goals, the calendar's paced grant reached in step 21, in 6,062 s with 4 in parallel beside the other CI steps on 4 cores (commit 30f4d37) | every proof states its depth | `make formal` |
| CI wall time | a full `.ci/run` from a clean clone with an empty HOME on commit 30f4d37, held to 4 of the machine's 8 cores beside a layout run, passed in 114 min: lint, elaboration, mutants (28 killed, 2 waived), coverage, 19 proofs, and `make test` with 188 passed, 0 failed and 36 failing tests listed as known issues. The last full run on 8 cores, on older RTL, took 53 min 30 s. The aim of half an hour is not met | 30 min | `.ci/run` |

Synthesis figures come from `make synth` (ASAP7, slow corner, 3.0 ns, before layout); the
table and the failing paths are in `doc/synthesis.rst`. The first three rows are of the RTL of
this release (commit 94cd0c5); the fourth is older.

| figure | measured | target | measured by |
|---|---|---|---|
| full-size top (8,192 QPs): cells, registers, register-file macros | 1,051,142 cells, 166,743 registers, 1,006 macros | reported | `make synth` |
| full-size top: worst setup slack in the top, by unit | arbiter -75.7 ps (one class's deficit into another's, arbiter RTL unchanged since a run that left it at +55.3 ps), pacer -25.9 ps (a class head's departure into its own update), 26 endpoints in all; recip +70.2, wheel +171.9, rpalu +228.0, np +308.7, txacct +320.6, stats +558.9, evpipe +1,154.3, csr +1,280.9, ctx +1,931.7 ps | 0 ps | `make synth` |
| full-size top: estimate after layout | +14.5 ps | 0 ps | `make synth` |
| flop arrays over 4,096 bits | one, the pacer's 24,576-bit location table (up to five writes per cycle) | none without a reason | `make synth` (on the RTL before the calendar's second insert family; the table grew from 2 to 3 bits per QP with it) |

Layout (`make pnr`, `doc/layout.rst`) lays every unit out alone at 512 QPs (`VG_CFG_LAYOUT`),
with every bank, sub-list and pipeline of the full size, from one `pnr/config.mk` and the SDC
of synthesis, because the whole top is far past what the flow places and routes in a release
run (the first attempt, on the whole top, did not close). The ports are timed against a
clock that carries the insertion delay of the flops beyond them (50 to 100 ps). Every net
between units has a budget, an arrival time at the receiver that the sender meets 100 ps
earlier, so that the two units' shares and the top's wire add up to the 3.0 ns period, and a
unit's reset is timed for recovery and removal at both corners (`doc/layout.rst`, Budgets
between units). The full top at the layout size is synthesized and timed whole, before layout.

| figure | measured | target | measured by |
|---|---|---|---|
| units laid out and closed on the RTL of this release under the budgets between units: every net routed, no router DRC violation, no negative setup, hold, recovery or removal slack at WC and BC, routed netlist proved equal to the RTL | 9 of the 11 units (`vg_csr`, `vg_ctx`, `vg_evpipe`, `vg_np`, `vg_recip`, `vg_stats`, `vg_twheel`, `vg_txacct`, `vg_txarb`); `vg_rpalu` misses BC hold by 11.4 ps after two attempts; `vg_pacer` routes clean with a 10 um halo but misses setup by 713.1 ps | every unit | `make pnr-unit-<unit>` |
| least slack over those 9 units | WC setup +4.6 ps (`vg_evpipe`), WC hold +23.2 ps (`vg_twheel`), BC hold +1.1 ps (`vg_evpipe`), removal +22.5 ps (`vg_recip`, BC), recovery +900.1 ps (`vg_stats`, WC) | 0 ps | `make pnr-unit-<unit>` |
| `vg_twheel` layout, timer outputs from a register (commit 5a3e955), routed up to M7 | closed: WC setup +11.7 ps (a bank's sweep pointer to `arm_ready_o`), `timer_o` +315.6 ps, WC hold +23.2 ps, BC hold +3.4 ps, 267,592 nets routed, no DRC violation, routed netlist proved equal. Before the register it missed WC setup at `timer_o` by 62.2 ps | closed | `make pnr-unit-vg_twheel` |
| `vg_txarb` layout, the arbiter with prompt grants (commit 94cd0c5) | closed: WC setup +37.1 ps (`cnp_i` to `take_o`), WC hold +65.4 ps, BC setup +128.0 ps, BC hold +6.8 ps, 17,802 nets routed, no DRC violation, routed netlist proved equal | closed | `make pnr-unit-vg_txarb` |
| full top at the layout size, synthesized under the budgets (commit 94cd0c5) | 944,809 cells, 177,428 registers, 119 macros, setup -22.9 ps before layout at 2 endpoints, one class's deficit into another's in the arbiter's decision after a prompt take | 0 ps | `make pnr-top` |
| `vg_pacer` layout under the budgets, on the platform's abstract as shipped with a 10 um halo around each macro (pacer RTL of this release, commit 94524b3) | not closed: every one of 1,269,646 nets routed with no router violation, but WC setup -815.1 ps from `now_dep` to `head_valid_o` (-427.4 ps into a head's `report_hold`), WC hold -10.0 ps, WC recovery -3.9 ps, BC setup -65.1 ps and BC hold -18.4 ps; the routed netlist's equivalence check was undecided after 3,600 s (exit 2) | closed | `make pnr-unit-vg_pacer` |
| `vg_pacer` layout on a copy of the abstract with its stripes held back (no longer used by the build; commit 171706a is the last that used it) | not closed. Best run: every net routed with no DRC violation on the abstract with its stripes held back, setup met at WC and BC, hold +2.8 ps at WC and -3.2 ps at BC, routed netlist proved equal under the allowance (RTL before the wait buffer and the narrow head loop, `make pnr-unit-vg_pacer PNR_DIR=build/pnr_d2`). Latest run, on the RTL with the destroy rework and before the charge register: 674,244 nets routed, no DRC violation, WC setup -23.8 ps, WC hold -83.8 ps, BC hold -97.2 ps, worst from `now_ns_i` through a class head to `head_valid_o`, routed netlist proved equal under the allowance | closed | `make pnr-unit-vg_pacer` |
| `top_cnp_port` on the synthesized top (commit 94cd0c5) | passes, CNP request 7 cycles after the mark | passes | `make pnr-gate` |
| synthesized top from unknown state through reset (commit 94cd0c5) | every control output known over 3,055 cycles, ready in cycle 10 | every control output known | `make pnr-reset` |

## Known issues

Every test in `make test` passes in the team's simulator, except those marked as known issues
in the test list and reported as such: `top_tx_adj_slow_class_late`, `top_tx_throughput_dcqcn`,
`top_tx_alt_lone_late_12g5`, `_50g`, `_100g`, `top_tx_alt_lone_400g_late`,
`top_tx_alt_class_burst`, `top_tx_rate_alt_random_12g5`, `_12g5_seeds`, `_50g`, `_100g`,
`_400g`, `top_tx_rate_alt_gap_below_latency_100g`, `top_tx_rate_alt_shared_class`,
`top_tx_rate_corr_odd_200g`, `top_tx_report_ready_busy`, `top_tx_turns_release_busy_seed_2`,
`_long`, `_weights`, `_weights_reversed`, `_2_classes`, `_3_classes`, `_sizes`,
`top_tx_throughput_dcqcn_settled`, `top_tx_slow_sweep_64b_5g`, `_64b_2g_5g_10g` and
`pacer_turns_spread`. The list below holds the targets not yet met, the checks not yet run and the
weaknesses we know of.

| issue | reason or status |
|---|---|
| setup timing | synthesis of the full top at the slow corner on the RTL of this release misses 3.0 ns by 75.7 ps at 26 endpoints (`make synth SYNTH_TOPS=vg_top`: 1,076,037 cells, 166,716 registers, estimate after layout +11.5 ps, hold before layout -98.3 ps). The arbiter is at -75.7 ps, in the decision after a prompt take (one class's deficit into another's), and the pacer at -25.9 ps, within the -104.6 ps listed before. The pacer's class heads now register their slot test a cycle ahead, so no compare of the departure with `now` lies in front of `head_valid_o`; the queues register their flags and pick the prefetch front one-hot; the charge unit registers its ring test and the amount a correction adds; and the wait buffer forms every class's allowance beside the release pick. Runs on the same RTL of a unit spread by 40 to 130 ps with the rest of the top: the arbiter, unchanged, was at +55.3 ps in a run of this pacer before the wait buffer's change, where the pacer was at -175.4 ps from the release pick into the wait buffer |
| layout | the pacer's unit layout does not close. Its flow takes the platform's register-file abstract as shipped, with each macro snapped onto the M4 and M5 tracks after macro placement (`pnr/macro_snap.tcl`), a 10 um halo around each macro, routing up to M9 and the router's passes capped. On the pacer RTL of this release (commit 94524b3, which 94cd0c5 leaves unchanged) it routes all 1,269,646 nets with no violation, and misses WC setup by 815.1 ps (`now_dep` to `head_valid_o`, and 427.4 ps into a head's `report_hold`), WC hold by 10.0 ps, WC recovery by 3.9 ps, BC setup by 65.1 ps and BC hold by 18.4 ps; the equivalence check of the routed netlist gave no answer within its 3,600 s budget on a machine loaded with other runs (exit 2, not a pass), where on commit 30f4d37 it proved the netlist equal (`doc/layout.rst`). On commit 30f4d37 the misses were 713.1, 10.8, 2.8 and 34.3 ps. With a 5 um halo the router had left 7,515 and then 517 violations at the macro pin edges. The heads' `head_valid_o` was formed from `head_near` and `now_dep` after the registers. Each head now registers its slot test a cycle ahead, so `head_valid_o` comes from registers, and the pacer has not been laid out again on that RTL. `vg_rpalu` misses BC hold by 11.4 ps after two attempts (-31.4 ps at the first, with WC setup -13.9 ps), on the reaction loop that runs through the event pipeline without a register (`alu_i` to `alu_o`); a register there would cost a cycle of the loop and was not added. The wheel closes since its timer outputs come from a register, with +11.7 ps of WC setup at `arm_ready_o`, the AND of its banks' readies after their registers. Routed up to M9 it missed 68.0 ps at its timebase inputs, so it stays at M7. The other units were not laid out again, since their RTL did not change; the top's gate-level run and reset check were run again on this RTL and pass |
| heads presented from registers | the pacer registers its timebase where it enters, and a head's valid and QP come from the head's own registers, so no path runs from a pacer input port to `head_valid_o` or `head_o` (a timing report of a synthesized pacer netlist found none; one before the change found `now_ns_i` to `head_valid_o`). The layout report now fails on any such path. A new path runs from `bl_i` through the report path's issue stage into the head's hold registers, and one from the heads through the arbiter's grant valid (`offer_i`) back into each head's held flag and length update, beside the take. The budgets between units give the grant loop 920 ps to the arbiter and 1,720 ps back |
| corrections with late reports | a QP leaving its head register waits in the wait buffer while a report of one of its takes is owed, folds every report it meets, and leaves at the last owed report, 96 cycles after its take at most, or at a deadline of its departure plus the allowance less 64 ns. This fixed `top_tx_alt_class_late` (0.184%, was 31.9%) and keeps `top_tx_adj_slow_class` at 0.106%. The transport of `top_tx_adj_slow_class_late` reports every head at 4,194 bytes and sends 162, which the report contract of section Backlog reports does not allow (a report states the true length of the new head), and its 10 Gb/s QPs stay at 6.85 Gb/s, 31.5% low. A correction that misses its QP still costs a schedule-pipeline operation, and the issue shares for corrections are still there |
| alternating lengths, lone QP | a QP that its class head keeps after a take is not held while a report is owed, so its long packet is granted charged the short length and corrected a report later: a lone QP with 162 and 4,194-byte packets alternating and reports 60 cycles late is 2.72% off at 12.5 and 50 Gb/s and 2.38% at 100 Gb/s, and 1.81% at 400 Gb/s with reports 40 cycles late (`top_tx_alt_lone_late_*`, `top_tx_alt_lone_400g_late`). With reports 0 to 60 cycles late at random it is 2.73% to 5.31% over 16 seeds at 12.5 Gb/s, 3.26% at 50 and 2.91% at 100 Gb/s (`top_tx_rate_alt_random_*`, all known issues). Two attempts at a hold of a kept QP until the report of its take are not in this release. The second, ending at the last owed report, 96 cycles after the take or when the departure comes within 4 slots of the floor, gave 0.115%, 0.188% and 0.213% on the 60-cycle loads at 12.5, 50 and 100 Gb/s and 1.91% at 400 Gb/s, but 2.66%, 4.65% and 4.33% on the random-delay loads (a QP activated at the floor is granted several times at its activating length), and merged with the other pacer changes it took `top_tx_destroy_corr_storm` to 0.549%. A QP at 400 Gb/s with reports 40 cycles late needs about three grants per report latency, more than a hold for one report allows |
| window rate with uncharged corrections | section Backlog reports lets each correction still uncharged at a window's end move that window by up to `|adj| / (rate x 100 us)`, 5.2% for a 12.5 Gb/s QP with 4,032-byte corrections, for every QP whose gap is shorter than its report latency or that its class head keeps. The requirement's window rate has no such allowance, so for those loads the 0.5% target is missed. The worst figures measured are 5.31% (a lone 12.5 Gb/s QP, reports 0 to 60 cycles late, one of 16 seeds), 3.25% (100 Gb/s, reports 40 to 64 cycles late), 2.77% (a QP sharing its class with three others, and QPs sharing a class at 200 Gb/s with odd lengths) |
| prompt grants | a class that holds a QP which waited for its departure is served ahead of the round, one grant at a time, within two quanta of debt (interface specification, sections Arbitration and Pacer), so a slow QP beside busy classes is granted within a few cycles of being shown whatever the phase of the rounds. The bounds grow with it: the byte share error is two quanta and one packet, and the service bound gains a term for the prompt grants of the other classes (1,995 cycles for eight busy classes of weight 1 with 162-byte packets, against 189 without prompt classes). The prompt count is an estimate. It is armed when the QP reaches its class's prefetch queue and counts every take, follows at most two waiting QPs down an eligible list, and is not counted off for a QP that empties or is destroyed, so a class can stay prompt for a few takes longer than it needs, and a third waiting QP close behind two others, or a kept fast QP granted twice after the waiting QP is pushed to the prefetch queue, can leave a waiting QP shown with its class not prompt, to wait for its class's turn. With the limit bit compared on the next deficit, one grant in each of `top_tx_rate_slow_busy_phase_stagger_29_8x3` and `top_tx_prompt_weights` came about a round late (0.906% and 0.506%), cause not traced; on this RTL both pass, so they sit near the phases where it can happen. The QPs ahead of a waiting QP in its class are served in the class's turns, so a class whose eligible list is long still delays it. The arbiter's unbounded proof (`txarb_prove`) passes by k-induction, and the bounded proof at depth 20 and the simulation checkers pass |
| reports behind activations | a report that activates nothing still waits behind the activations of other QPs in the pacer's input queue. Under a burst of 100 activations in another class the load of `top_tx_alt_class_late` is 29.3% to 31.9% off (`top_tx_alt_class_burst`, known issue; design review, row 34), and from a cold start with packet lengths mixed in every QP the port gives 0.8942 grants per cycle (`top_tx_throughput_dcqcn`, known issue). The settled run of the same load gives 1.0000. The report queue holds reports also behind corrections, which share the schedule pipeline with the returns, and section Backlog reports now says so. In the busy load of `top_tx_report_ready_busy` `bl_ready_o` is low in 307 cycles with no activation waiting. That test still holds the port to the earlier rule and is a known issue. The queue no longer waits for the reports of its two check stages before it issues, which had left it five cycles without taking a report |
| arbiter idle cycles | the arbiter fills a cycle from the classes that showed an unpaused head in the previous cycle, so a grant is not guaranteed when the only heads are new in this cycle, when the fill-in class emptied with its grant in the previous cycle, or when every class with a head needs more than one visit of credit, which prompt debts make more frequent. With a lone 1 Gb/s QP in the heaviest class and pauses, no cycle of 399,603 had no grant while an unpaused class was backlogged and due (`top_tx_arb_lone_slow`, which passes since its QPs are activated while their classes are paused; the reports of later classes had been held behind the grants of the first). The arbiter's `take_tc_o` depends on `head_valid_i`, as `take_o` does |
| grant gaps | section Grants states the rule (at most 8 counted cycles without a grant while an unpaused class holds a waiting QP) and the soak checks it in every class mode. Every seed passes on the current RTL. An earlier version of this RTL gave seed 3 two runs of 9 while the only waiting QP was due by the rule of its class's mode before a commit. Seeds 1 and 3 showed the same case on the RTL with the destroy changes of design review rows 20 and 22, from a QP of a class switched from unlimited to DCQCN that kept the departure lead it had before its unlimited time. The schedule pipeline now places unlimited QPs at the floor. Three of the 8 cycles are measured, not derived, and the rule's count of QPs ahead leaves out QPs placed by negative corrections (design review, row 21) |
| destroys | a destroy stops no mover, and `CMD_BUSY` falls within 96 cycles of the trace record whatever the backlog. Under the full load of `top_tx_destroy_loaded` the port still had runs of up to 15 cycles without a grant while a QP was due inside a destroy window (0.93 grants per cycle at worst), from the eligible-list unlink, during which every pop waits two cycles. The grant-gap rule counted through those destroys finds no QP waiting with 8,192 QPs backlogged, so it checks nothing there. A create of a QPN whose old calendar entry is still linked waits with `CMD_BUSY` set until the walk drops the entry, up to 1,048,576 ns at full size, and holds every later command for that time. The place table is read by unregistered QPNs at three points whose timing has not been through synthesis |
| report wait | a report accepted while its QP is still in its head or release register extends no wait, and the 8-bit take stamp lets a QP that leaves 256 to 351 cycles after its grant wait (design review, row 28) |
| small corrections | positive corrections below 128 ns do not hold the head, and several in a row add up before the head's pending amount reaches 128 ns: a QP at 400 Gb/s switching from 162 to 4,194-byte packets has windows up to 0.409% fast against 0.5% (`top_tx_alt_jump`; design review, row 29). In `top_tx_window_sweep` a QP at 271.6 Gb/s with 4,113, 386 and 4,171-byte packets is at 0.484%, close to the limit, for the same reason; it was at 0.51% with another phase of the arbitration |
| turns under full load | with prefetch queues of eight entries per class, `top_tx_turns_release_busy_4`, `_mixed_late` and `_ready` find no QP granted again while another of its class has been eligible for 64 cycles, and neither does `top_tx_turns_release_busy` on this RTL. The same load on seed 345 and over 1,000,000 cycles, unequal weights, two or three classes of many QPs and classes of 162-byte packets beside classes of 4,194-byte packets still find such grants, with waits of 64 to 306 cycles (known issues). With 100 or 160 QPs in a class the waits of up to 306 cycles stay far below the 64 + 4k cycles that section Grants allows a due QP, since k counts nearly every backlogged QP, so it is the turn rule that these loads break. Two rules still let a head show a QP again while another QP of its class waits: a QP kept because its next QP is still in the pop stages, and a leaving QP while at most one other class shows a head. Without the first, the 300 Gb/s QP of `top_tx_fast_slow_spread_3` lost 21.7% of its window, and without the second `pacer_throughput_spread` lost 650 of 40,000 cycles. `pacer_turns_spread` (8,192 QPs over eight classes, 4 KB packets) finds 646 takes of a leaving QP ahead of waiting QPs of its class and is a known issue. They all fall in the first 1,780 cycles of its window, while the activations of the start still hold returns to five issue slots in eight of the schedule pipeline, so about three takes in eight find no way out of the head. No store behind the heads can bridge the 21,000 cycles of activations, so the mend lies in the return path, outside the class heads (pacer notes, Open issues). A yield of a kept or leaving QP to a queued QP of its class passed the unequal-weight, two-class, three-class and size-mix loads, but left 2 ready cycles without a grant in the ramp of `top_tx_cold_start` and 4 in the 100,000 cycles after it, against one grant in every ready cycle (section Throughput), so it is not in this release |
| CI time | every check of `.ci/run` runs beside the test suite in as many job slots as the machine has cores. The last full run took 114 min on 4 cores and the one before it on 8 cores 53 min 30 s, against the aim of half an hour. The coverage simulation of the top-level tests and the calendar proofs set the pace. In the coverage simulator `top_tx_bound_debt_headless` alone takes about 26 minutes, and the prompt tests 6 to 10 minutes each |
| wait buffer size | the wait buffer is 64 entries in flops (about 13,900 registers, 14 bits an entry more than before the wait for every owed report), not yet through synthesis. Its depth is kept from the buffer that folded one report. Its occupancy at one grant per cycle with reports 60 cycles late has not been measured |
| CNP drops under overload | above the event pipeline's capacity, due timer events and urgent byte events take issue cycles from CNPs (an urgent byte event holds every CNP back), so a CNP in every cycle for more than about 32,000 cycles, or arms into one wheel bank at one per cycle, can overflow the CNP FIFO; drops are counted and raise the CNP overflow interrupt (`top_rp_timer_bank_arms` drops 162 of 66,616) |
| timer deadline range | 18-bit deadlines cover a timer event applied up to 131,071 us late, 2.56 times the stated worst case L_max at 333 MHz; a slower timebase increment or about 26.6 million cycles of commit drains on top of L_max would pass it |
| pacer place table | the destroy's table of where each QP is (none, calendar, eligible list, stale) is a flop array of 2 bits per QP, 16,384 bits at full size, written by up to four moves a cycle late and by the destroy sequencer. It was part of the synthesis runs of this release, whose worst paths lie elsewhere, but its reads by three unregistered QPNs were not looked at on their own |
| correction latency | the checker holds every grant to the departure that the corrections reported 54 cycles before it give (Backlog reports). That is a lower bound only, so it finds a correction applied too late only when the grant comes early, and the cycles in which the schedule pipeline issues nothing, which the bound leaves out, cannot be seen at the ports |
| equivalence allowance | only `vg_pacer` is named in `pnr/equiv_allow.txt`, for the return FIFO and the fine level's divert FIFOs, which are read past their end. The unused select arms of the coarse level, the fine claim pointer and the list unlink are fixed in the RTL. Every other unit's reference holds no unknown, and its routed netlist is proved with unknowns of the reference matching nothing (`doc/layout.rst`) |
| hold margins | the closed units meet hold at BC with +1.1 to +12.6 ps, and the event pipeline meets WC setup by only 4.6 ps, so a small change can turn them negative. The budgets between units were set by hand from each unit's measured paths, in a table keyed by port name, and each boundary costs 250 ps of uncertainty, skew and wire, so a loop through three units pays it three times |
| timers in idle classes | a QP in a class that stays out of DCQCN mode, or with RP disabled, keeps a timer event every K until it is destroyed, which at the reset defaults is 89% of the event pipeline's capacity (88% before) and a steady stream of trace records that change nothing |
| CNP latency under load | the tests read the CNP's effect from the grant spacing of a probe QP, which resolves about 7.5 cycles, so a latency just over 32 cycles would be caught only in some trials, and with every QP backlogged the probe cannot measure it at all |
| formal | the calendar proof (pacer and arbiter at the proof size, all tables cleared at power-up) reaches a paced grant in step 21 (`calendar_reach_take`) and passes its rules at depth 21 (`calendar_rules`), which checks the first heads but no grant. At depth 24 (`calendar_grants`, listed as a known issue of the proofs) it failed the new-length rule in step 21 on a report queued behind a create, and with the class heads' holds of late reports it is undecided after 3,000 s in step 21. The proofs no longer cover tables that power up with leftover contents. The induction runs of the event pipeline, notification point and wheel stay undecided |
| mutants | two rows are waived: M25 (a RAM select that is equivalent by construction) and M27 (a pending correction in an empty head, argued unobservable; an induction equivalence check gave no answer). The argument for M27 was written before the narrow head loop gave `add_pending` the further job of a deferred charge and has not been made again. M04, M08, M18 and M32 left the table with their lines (M32 with the class head's later-ahead flag, which the heads from registers fold into their report hold), and M33 and M34 were drawn in their places |
