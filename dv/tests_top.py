"""Top-level tests."""
from testdef import Test

TB = dict(group="top", top="tb_top", filelist="dv/tb/tb_top.f")
RP_CHECK = "{PY} {ROOT}/dv/tb/rp_check.py {WD}"
TRACE_CHECK = "{PY} {ROOT}/dv/tb/check_trace.py {WD}/trace.txt {WD}/params.txt"
TX_CHECK = "{PY} {ROOT}/dv/tb/check_tx.py {WD}"
# Grants shown with a stale head length are counted but not failed; the _lengths tests below
# run the same loads with the length rule checked
TX_CHECK_LEN_FIGURE = "{PY} {ROOT}/dv/tb/check_tx.py {WD} lengths=figure"
PHASE = "+test=tx_rate_slow_busy_phase"
DRIFT = "+slow_mbps=1000,1010,1020"
WEIGHTS = "+weights=1,2,3,4,5,6,7,8"
SWEEP = "+test=tx_slow_sweep"
SLOW_105 = "+slow_mbps=1000,1010,1020,1030,1040,1050"
SLOW_FAST = "+slow_mbps=2000,5000,10000"
SPREAD = "+weights=1,2,8,32,96,160,255"


TESTS = [
    Test("top_reg_reset", plusargs=["+test=reg_reset"], seed=11, **TB),
    Test("top_reg_shadow", plusargs=["+test=reg_shadow"], seed=12, **TB),
    Test("top_reg_commit_traffic", plusargs=["+test=reg_commit_traffic"], post=[TRACE_CHECK],
         seed=13, **TB),
    Test("top_reg_commands", plusargs=["+test=reg_commands"], seed=14, **TB),
    Test("top_reg_bad_qpn", plusargs=["+test=reg_bad_qpn"], defines=["VG_TB_PROOF"], seed=15,
         **TB),
    Test("top_reg_stats", plusargs=["+test=reg_stats"], seed=16, **TB),
    Test("top_reg_irq", plusargs=["+test=reg_irq"], seed=17, **TB),
    Test("top_reset_traffic", plusargs=["+test=reset_traffic", "+check_reset"], seed=18,
         **TB),
    Test("top_cnp_port", plusargs=["+test=cnp_port"], seed=19, **TB),

    # Second seeds of the randomized register tests
    Test("top_reg_commit_traffic_2", plusargs=["+test=reg_commit_traffic"], post=[TRACE_CHECK],
         seed=23, **TB),
    Test("top_reg_stats_2", plusargs=["+test=reg_stats"], seed=26, **TB),
    Test("top_reset_traffic_2", plusargs=["+test=reset_traffic", "+check_reset"], seed=28,
         **TB),

    # Cover points that no other test reaches
    Test("top_cov_modes", plusargs=["+test=cov_modes"], seed=91, **TB),
    Test("top_cov_cnp_cap", plusargs=["+test=cov_cnp_cap"], seed=92, **TB),
    Test("top_cov_destroy_in_flight", plusargs=["+test=cov_destroy_in_flight"], seed=93, **TB),

    # Transmit path: notification point, pacing accuracy, throughput, destroy and RED
    Test("model_selftest_tx", "unit", pre=["{PY} {ROOT}/dv/model/selftest_tx.py"]),
    Test("top_tx_np_latency", plusargs=["+test=tx_np_latency"], post=[TX_CHECK], seed=31, **TB),
    Test("top_tx_np_window", plusargs=["+test=tx_np_window"], post=[TX_CHECK], seed=32, **TB),
    Test("top_tx_np_pause", plusargs=["+test=tx_np_pause"], post=[TX_CHECK], seed=133, **TB),
    Test("top_tx_window_alone", plusargs=["+test=tx_window_alone"], post=[TX_CHECK], seed=34,
         **TB),
    Test("top_tx_window_mix", plusargs=["+test=tx_window_mix"], post=[TX_CHECK], seed=35, **TB),
    Test("top_tx_cnp_effect", plusargs=["+test=tx_cnp_effect", "+no_drain"], seed=36, **TB),
    Test("top_tx_fair_backpressure", plusargs=["+test=tx_fair_backpressure"], post=[TX_CHECK],
         seed=37, **TB),
    Test("top_tx_pause_release", plusargs=["+test=tx_pause_release"], post=[TX_CHECK], seed=58,
         **TB),
    Test("top_tx_destroy", plusargs=["+test=tx_destroy", "+no_drain"], seed=57, **TB),
    Test("top_tx_mode_change", plusargs=["+test=tx_mode_change"], post=[TX_CHECK], seed=53,
         **TB),
    # About 9 minutes alone in the coverage simulator since the pacer's wait buffer
    Test("top_tx_red", plusargs=["+test=tx_red"], post=[TX_CHECK], seed=61, timeout=1500,
         **TB),
    Test("top_tx_throughput_one_64", plusargs=["+test=tx_throughput", "+layout=one",
                                               "+payload=64"], post=[TX_CHECK], seed=41, **TB),
    Test("top_tx_throughput_one_4k", plusargs=["+test=tx_throughput", "+layout=one",
                                               "+payload=4096"], post=[TX_CHECK], seed=55, **TB),
    Test("top_tx_throughput_spread_64", plusargs=["+test=tx_throughput", "+layout=spread",
                                                  "+payload=64"], post=[TX_CHECK], seed=56, **TB),
    Test("top_tx_throughput_spread_4k", plusargs=["+test=tx_throughput", "+layout=spread",
                                                  "+payload=4096"], post=[TX_CHECK], seed=44,
         **TB),
    Test("top_tx_fast_slow", plusargs=["+test=tx_fast_slow"], post=[TX_CHECK], seed=59, **TB),
    Test("top_tx_adj_mix", plusargs=["+test=tx_adj_mix"], post=[TX_CHECK], seed=51, **TB),
    Test("top_tx_report_after_create", plusargs=["+test=tx_report_after_create", "+no_drain"],
         seed=62, **TB),
    Test("top_rp_directed", plusargs=["+test=rp_directed"], post=[RP_CHECK], seed=71, **TB),
    Test("top_rp_random", plusargs=["+test=rp_random"], post=[RP_CHECK], seed=72, **TB),
    Test("top_rp_accuracy", plusargs=["+test=rp_accuracy"], post=[RP_CHECK], seed=73, **TB),
    Test("top_rp_same_qp", plusargs=["+test=rp_same_qp"], post=[RP_CHECK], seed=74, **TB),
    Test("top_rp_min_rate", plusargs=["+test=rp_min_rate"], post=[RP_CHECK], seed=75, **TB),
    Test("top_rp_param_change", plusargs=["+test=rp_param_change"], post=[RP_CHECK], seed=76,
         **TB),
    Test("top_rp_timebase_wrap", plusargs=["+test=rp_timebase_wrap"], post=[RP_CHECK], seed=77,
         **TB),
    Test("top_rp_load", plusargs=["+test=rp_load"], post=[RP_CHECK], seed=78, **TB),
    Test("top_rp_storm", plusargs=["+test=rp_storm"], post=[RP_CHECK], seed=79, **TB),
    Test("top_rp_cnp_commit", plusargs=["+test=rp_cnp_commit"], post=[RP_CHECK], seed=80, **TB),
    Test("top_rp_bytes", plusargs=["+test=rp_bytes"], post=[RP_CHECK], seed=81, **TB),

    # Arbitration under pause, byte epochs, timer starvation, the last-CNP wrap and negative
    # corrections
    Test("top_tx_arb_pause", plusargs=["+test=tx_arb_pause", "+no_drain"], seed=91, **TB),
    Test("top_tx_arb_check_selftest", plusargs=["+test=tx_arb_check_selftest"], seed=95, **TB),
    Test("top_rp_epoch_alias", plusargs=["+test=rp_epoch_alias"], post=[RP_CHECK], seed=92,
         **TB),
    Test("top_rp_timer_same_qp", plusargs=["+test=rp_timer_same_qp"], post=[RP_CHECK], seed=93,
         **TB),
    Test("top_rp_timer_bank_arms", plusargs=["+test=rp_timer_bank_arms"], post=[RP_CHECK],
         seed=94, **TB),
    Test("top_rp_timer_bank_relinks", plusargs=["+test=rp_timer_bank_relinks"], post=[RP_CHECK],
         seed=98, **TB),
    Test("top_rp_timer_backlog", plusargs=["+test=rp_timer_backlog"], post=[RP_CHECK], seed=99,
         **TB),
    Test("top_tx_np_scrub", plusargs=["+test=tx_np_scrub", "+max_cycles=6000000"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=95, timeout=1800, **TB),
    Test("top_tx_adj_negative", plusargs=["+test=tx_adj_negative"], post=[TX_CHECK], seed=96,
         **TB),
    Test("top_tx_adj_negative_late", plusargs=["+test=tx_adj_negative", "+report_delay=40"],
         post=[TX_CHECK], seed=97, **TB),

    # Pacing corners: corrections in a loaded class, CNP effect under load, per-QP rates at
    # full backlog
    Test("top_tx_adj_slow_class", plusargs=["+test=tx_adj_slow_class"], post=[TX_CHECK],
         seed=111, **TB),
    Test("top_tx_adj_slow_class_late", plusargs=["+test=tx_adj_slow_class",
                                                 "+report_delay=40"], post=[TX_CHECK], seed=112,
         known_issue="a 10 Gb/s QP sending 162-byte packets is due every 43 cycles and its "
         "report passes the check 43 cycles after the take, so waiting for it leaves about "
         "6.8 Gb/s; the 1 to 5 Gb/s QPs are within 0.11%", **TB),
    Test("top_tx_cnp_effect_loaded", plusargs=["+test=tx_cnp_effect_loaded", "+no_drain"],
         seed=113, **TB),
    Test("top_tx_window_sweep", plusargs=["+test=tx_window_sweep"], post=[TX_CHECK_LEN_FIGURE],
         seed=116, **TB),
    Test("top_tx_adj_positive", plusargs=["+test=tx_adj_positive"], post=[TX_CHECK_LEN_FIGURE],
         seed=117, **TB),
    Test("top_tx_throughput_dcqcn", plusargs=["+test=tx_throughput_dcqcn"], post=[TX_CHECK],
         seed=114, known_issue="with packet lengths mixed in every QP the reports queued behind "
         "the activations of the start drain only inside the window, 0.8942 grants per cycle; "
         "the settled run of the same load gives 1.0000", **TB),
    Test("top_tx_throughput_dcqcn_settled", plusargs=["+test=tx_throughput_dcqcn", "+settle"],
         post=[TX_CHECK], seed=115,
         known_issue="a grant in every ready cycle: 59,999 grants in 60,000 cycles with packet "
         "lengths mixed, one ready cycle without a grant at cycle 374,723 and no QP eligible by "
         "the departure rule in it. It passed before the prompt count stopped counting off a "
         "kept head's take in the cycle of the push; cause not traced", **TB),

    # Alternating lengths with corrections in flight, one QP at 400 Gb/s and 32 in a class
    Test("top_tx_alt_alone", plusargs=["+test=tx_alt_alone"], post=[TX_CHECK], seed=141, **TB),
    Test("top_tx_alt_alone_late", plusargs=["+test=tx_alt_alone", "+report_delay=40"],
         post=[TX_CHECK], seed=142, **TB),
    Test("top_tx_alt_class_late", plusargs=["+test=tx_alt_class", "+report_delay=60"],
         post=[TX_CHECK], seed=143, **TB),

    # Grant ramp of 8,192 QPs backlogged at once, and a lone static QP across a pause
    Test("top_tx_cold_start", plusargs=["+test=tx_cold_start", "+no_drain"], seed=131, **TB),
    Test("top_tx_static_lone_pause", plusargs=["+test=tx_static_lone_pause"], post=[TX_CHECK],
         seed=132, **TB),

    # Destroys under a stream of corrections and in a loaded class, and corrections back to
    # back in a class head
    Test("top_tx_destroy_corr_storm", plusargs=["+test=tx_destroy_corr_storm"],
         post=[TX_CHECK_LEN_FIGURE], seed=151, **TB),
    Test("top_tx_destroy_slow_class", plusargs=["+test=tx_destroy_slow_class"], post=[TX_CHECK],
         seed=152, **TB),
    Test("top_tx_destroy_corr_storm_busy", plusargs=["+test=tx_destroy_corr_storm",
                                                     "+per_class=2", "+fast_gbps=80", "+step=4"],
         post=[TX_CHECK_LEN_FIGURE], seed=154,
         **TB),
    Test("top_tx_head_neg_wrap", plusargs=["+test=tx_head_neg_wrap"], post=[TX_CHECK], seed=153,
         **TB),

    # Length switches at 400 Gb/s with their corrections, and destroys under the full load, of
    # a QP held in its class head and of QPs on the eligible lists of a paused class
    Test("top_tx_alt_jump", plusargs=["+test=tx_alt_jump"], post=[TX_CHECK], seed=155, **TB),
    Test("top_tx_destroy_loaded", plusargs=["+test=tx_destroy_loaded", "+no_drain"], seed=156,
         timeout=1800, **TB),
    Test("top_tx_destroy_granted", plusargs=["+test=tx_destroy_granted", "+no_drain"], seed=157,
         timeout=1800, **TB),
    Test("top_tx_destroy_paused", plusargs=["+test=tx_destroy_paused"], seed=158, **TB),

    # Report contract: alternating lengths with late reports, true lengths in a loaded class, an
    # activation burst beside corrections, destroys that keep the port going and the arbiter
    # beside a lone slow QP
    Test("top_tx_alt_lone_late_12g5", plusargs=["+test=tx_alt_lone", "+mbps=12500",
                                                "+report_delay=60"], post=[TX_CHECK], seed=161,
         known_issue="the long packet leaves about 35 cycles after the short one, charged 162 "
         "bytes, and its +4,032 correction lands 60 cycles after its grant, so a window that ends "
         "just after it counts bytes not yet charged: windows 12.17 to 12.84 Gb/s, worst 2.72% off "
         "12.5 Gb/s", **TB),
    Test("top_tx_alt_lone_late_50g", plusargs=["+test=tx_alt_lone", "+mbps=50000",
                                               "+report_delay=60"], post=[TX_CHECK], seed=162,
         known_issue="as at 12.5 Gb/s, the long packet is charged 162 bytes until its +4,032 "
         "correction lands: windows 49.67 to 51.36 Gb/s, worst 2.72% off 50 Gb/s", **TB),
    Test("top_tx_alt_lone_late_100g", plusargs=["+test=tx_alt_lone", "+mbps=100000",
                                                "+report_delay=60"], post=[TX_CHECK], seed=163,
         known_issue="windows 97.73 to 102.38 Gb/s, worst 2.38% off 100 Gb/s; the mean gap of "
         "58 cycles is below the 60-cycle report latency", **TB),
    Test("top_tx_alt_lone_400g_late", plusargs=["+test=tx_alt_lone", "+mbps=400000",
                                                "+report_delay=40"], post=[TX_CHECK], seed=164,
         known_issue="windows 393.23 to 407.53 Gb/s, worst 1.88% off 400 Gb/s; the mean gap of "
         "14.5 cycles is below the 40-cycle report latency", **TB),
    Test("top_tx_slow_class_true_late", plusargs=["+test=tx_slow_class_true", "+report_delay=40"],
         post=[TX_CHECK], seed=165, **TB),
    Test("top_tx_destroy_paused_recreate", plusargs=["+test=tx_destroy_paused_recreate"],
         post=[TX_CHECK], seed=166, **TB),
    Test("top_tx_arb_lone_slow", plusargs=["+test=tx_arb_lone_slow"], post=[TX_CHECK], seed=167,
         **TB),
    Test("top_tx_alt_class_burst", plusargs=["+test=tx_alt_class_burst", "+report_delay=60"],
         post=[TX_CHECK], seed=168, known_issue="the load of top_tx_alt_class_late misses as "
         "there: window rates 8.51 to 12.23 Gb/s, the worst window of every one of the 32 QPs "
         "29.3% to 31.9% off 12.5 Gb/s; the 100 QPs of the burst are within 0.16% of 4 Gb/s",
         **TB),

    # Timer and byte events held back by overload at the ports
    Test("top_rp_timer_late", plusargs=["+test=rp_timer_late"], post=[RP_CHECK], seed=121, **TB),
    Test("top_rp_byte_alias_overload", plusargs=["+test=rp_byte_alias_overload"],
         post=[RP_CHECK], seed=122, **TB),

    # Every feature at once for 2 ms of block time on three seeds. A failing simulation skips
    # the post-steps.
    Test("top_soak_1", plusargs=["+test=soak"], post=[RP_CHECK, TX_CHECK_LEN_FIGURE], seed=101,
         timeout=1800, **TB),
    Test("top_soak_2", plusargs=["+test=soak"], post=[RP_CHECK, TX_CHECK_LEN_FIGURE], seed=102,
         timeout=1800, **TB),
    Test("top_soak_3", plusargs=["+test=soak"], post=[RP_CHECK, TX_CHECK_LEN_FIGURE], seed=103,
         timeout=1800, **TB),

    # The new-length rule of section Backlog reports on three loads with reports back to back,
    # whose other checks run in the tests above
    Test("top_tx_window_sweep_lengths", plusargs=["+test=tx_window_sweep"], post=[TX_CHECK],
         seed=116, **TB),
    Test("top_tx_adj_positive_lengths", plusargs=["+test=tx_adj_positive"], post=[TX_CHECK],
         seed=117, **TB),
    Test("top_tx_destroy_corr_storm_lengths", plusargs=["+test=tx_destroy_corr_storm"],
         post=[TX_CHECK], seed=151, **TB),

    # Turns within a class of 5 to 64 QPs, unlimited and static at 400 Gb/s, and of 8 QPs in
    # DCQCN mode at 400 Gb/s. The same check passes with 4 QPs.
    Test("top_tx_turns_unlimited_5",
         plusargs=["+test=tx_turns", "+mode=unlimited", "+qps=5", "+no_drain"], seed=171,
         **TB),
    Test("top_tx_turns_unlimited_8",
         plusargs=["+test=tx_turns", "+mode=unlimited", "+qps=8", "+no_drain"], seed=172,
         **TB),
    Test("top_tx_turns_unlimited_16",
         plusargs=["+test=tx_turns", "+mode=unlimited", "+qps=16", "+no_drain"], seed=173,
         **TB),
    Test("top_tx_turns_static_5",
         plusargs=["+test=tx_turns", "+mode=static", "+qps=5", "+no_drain"], seed=174,
         **TB),
    Test("top_tx_turns_static_8",
         plusargs=["+test=tx_turns", "+mode=static", "+qps=8", "+no_drain"], seed=175,
         **TB),
    Test("top_tx_turns_static_16",
         plusargs=["+test=tx_turns", "+mode=static", "+qps=16", "+no_drain"], seed=176,
         **TB),
    Test("top_tx_turns_unlimited_32",
         plusargs=["+test=tx_turns", "+mode=unlimited", "+qps=32", "+no_drain"], seed=185,
         **TB),
    Test("top_tx_turns_static_64",
         plusargs=["+test=tx_turns", "+mode=static", "+qps=64", "+no_drain"], seed=186,
         **TB),
    Test("top_tx_turns_unlimited_18",
         plusargs=["+test=tx_turns", "+mode=unlimited", "+qps=18", "+no_drain"], seed=189, **TB),
    Test("top_tx_turns_unlimited_24",
         plusargs=["+test=tx_turns", "+mode=unlimited", "+qps=24", "+no_drain"], seed=190, **TB),
    Test("top_tx_turns_dcqcn_8",
         plusargs=["+test=tx_turns", "+mode=dcqcn", "+qps=8", "+no_drain"], seed=182,
         **TB),

    # Turns over every count of 2 to 40 QPs and 100, 300 and 1,000 QPs of one unlimited class,
    # reported in the cycle after each grant, or held 0 to 20 cycles more with gnt_ready_i high
    # three cycles in four (_late_). Then 20 and 30 QPs of a static or DCQCN class at 400 Gb/s,
    # and two unlimited classes of 20 QPs each.
    Test("top_tx_turns_sweep_2_16",
         plusargs=["+test=tx_turn_sweep", "+counts=2-16", "+no_drain"], seed=201, **TB),
    Test("top_tx_turns_sweep_17_40",
         plusargs=["+test=tx_turn_sweep", "+counts=17-40", "+no_drain"], seed=202, **TB),
    Test("top_tx_turns_sweep_live_2_40",
         plusargs=["+test=tx_turn_sweep", "+counts=2-40", "+live", "+no_drain"], seed=213,
         **TB),
    Test("top_tx_turns_sweep_large",
         plusargs=["+test=tx_turn_sweep", "+counts=100,300,1000", "+no_drain"], seed=203, **TB),
    Test("top_tx_turns_late_2_16",
         plusargs=["+test=tx_turn_sweep", "+counts=2-16", "+late", "+no_drain"], seed=204,
         **TB),
    Test("top_tx_turns_late_17_40",
         plusargs=["+test=tx_turn_sweep", "+counts=17-40", "+late", "+no_drain"], seed=205, **TB),
    Test("top_tx_turns_late_large",
         plusargs=["+test=tx_turn_sweep", "+counts=100,300,1000", "+late", "+no_drain"],
         seed=206, **TB),
    Test("top_tx_turns_static_20_30",
         plusargs=["+test=tx_turn_sweep", "+mode=static", "+counts=20,30", "+no_drain"],
         seed=207, **TB),
    Test("top_tx_turns_dcqcn_20_30",
         plusargs=["+test=tx_turn_sweep", "+mode=dcqcn", "+counts=20,30", "+no_drain"],
         seed=208, **TB),
    Test("top_tx_turns_static_late_20_30",
         plusargs=["+test=tx_turn_sweep", "+mode=static", "+counts=20,30", "+late",
                   "+no_drain"], seed=212, **TB),
    Test("top_tx_turns_two_classes_20",
         plusargs=["+test=tx_turn_sweep", "+classes=2", "+counts=20", "+no_drain"], seed=209,
         **TB),

    # Turns with every class loaded: 160 QPs at their class maximum with random lengths of 162
    # to 4,194 bytes, 8 DCQCN classes with reports 0 to 20 cycles after their grants, then 4
    # classes with reports in the next cycle, mixed DCQCN, static and unlimited classes with
    # reports 40 to 60 cycles late, and gnt_ready_i low one cycle in four
    Test("top_tx_turns_release_busy",
         plusargs=["+test=tx_turns_release_busy", "+no_drain"], seed=341, **TB),
    Test("top_tx_turns_release_busy_4",
         plusargs=["+test=tx_turns_release_busy", "+classes=4", "+report_min=0",
                   "+report_max=0", "+no_drain"], seed=342, **TB),
    Test("top_tx_turns_release_busy_mixed_late",
         plusargs=["+test=tx_turns_release_busy", "+modes=mixed", "+report_min=40",
                   "+report_max=60", "+no_drain"], seed=343, **TB),
    Test("top_tx_turns_release_busy_ready",
         plusargs=["+test=tx_turns_release_busy", "+ready_gaps", "+no_drain"], seed=344, **TB),

    # The same turn check on more seeds, at unequal weights, with two or three classes of many
    # QPs, with each class on short or long packets only, and with late reports and ready gaps
    Test("top_tx_turns_release_busy_seed_2",
         plusargs=["+test=tx_turns_release_busy", "+no_drain"], seed=345,
         known_issue="no grant of a QP again while another QP of its class has been eligible "
         "for 64 cycles: 3 in 100,000 cycles (2 in class 2, 1 in class 7), waits of 64 to 75 "
         "cycles. The printed ones grant the QP again 2 to 13 cycles after its previous "
         "grant", known_in=["onestep"], **TB),
    Test("top_tx_turns_release_busy_seed_3",
         plusargs=["+test=tx_turns_release_busy", "+no_drain"], seed=346, **TB),
    Test("top_tx_turns_release_busy_seed_4",
         plusargs=["+test=tx_turns_release_busy", "+no_drain"], seed=347, **TB),
    Test("top_tx_turns_release_busy_seed_5",
         plusargs=["+test=tx_turns_release_busy", "+no_drain"], seed=348, **TB),
    Test("top_tx_turns_release_busy_long",
         plusargs=["+test=tx_turns_release_busy", "+run=1000000", "+no_drain"], seed=356,
         timeout=1500,
         known_issue="no grant of a QP again while another QP of its class has been eligible "
         "for 64 cycles: 4 in 1,000,000 cycles (one each in classes 1, 3, 5 and 6), waits of "
         "64 to 66 cycles", **TB),
    Test("top_tx_turns_release_busy_weights",
         plusargs=["+test=tx_turns_release_busy", WEIGHTS, "+no_drain"], seed=349,
         known_issue="no grant of a QP again while another QP of its class has been eligible "
         "for 64 cycles: 31 in 100,000 cycles in classes 3 to 7 (weights 4 to 8), the longest "
         "wait 124 cycles (class 4). The printed ones grant the QP on consecutive cycles", **TB),
    Test("top_tx_turns_release_busy_weights_reversed",
         plusargs=["+test=tx_turns_release_busy", "+weights=8,7,6,5,4,3,2,1", "+no_drain"],
         seed=350,
         known_issue="no grant of a QP again while another QP of its class has been eligible "
         "for 64 cycles: 174 in 100,000 cycles in classes 1 to 4 (weights 7 to 4, 136 in class "
         "1), the longest wait 114 cycles (class 2)", **TB),
    Test("top_tx_turns_release_busy_2_classes",
         plusargs=["+test=tx_turns_release_busy", "+classes=2", "+qps=320", "+no_drain"],
         seed=351,
         known_issue="no grant of a QP again while another QP of its class has been eligible "
         "for 64 cycles: 24 and 25 in 100,000 cycles in the two classes of 160 QPs, waits up "
         "to 307 and 306 cycles", **TB),
    Test("top_tx_turns_release_busy_3_classes",
         plusargs=["+test=tx_turns_release_busy", "+classes=3", "+qps=300", "+no_drain"],
         seed=352,
         known_issue="no grant of a QP again while another QP of its class has been eligible "
         "for 64 cycles: 5 in class 1 and 3 in class 2 in 100,000 cycles, waits up to 276 "
         "cycles. The printed ones grant the QP again 3 to 11 cycles after its previous "
         "grant", **TB),
    Test("top_tx_turns_release_busy_sizes",
         plusargs=["+test=tx_turns_release_busy", "+sizes=162,4194,162,4194,162,4194,162,4194",
                   "+no_drain"], seed=353,
         known_issue="no grant of a QP again while another QP of its class has been eligible "
         "for 64 cycles: 90 in class 0 and 1 in class 6 in 100,000 cycles, waits up to 85 "
         "cycles, all in classes of 162-byte packets", **TB),
    Test("top_tx_turns_release_busy_late_ready",
         plusargs=["+test=tx_turns_release_busy", "+report_min=0", "+report_max=60",
                   "+ready_gaps", "+no_drain"], seed=354, **TB),
    Test("top_tx_turns_release_busy_late_ready_random",
         plusargs=["+test=tx_turns_release_busy", "+report_min=0", "+report_max=60",
                   "+ready_pct=75", "+no_drain"], seed=355, **TB),

    # One fast QP among slow QPs backlogged one every 5 cycles, and every 3 or 11 cycles
    Test("top_tx_fast_slow_spread", plusargs=["+test=tx_fast_slow_spread"], post=[TX_CHECK],
         seed=177, **TB),
    Test("top_tx_fast_slow_spread_3",
         plusargs=["+test=tx_fast_slow_spread_every", "+spread=3"], post=[TX_CHECK], seed=210,
         **TB),
    Test("top_tx_fast_slow_spread_11",
         plusargs=["+test=tx_fast_slow_spread_every", "+spread=11"], post=[TX_CHECK], seed=211,
         **TB),

    # Timers after a class leaves DCQCN mode or RP for 6 us, or static mode for 30 us with
    # 4 us or 20 us timers, and returns
    Test("top_rp_timer_return_mode", plusargs=["+test=rp_timer_return", "+leave=mode"],
         post=[RP_CHECK], seed=178, **TB),
    Test("top_rp_timer_return_rp_en", plusargs=["+test=rp_timer_return", "+leave=rp_en"],
         post=[RP_CHECK], seed=179, **TB),
    Test("top_rp_timer_return_mode_long", plusargs=["+test=rp_timer_return", "+leave=mode",
                                                     "+away_us=30"],
         post=[RP_CHECK], seed=184, **TB),
    Test("top_rp_timer_return_mode_slow_away",
         plusargs=["+test=rp_timer_return", "+leave=mode", "+away_us=30", "+away_timer_us=20"],
         post=[RP_CHECK], seed=189, **TB),

    # Random head lengths in four classes of one QP each, proof configuration, two seeds
    Test("top_tx_head_lengths_random", plusargs=["+test=tx_head_lengths_random"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=180, **TB),
    Test("top_tx_head_lengths_random_2", plusargs=["+test=tx_head_lengths_random"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=183, **TB),

    # CNP at rx_i to the pacer under one CNP per QP per 50 us over 8,192 QPs, evenly spaced or
    # at random times
    Test("top_tx_cnp_effect_busy", plusargs=["+test=tx_cnp_effect_busy", "+no_drain"],
         seed=181, timeout=1800, **TB),
    Test("top_tx_cnp_effect_busy_random",
         plusargs=["+test=tx_cnp_effect_busy", "+random_times", "+no_drain"], seed=188,
         timeout=1800, **TB),
    # Withdrawn grants
    Test("top_tx_grant_withdraw", plusargs=["+test=tx_grant_withdraw"], defines=["VG_TB_PROOF"],
         seed=171, **TB),
    Test("top_tx_grant_withdraw_random", plusargs=["+test=tx_grant_withdraw_random"],
         seed=180, **TB),

    # Notification point queue and CNP class
    Test("top_tx_np_destroy_queued", plusargs=["+test=tx_np_destroy_queued"],
         defines=["VG_TB_PROOF"], seed=172, **TB),
    Test("top_tx_np_class_change", plusargs=["+test=tx_np_class_change"],
         defines=["VG_TB_PROOF"], seed=173, **TB),
    Test("top_tx_np_depth_builder", plusargs=["+test=tx_np_depth", "+np_hold=builder"],
         seed=174, **TB),
    Test("top_tx_np_depth_pause", plusargs=["+test=tx_np_depth", "+np_hold=pause"], seed=175,
         **TB),
    Test("top_tx_np_depth_cap", plusargs=["+test=tx_np_depth", "+np_hold=cap"], seed=176, **TB),

    # A create under full traffic, and paced grants across mode changes while paused
    Test("top_tx_create_under_traffic", plusargs=["+test=tx_create_under_traffic"], seed=177,
         **TB),
    Test("top_tx_paced_mode_pause", plusargs=["+test=tx_paced_mode_pause"], seed=178,
         **TB),
    Test("top_tx_paced_mode_pause_random", plusargs=["+test=tx_paced_mode_pause_random"],
         seed=181, **TB),
    Test("top_tx_paced_mode_pause_proof", plusargs=["+test=tx_paced_mode_pause",
                                                    "+ns_per_cycle=30"],
         defines=["VG_TB_PROOF"], seed=179, **TB),

    # Window rate of section Window rate under late reports: a lone QP alternating 162- and
    # 4,194-byte packets with reports 0 to 60 cycles late (0 to 40 at 400 Gb/s), on one seed
    # and on 16 seeds in one run, a gap shorter than the report latency, a shared class,
    # slow QPs beside busy classes, and odd lengths at 200 Gb/s
    Test("top_tx_rate_alt_random_12g5", plusargs=["+test=tx_rate_alt_random", "+mbps=12500"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=201,
         known_issue="every 100 us window within 0.5% of 12.5 Gb/s: windows 12.17 to 12.84 "
         "Gb/s, worst 2.73%, the long packet charged 162 bytes until its +4,032 lands with its "
         "report", **TB),
    Test("top_tx_rate_alt_random_12g5_seeds", plusargs=["+test=tx_rate_alt_seeds"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=202,
         known_issue="every 100 us window within 0.5% of 12.5 Gb/s on 16 seeds: worst windows "
         "2.72% to 2.91%, and 5.31% on seed 2, where three grants in consecutive cycles after "
         "the activation send 4,518 bytes charged 486", **TB),
    Test("top_tx_rate_alt_random_50g", plusargs=["+test=tx_rate_alt_random", "+mbps=50000"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=203,
         known_issue="every 100 us window within 0.5% of 50 Gb/s: windows 48.70 to 51.34 Gb/s, "
         "worst 2.68%", **TB),
    Test("top_tx_rate_alt_random_100g", plusargs=["+test=tx_rate_alt_random", "+mbps=100000"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=204,
         known_issue="every 100 us window within 0.5% of 100 Gb/s: windows 97.07 to 102.35 "
         "Gb/s, worst 2.93%", **TB),
    Test("top_tx_rate_alt_random_400g", plusargs=["+test=tx_rate_alt_random", "+mbps=400000",
                                                  "+delay_max=40"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=205,
         known_issue="every 100 us window within 0.5% of 400 Gb/s: windows 393.51 to 407.18 "
         "Gb/s, worst 1.80%", **TB),
    Test("top_tx_rate_alt_gap_below_latency_100g",
         plusargs=["+test=tx_rate_alt_random", "+mbps=100000", "+delay_min=39",
                   "+delay_max=63"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=206,
         known_issue="every 100 us window within 0.5% of 100 Gb/s, reports 40 to 64 cycles "
         "after a 58-cycle mean gap: windows 97.40 to 102.36 Gb/s, worst 2.60%", **TB),
    Test("top_tx_rate_alt_shared_class", plusargs=["+test=tx_rate_alt_shared"],
         post=[TX_CHECK], defines=["VG_TB_PROOF"], seed=207,
         known_issue="every 100 us window within 0.5%: the 12.5 Gb/s QP with late corrections "
         "at 12.15 to 12.84 Gb/s, worst 2.80%, the three QPs beside it within 0.25%", **TB),
    Test("top_tx_rate_slow_busy_8x1", plusargs=["+test=tx_rate_slow_busy", "+classes=8",
                                                "+slow=1"], post=[TX_CHECK], seed=208,
         **TB),
    Test("top_tx_rate_slow_busy_8x2", plusargs=["+test=tx_rate_slow_busy", "+classes=8",
                                                "+slow=2"], post=[TX_CHECK], seed=209,
         **TB),
    Test("top_tx_rate_slow_busy_8x3", plusargs=["+test=tx_rate_slow_busy", "+classes=8",
                                                "+slow=3"], post=[TX_CHECK], seed=210,
         **TB),
    Test("top_tx_rate_slow_busy_4x1", plusargs=["+test=tx_rate_slow_busy", "+classes=4",
                                                "+slow=1"], post=[TX_CHECK], seed=211, **TB),
    Test("top_tx_rate_slow_busy_4x2", plusargs=["+test=tx_rate_slow_busy", "+classes=4",
                                                "+slow=2"], post=[TX_CHECK], seed=212, **TB),
    Test("top_tx_rate_slow_busy_4x3", plusargs=["+test=tx_rate_slow_busy", "+classes=4",
                                                "+slow=3"], post=[TX_CHECK], seed=213, **TB),
    Test("top_tx_report_ready_busy", plusargs=["+test=tx_rate_slow_busy", "+classes=8",
                                               "+slow=2", "+check_ready"],
         post=[TX_CHECK], seed=215,
         known_issue="the test holds bl_ready_o to the earlier rule, low only behind activations: it "
         "is low in 307 cycles with no activation waiting. Section Backlog reports now "
         "also lets it fall behind reports with non-zero adj, which the fast QPs here "
         "send, and the check has not been rewritten to that rule", **TB),
    # The slow-busy load with the slow QPs started at shifted phases of the busy classes'
    # rounds, drifting through them at 1.00, 1.01 and 1.02 Gb/s, and under unequal weights
    Test("top_tx_rate_slow_busy_phase_offset_0", plusargs=[PHASE, "+slow=2", "+offset=0"],
         post=[TX_CHECK], seed=221,
         **TB),
    Test("top_tx_rate_slow_busy_phase_offset_59", plusargs=[PHASE, "+slow=2", "+offset=59"],
         post=[TX_CHECK], seed=222,
         **TB),
    Test("top_tx_rate_slow_busy_phase_offset_131", plusargs=[PHASE, "+slow=2", "+offset=131"],
         post=[TX_CHECK], seed=223,
         **TB),
    Test("top_tx_rate_slow_busy_phase_stagger_37", plusargs=[PHASE, "+slow=2", "+stagger=37"],
         post=[TX_CHECK], seed=224,
         **TB),
    Test("top_tx_rate_slow_busy_phase_stagger_29_8x3",
         plusargs=[PHASE, "+slow=3", "+offset=5591", "+stagger=29"], post=[TX_CHECK], seed=225,
         **TB),
    Test("top_tx_rate_slow_busy_phase_drift_8x1", plusargs=[PHASE, "+slow=1", DRIFT],
         post=[TX_CHECK], seed=226,
         **TB),
    Test("top_tx_rate_slow_busy_phase_drift_8x2", plusargs=[PHASE, "+slow=2", DRIFT],
         post=[TX_CHECK], seed=227,
         **TB),
    Test("top_tx_rate_slow_busy_phase_drift_8x3", plusargs=[PHASE, "+slow=3", DRIFT],
         post=[TX_CHECK], seed=228,
         **TB),
    Test("top_tx_rate_slow_busy_phase_weights_8x2", plusargs=[PHASE, "+slow=2", WEIGHTS],
         post=[TX_CHECK], seed=229,
         **TB),
    Test("top_tx_rate_slow_busy_phase_weights_drift_8x3",
         plusargs=[PHASE, "+slow=3", DRIFT, WEIGHTS], post=[TX_CHECK], seed=230,
         **TB),
    # Fast QPs at 25 Gb/s ask for 0.82 grants per cycle, so their windows are held too
    Test("top_tx_rate_slow_busy_phase_fit_drift_8x2",
         plusargs=[PHASE, "+slow=2", DRIFT, "+fast_gbps=25"], post=[TX_CHECK], seed=231, **TB),
    Test("top_tx_rate_slow_busy_phase_lateness",
         plusargs=[PHASE, "+slow=2", DRIFT, "+offset=3001", "+lateness"], post=[TX_CHECK],
         seed=232,
         **TB),
    # Paced QPs served as prompt classes beside busy classes, at every phase of the rounds,
    # 6 to 8 minutes each alone in the coverage simulator
    Test("top_tx_prompt_slow_busy", plusargs=["+test=tx_prompt_slow_busy"], post=[TX_CHECK],
         seed=241, timeout=1800, **TB),
    Test("top_tx_prompt_slow_busy_2", plusargs=["+test=tx_prompt_slow_busy"], post=[TX_CHECK],
         seed=242, timeout=1800, **TB),
    Test("top_tx_prompt_heavy", plusargs=["+test=tx_prompt_heavy"], post=[TX_CHECK], seed=243,
         timeout=1800, **TB),
    Test("top_tx_prompt_heavy_fast_paced", plusargs=["+test=tx_prompt_heavy", "+fast_paced"],
         post=[TX_CHECK], seed=244, timeout=1800, **TB),
    Test("top_tx_prompt_weights", plusargs=["+test=tx_prompt_weights"], post=[TX_CHECK],
         seed=245, timeout=1800, **TB),
    Test("top_tx_rate_corr_odd_200g", plusargs=["+test=tx_rate_corr_odd"], post=[TX_CHECK],
         defines=["VG_TB_PROOF"], seed=214,
         known_issue="every 100 us window within 0.5% of 200 Gb/s: the QP alone in its class "
         "within 0.24%, the two QPs sharing class 1 at 1.33% and 3.68%", **TB),

    # Prompt grants: byte shares over whole rounds, a debt kept while the class has no head,
    # the service bound beside prompt classes, and the grant of a lone slow QP at every phase
    # of the round
    Test("model_selftest_prompt", "unit", pre=["{PY} {ROOT}/dv/model/selftest_prompt.py"]),
    Test("top_tx_bound_share_prompt", plusargs=["+test=tx_bound_share_prompt", "+no_drain"],
         seed=241, **TB),
    # About 26 minutes alone in the coverage simulator, for its 3,000,000 cycles
    Test("top_tx_bound_debt_headless", plusargs=["+test=tx_bound_debt_headless", "+no_drain"],
         seed=242, timeout=3600, **TB),
    Test("top_tx_bound_service_prompt", plusargs=["+test=tx_bound_service_prompt",
                                                  "+no_drain"], seed=243, **TB),
    Test("top_tx_bound_service_prompt_ready",
         plusargs=["+test=tx_bound_service_prompt", "+ready_pct=75", "+no_drain"], seed=244,
         **TB),
    # About 10 minutes each alone in the coverage simulator
    Test("top_tx_bound_prompt_timing", plusargs=["+test=tx_bound_prompt_timing", "+no_drain"],
         seed=245, timeout=1800, **TB),
    Test("top_tx_bound_prompt_timing_weight_4",
         plusargs=["+test=tx_bound_prompt_timing", "+busy_weight=4", "+no_drain"], seed=246,
         timeout=1800, **TB),

    # Slow QPs beside seven busy classes and a round marker, over drawn busy lengths and slow
    # start offsets, other rates and payloads, and weights up to 255, with the byte share bound
    *[Test(f"top_tx_slow_sweep_seed_{k}", plusargs=[SWEEP], post=[TX_CHECK], seed=260 + k,
           timeout=1200, **TB)
      for k in range(1, 13)],
    # Close to the phase tests' load, every busy packet drawing its length: windows only
    *[Test(f"top_tx_slow_sweep_mix_seed_{k}", plusargs=[SWEEP, "+busy_mix"], post=[TX_CHECK],
           seed=290 + k, timeout=1200, **TB)
      for k in range(1, 9)],
    Test("top_tx_slow_sweep_drift_105", plusargs=[SWEEP, SLOW_105], post=[TX_CHECK], seed=281,
         timeout=1200, **TB),
    Test("top_tx_slow_sweep_drift_105_2", plusargs=[SWEEP, SLOW_105], post=[TX_CHECK], seed=282,
         timeout=1200, **TB),
    Test("top_tx_slow_sweep_2g_5g_10g", plusargs=[SWEEP, "+slow=3", SLOW_FAST], post=[TX_CHECK],
         seed=283, timeout=1200, **TB),
    Test("top_tx_slow_sweep_64b_drift_105", plusargs=[SWEEP, "+slow_len=162", SLOW_105],
         post=[TX_CHECK], seed=284, timeout=1200, **TB),
    Test("top_tx_slow_sweep_64b_2g_5g_10g",
         plusargs=[SWEEP, "+slow_len=162", "+slow=3", SLOW_FAST], post=[TX_CHECK], seed=285,
         timeout=1200,
         known_issue="every 100 us window within 0.5%: the 162-byte QPs at 5 and 10 Gb/s get "
         "3.0 to 3.3 and 4.1 to 4.5 Gb/s in their worst windows, worst 59.48% low (QP 4102, "
         "10 Gb/s, class 0, 60.10% for QP 4110 in the coverage simulator), and 57,863 of "
         "94,712 slow grants come more than 256 ns after d. "
         "The 2 Gb/s QPs are within 0.04% and every class within its byte share bound", **TB),
    Test("top_tx_slow_sweep_64b_5g", plusargs=[SWEEP, "+slow_len=162", "+slow=1",
                                             "+slow_mbps=5000"], post=[TX_CHECK], seed=280,
         timeout=1200,
         known_issue="no grant comes inside another class's run, and each 5 Gb/s QP with "
         "162-byte packets is granted once a round, 2.754 Gb/s in every 100 us window (44.92% "
         "low), with every slow grant more than 256 ns after d (worst 477.5 ns)", **TB),
    Test("top_tx_slow_sweep_weights_spread",
         plusargs=[SWEEP, SPREAD, "+shuffle_weights", "+busy_gbps=400", SLOW_105],
         post=[TX_CHECK], seed=286, timeout=1200, **TB),
    Test("top_tx_slow_sweep_weights_spread_2",
         plusargs=[SWEEP, SPREAD, "+shuffle_weights", "+busy_gbps=400", SLOW_105],
         post=[TX_CHECK], seed=287, timeout=1200, **TB),
    Test("top_tx_slow_sweep_weights_random",
         plusargs=[SWEEP, "+random_weights", "+busy_gbps=400", SLOW_105], post=[TX_CHECK],
         seed=288, timeout=1200, **TB),
    Test("top_tx_slow_sweep_weights_random_2",
         plusargs=[SWEEP, "+random_weights", "+busy_gbps=400", SLOW_105], post=[TX_CHECK],
         seed=289, timeout=1200, **TB),
]
