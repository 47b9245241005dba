# verdigris-cc

DCQCN congestion control and transmit pacing for a 400 Gb/s RoCEv2 NIC, in SystemVerilog.
The block keeps reaction-point state for 8,192 queue pairs, paces every backlogged QP at its
current rate, issues one transmit grant per 333 MHz clock over 8 traffic classes, and runs
the notification point that turns ECN-marked arrivals into CNP requests.

The ports, registers and rules are specified in `doc/interface.rst`. Unit design notes are in
`doc/units/`, the review of the architecture in `doc/design_review.rst`, and the
verification plan and environment in `doc/verification*.rst`.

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
`N passed, N failed` line. `make lint` runs the two linters and the format check on each
shipped file list (`rtl/vg_top.f` and `rtl/vg_top_asap7.f`), and `make elab` checks that
synthesis reads the whole design with no unintended latch, combinational loop, undriven or
multiply driven net. `.ci/run` runs all three. The tools and the step each one runs are
listed in `tools/README.rst`.

The software view of the registers is `sw/vg_regs.h`.

## Features

Everything listed here is in the RTL and exercised by `make test`.

- DCQCN reaction point for 8,192 QPs: CNP cut, alpha raise and decay, fast recovery,
  additive and hyper increase, both stage counters, minimum and maximum rate clamps, the
  target-clamping and hyper-increase options, per-class RP enable and mode. Rc and Rt carry
  8 bits below the 31.25 kb/s LSB so that rounding does not accumulate.
- Event pipeline with one event per cycle for distinct QPs, forwarding between same-QP
  events three cycles apart, the priority CNP, config, byte, timer, and commit drains.
- Pipelined reciprocal (8 cycles) from Rc to a per-byte interval.
- Timebase with a fractional per-cycle increment and a four-bank two-level timing wheel
  with combined K and T events and lazy re-arm.
- Byte accounting against B with a separate epoch table.
- Pacer with 48-bit departure times and a 16-bit fraction, a 2,048-slot fine calendar and a
  coarse level, four-way split lists, per-class prefetch and head registers with a one-cycle
  re-grant loop, the backlog-report path with the `adj` correction, and destroy.
- Transmit arbiter: CNP first, deficit round robin by bytes over unpaused classes, grant
  withdrawal on pause.
- Notification point with the N window, pending mark, stamping at acceptance, scrub, CNP
  queue and global rate cap.
- Registers: shadow and active parameter sets with an atomic commit, commands for create,
  destroy, context read and write, timebase load and statistics snapshot, interrupt with
  enables and sticky errors. 64-bit statistics with a one-cycle snapshot.

## Measured results

Every figure below was printed by a test of `make test` (the test is named) or by the
target named. The targets are the requirements' figures.

| figure | measured | target | measured by |
|---|---|---|---|
| Rc, Rt, alpha and stage counters against the reference model | bit exact on every record (18,470 random, 184 directed) | bit exact | `make test`: `top_rp_random`, `top_rp_directed` |
| Rc against float64 over 100,000 mixed events, 100 Mb/s to 400 Gb/s | worst 0.23 of the bound, none outside | within 0.1% + 1 LSB | `make test`: `top_rp_accuracy`, `rpalu_accuracy` |
| grants per cycle, 8,192 QPs backlogged, one class and spread, 64 B and 4 KB | 1.0000 in all four | 1 | `make test`: `top_tx_throughput_*` |
| window rate error, 1 to 400 Gb/s, 64 B to 4 KB payloads | worst 0.047% | 0.5% | `make test`: `top_tx_window_mix` |
| window rate error, one QP alone at 400 Gb/s, 64 B payloads | 0.0067% | 0.5% | `make test`: `top_tx_window_alone` |
| window rate error after a class is paused for 1 ms and released | worst 0.24% | 0.5% | `make test`: `top_tx_pause_release` |
| window rate error, a 300 Gb/s QP sharing its class with 81 QPs at 1 Gb/s | 0.089% | 0.5% | `make test`: `top_tx_fast_slow` |
| window rate error, 162 and 4,194-byte packets alternating at 200 Gb/s with late head reports | 0.16% | 0.5% | `make test`: `top_tx_adj_mix` |
| CNP at rx to the new rate at the pacer | 20 cycles | 32 cycles | `make test`: `top_tx_cnp_effect` |
| CE-marked packet to CNP request | 7 cycles | 64 cycles | `make test`: `top_tx_np_latency` |
| CNP requests for one QP closer than N | none in 1,596 | none | `make test`: `top_tx_np_window` |
| event-pipeline occupancy, 8,192 QPs, CNPs every 56 us, K = T = 55 us | 0.8786 events per cycle, formula 0.8786 | formula | `make test`: `top_rp_load` |
| timer lateness at that load | 0 us at the event trace | 4 us (specification) | `make test`: `top_rp_load` |
| timer lateness at the wheel, same load | worst 0.65 us | 4 us | `make test`: `twheel_load` |
| completion back-pressure, 8,192 QPs cut every 50 us, completions every cycle | 0 cycles | none | `make test`: `top_rp_bytes` |
| Jain's index, two line-rate QPs of one class under grant back-pressure | 1.000000 | reported | `make test`: `top_tx_fair_backpressure` |
| Jain's index and queue depth, four senders through a RED switch model | 0.99994, mean 153 B, max 3,366 B | reported | `make test`: `top_tx_red` |
| reciprocal worst relative error over all 2^24 rates | 1.53e-5 (2^-16.0) | 2^-15 (specification) | `make test`: `recip_sweep` |
| same-QP event spacing | exactly 3 cycles | at most 2 bubbles | `make test`: `evpipe_order`, `top_rp_same_qp` |
| mutants of the 30-row table | 28 killed, 2 waived | at most 2 waived | `make mutants` |
| AXI write and read latency | 3 and 5 cycles | specification | `make test`: `top_reg_reset` |

Synthesis figures come from `make synth` (ASAP7, slow corner, 3.0 ns, before layout); the
table and the failing paths are in `doc/synthesis.rst`.

| figure | measured | target | measured by |
|---|---|---|---|
| full-size top (8,192 QPs): cells, register-file macros | 767,856 cells, 1,064 macros | reported | `make synth` |
| full-size top: worst setup slack at the slow corner | -132.8 ps in the pacer, -36.4 ps in the reaction datapath; wheel +55 ps, arbiter +269 ps | 0 ps | `make synth` |

## Known issues

Every test in `make test` passes; no test is marked as a known issue. The list below holds
the targets not yet met, the checks not yet run and the weaknesses we know of.

| issue | reason or status |
|---|---|
| setup timing | in synthesis of the full top at the slow corner (before layout) the pacer misses 3.0 ns by 47 to 260 ps from run to run (best -47.3 ps, last -132.8 ps; the head loop's 64-bit compare and add, and a class-mode port into the head's gap register) and the reaction datapath by up to 36 ps; figures move by up to 200 ps between runs. The arbiter (was -211 ps) and the wheel bank (was up to -518 ps) were fixed |
| arbiter deficit | a class that is selected while paused keeps a positive deficit and is credited again on release; at weight 255 three such pauses can overflow its 22-bit deficit and starve it (the arbiter's own bound assertion fires under random pause traffic) |
| byte epoch | the epoch is 4 bits, so a QP whose epoch advances 16 times with no completion in between continues its old byte count |
| timer starvation | timer events rank last at issue, so higher-priority events for one QP (byte events every three cycles) delay its timers without bound; a stream of arms into one wheel bank starves that bank's walk |
| notification scrub | the scrub uses only cycles without a CE mark; marks in more than about 90% of cycles for a whole second could let a last-CNP time alias |
| pacer correction | a negative `adj` does not move a QP already placed in a calendar slot, so it can be late by up to the corrected amount |
| Verilator reset propagation | under Verilator, a reset written through the testbench's virtual interface reaches the design only at the next clock edge, so `top_reset_traffic` fails there; the suite runs in the team's simulator, where it passes |
| formal | the unbounded proofs of the event pipeline, notification point and wheel are undecided, and the bounded event-pipeline proof (depth 16) matches no CNP, byte or timer record; `make formal` runs outside CI |
| coverage | line and branch coverage is not yet measured or in CI |
| layout | `make pnr` (layout, equivalence of routed netlists, gate-level start from X) is not yet written or run |
| mutants | two of the 30 rows are waived, both in the pacer: M08 (walk preference of the fine calendar, which no test yet exercises with a continuously ready diverted source) and M27 (a correction left pending in an empty head, argued unobservable but not proved) |
| pacer list code | the coarse, fine and eligible list modules of the pacer repeat their linked-list handling instead of sharing one module |
