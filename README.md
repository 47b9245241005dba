# verdigris-cc

DCQCN congestion control and transmit pacing for a 400 Gb/s RoCEv2 NIC, in SystemVerilog.
The block keeps reaction-point state for 8,192 queue pairs, paces every backlogged QP at its
current rate, issues one transmit grant per 333 MHz clock over 8 traffic classes, and runs
the notification point that turns ECN-marked arrivals into CNP requests.

The ports, registers and rules are specified in `doc/interface.rst`. Unit design notes are in
`doc/units/`, the review of the architecture in `doc/design_review.rst`, the verification plan
and environment in `doc/verification*.rst`, synthesis in `doc/synthesis.rst` and layout in
`doc/layout.rst`.

This is not release 1.0. The features of the requirements are all in the RTL, but the layout
has not closed, the full-size top misses 3.0 ns in the pacer before layout, and the
known-issues list below still holds an overload case that can skip a timer update.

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
| `make pnr` | layout of the top at the layout size, equivalence, gate-level test and reset from unknown state (`doc/layout.rst`) | no |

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
  FIFO is half full) and a byte event that has waited 4 go ahead of the other inputs.
- Pipelined reciprocal (8 cycles) from Rc to a per-byte interval.
- Timebase with a fractional per-cycle increment and a four-bank two-level timing wheel
  with combined K and T events, lazy re-arm, and a walk that gets one operation in four
  ahead of arms.
- Byte accounting against B, restarted on every CNP and create through a tag that cannot
  alias however many CNPs arrive without a completion.
- Pacer with 48-bit departure times and a 16-bit fraction, a 2,048-slot fine calendar and a
  coarse level built on one shared linked-list module, four-way split lists, per-class
  prefetch and head registers with a one-cycle re-grant loop, the backlog-report path with
  the `adj` correction, and destroy.
- Transmit arbiter: CNP first, deficit round robin by bytes over unpaused classes, grant
  withdrawal on pause, a deficit bounded by construction and a stated service bound.
- Notification point with the N window, pending mark, stamping at acceptance, a scrub with
  its own read port that CE traffic cannot hold off, CNP queue and global rate cap.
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
| grants per cycle, 8,192 QPs backlogged, one class and spread, 64 B and 4 KB | 1.0000 in all four | 1 | `make test`: `top_tx_throughput_*` |
| window rate error, 1 to 400 Gb/s, 64 B to 4 KB payloads | worst 0.050% | 0.5% | `make test`: `top_tx_window_mix` |
| window rate error, one QP alone at 400 Gb/s, 64 B payloads | 0.0067% | 0.5% | `make test`: `top_tx_window_alone` |
| window rate error after a class is paused for 1 ms and released | worst 0.24% | 0.5% | `make test`: `top_tx_pause_release` |
| window rate error, a 300 Gb/s QP sharing its class with 81 QPs at 1 Gb/s | 0.089% | 0.5% | `make test`: `top_tx_fast_slow` |
| window rate error, 162 and 4,194-byte packets alternating at 200 Gb/s with late head reports | 0.16% | 0.5% | `make test`: `top_tx_adj_mix` |
| window rate error at 1, 25, 100 and 400 Gb/s, heads reported at 4,194 bytes and shorter packets sent, corrections at once and 40 cycles late | worst 0.049% and 0.28% | 0.5% | `make test`: `top_tx_adj_negative`, `top_tx_adj_negative_late` |
| CNP at rx to the new rate at the pacer | 20 cycles | 32 cycles | `make test`: `top_tx_cnp_effect` |
| CE-marked packet to CNP request | 7 cycles | 64 cycles | `make test`: `top_tx_np_latency` |
| CNP requests for one QP closer than N | none in 1,595 | none | `make test`: `top_tx_np_window` |
| CNP requests closer than N or missing, CE marks in every cycle across a whole last-CNP time wrap (proof size, fast timebase) | none in 41,367 | none | `make test`: `top_tx_np_scrub` |
| longest wait of a backlogged unpaused class, eight classes of weight 1 to 255 under random pauses for 1.2 ms | 10,545 cycles against bounds of 11,869 to 18,291 | the specification's service bound | `make test`: `top_tx_arb_pause` |
| byte events after bursts of 16 to 256 CNPs with no completion | bit exact (7 of 7) | bit exact | `make test`: `top_rp_epoch_alias` |
| timer lateness, one QP with a byte event every third cycle for 200 us | 0 us | 4 us | `make test`: `top_rp_timer_same_qp` |
| timer lateness, one wheel bank with an operation in every cycle | worst 1 us | 4 us | `make test`: `top_rp_timer_bank_relinks` |
| timer lateness, a CNP in every cycle to one bank for 200 us | worst 47 us, 162 of 66,616 CNPs dropped | the specification's 51.2 ms | `make test`: `top_rp_timer_bank_arms` |
| event-pipeline occupancy, 8,192 QPs, CNPs every 56 us, K = T = 55 us | 0.8786 events per cycle, formula 0.8786 | formula | `make test`: `top_rp_load` |
| timer lateness at that load | 0 us at the event trace | 4 us (specification) | `make test`: `top_rp_load` |
| timer lateness at the wheel, same load | worst 0.74 us | 4 us | `make test`: `twheel_load` |
| completion back-pressure, 8,192 QPs cut every 50 us, completions every cycle | 0 cycles | none | `make test`: `top_rp_bytes` |
| every feature at once for 2 ms on three seeds (480 QPNs): RP state, grants, N rule, statistics, drain | every check passes | no failure | `make test`: `top_soak_1`, `top_soak_2`, `top_soak_3` |
| Jain's index, two line-rate QPs of one class under grant back-pressure | 1.000000 | reported | `make test`: `top_tx_fair_backpressure` |
| Jain's index and queue depth, four senders through a RED switch model | 0.99996, mean 153 B, max 3,366 B | reported | `make test`: `top_tx_red` |
| reciprocal worst relative error over all 2^24 rates | 1.53e-5 (2^-16.0) | 2^-15 (specification) | `make test`: `recip_sweep` |
| same-QP event spacing | exactly 3 cycles | at most 2 bubbles | `make test`: `evpipe_order`, `top_rp_same_qp` |
| AXI write and read latency | 3 and 5 cycles | specification | `make test`: `top_reg_reset` |
| mutants of the 30-row table | 28 killed, 2 waived (M25 equivalent, M27 argued) | at most 2 waived | `make mutants` |
| line and branch coverage of rtl/, whole suite | 99.9% of lines (3,295 of 3,297), 99.7% of branches (1,413 of 1,417) | 90% each | `make coverage` |
| cover points of the test plan | 49 of 49 hit | every point hit | `make coverage` |
| proofs at the proof size | 17 pass: 8 bounded (depth 14 to 24), 1 unbounded (arbiter), 2 cover runs and 6 reach goals | every proof states its depth | `make formal` |
| CI wall time on 8 cores | 19 min 31 s, with proofs beside the mutants and coverage | half an hour (aim) | `.ci/run` from a clean clone |

Synthesis figures come from `make synth` (ASAP7, slow corner, 3.0 ns, before layout); the
table and the failing paths are in `doc/synthesis.rst`.

| figure | measured | target | measured by |
|---|---|---|---|
| full-size top (8,192 QPs): cells, registers, register-file macros | 592,463 cells, 108,339 registers, 1,078 macros | reported | `make synth` |
| full-size top: worst setup slack in the top, by unit | pacer -141.6 ps (best run -80.9 ps); recip +113.6, txacct +146.2, rpalu +180.5, wheel +181.0, np +194.2, arbiter +373.7, stats +555.0, evpipe +1,076.7, csr +1,200.3, ctx +1,782.8 ps | 0 ps | `make synth` |
| full-size top: estimate after layout | -121.2 ps | 0 ps | `make synth` |
| flop arrays over 4,096 bits | one, the pacer's 16,384-bit location table (three writes per cycle) | none without a reason | `make synth` |

Layout (`make pnr`, `doc/layout.rst`) lays the top out at 512 QPs with every unit, bank,
sub-list and pipeline of the full size, because the full top is far beyond what the flow can
place and route in a release run. It has not closed: in its one attempt on the top, setup was
met at every stage that reported it (+124.8 ps after global route), but hold at the fast
corner failed after the clock tree (-352.8 ps, repair stopped at its buffer limit) and
detailed routing was stopped with 17,145 DRC violations left. A unit layout of `vg_rpalu`
from the same configuration and constraints routed every net with no DRC violation, met
setup at both corners (+36.9 ps WC, +1,061.2 ps BC), missed hold (-48.0 ps WC, -76.9 ps BC),
and its routed netlist was proved equal to its RTL. The synthesized top netlist passes
`top_cnp_port` and leaves reset from unknown state with every control output known.

## Known issues

Every test in `make test` passes in the team's simulator and in the simulator that counts
coverage, and no test is marked as a known issue. The list below holds the targets not yet
met, the checks not yet run and the weaknesses we know of.

| issue | reason or status |
|---|---|
| setup timing | in synthesis of the full top at the slow corner (before layout) the pacer misses 3.0 ns in the class head's re-grant loop (`gap` to `head` in `vg_pacer_class`), -141.6 ps in the last run and -80.9 ps at best, after two rounds of restructuring; the top's estimate after layout is -121.2 ps on the timebase to fine-calendar lateness compare. Every other unit has positive slack in the top, the reciprocal the least at +113.6 ps |
| layout | not closed: hold fails at the fast corner after the clock tree (the 100 ps clock uncertainty applies to hold too, and the port minimum delays do not count the clock tree's latency) and the detailed route of the top did not finish; no per-corner slack, routed equivalence or reset run of the routed top yet. Equivalence of the synthesized top gave no answer within an hour; it needs to be run unit by unit |
| timer lateness under overload | the stated worst case (51.2 ms at full size, with CNPs in every cycle keeping the CNP FIFO half full) exceeds the 4,096 us range of the 13-bit deadline compare, so a timer event applied more than 4,096 us late finds no passed deadline and its decay and increase are skipped until it is armed again. Lowering the wait that protects the CNP FIFO makes `top_rp_storm` drop CNPs, so the fix is a wider deadline or a due mark from the wheel |
| byte event alias under overload | a byte event is bounded to a short wait at issue, but with CNPs in nearly every cycle and the byte counter's queue full, or with issue held for about 102 cycles by back-to-back commits, it can still wait while 16 CNPs of its QP are applied and then be taken as current |
| CNP drops under overload | above the event pipeline's capacity, due timer events and urgent byte events take issue cycles from CNPs, so a CNP in every cycle for more than about 32,000 cycles, or arms into one wheel bank at one per cycle, can overflow the CNP FIFO; drops are counted and raise the CNP overflow interrupt (`top_rp_timer_bank_arms` drops 162 of 66,616) |
| pacer location table | the pacer keeps one flop array over 4,096 bits (16,384 bits) because it takes up to three writes per cycle |
| pacer correction | a negative `adj` does not move a QP already placed in a calendar slot; the late-report test measures 0.28% at worst, but no test measures many low-rate QPs in one class with large negative corrections |
| formal | the calendar proof (pacer and arbiter together, depth 20) reaches no grant within its depth, so its grant rules are checked only by the same properties in simulation; the induction runs of the event pipeline, notification point and wheel stay undecided; an event-pipeline latency bound of the proof harness fails at step 23 (the specification states no such bound) |
| mutants | two rows are waived: M25 (a RAM select that is equivalent by construction) and M27 (a pending correction in an empty head, argued unobservable; an induction equivalence check gave no answer) |
