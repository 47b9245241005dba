"""Unit testbenches."""
from testdef import Test

RPALU_VECTORS = "{PY} {ROOT}/dv/unit/rpalu/rpalu_vectors.py"
EVPIPE_REPLAY = "{PY} {ROOT}/dv/unit/evpipe/evpipe_replay.py --wd {WD}"

TESTS = [
    Test("model_selftest", "unit", pre=["{PY} {ROOT}/dv/model/selftest.py"]),
    Test("rpalu_exact", "unit", top="tb_rpalu", filelist="dv/unit/rpalu/rpalu.f", seed=1,
         pre=[RPALU_VECTORS + " exact --seed 1 --wd {WD}"]),
    Test("rpalu_accuracy", "unit", top="tb_rpalu", filelist="dv/unit/rpalu/rpalu.f", seed=1,
         pre=[RPALU_VECTORS + " chains --seed 1 --wd {WD}"],
         post=[RPALU_VECTORS + " accuracy --seed 1 --wd {WD}"]),
    Test("recip_sweep", "unit", top="tb_recip", filelist="dv/unit/recip/recip.f", seed=1,
         plusargs=["+phase=sweep"]),
    Test("recip_ports", "unit", top="tb_recip", filelist="dv/unit/recip/recip.f", seed=1,
         plusargs=["+phase=ports"]),
    Test("evpipe_order", "unit", top="tb_evpipe", filelist="dv/unit/evpipe/evpipe.f", seed=1,
         plusargs=["+phase=order"]),
    Test("evpipe_storm", "unit", top="tb_evpipe", filelist="dv/unit/evpipe/evpipe.f", seed=1,
         plusargs=["+phase=storm"]),
    Test("evpipe_random_few", "unit", top="tb_evpipe", filelist="dv/unit/evpipe/evpipe.f",
         seed=1, plusargs=["+phase=random_few"], post=[EVPIPE_REPLAY]),
    Test("evpipe_random_many", "unit", top="tb_evpipe", filelist="dv/unit/evpipe/evpipe.f",
         seed=2, plusargs=["+phase=random_many"], post=[EVPIPE_REPLAY]),
    Test("evpipe_proof_random", "unit", top="tb_evpipe", filelist="dv/unit/evpipe/evpipe.f",
         seed=3, plusargs=["+phase=random_few"], defines=["VG_TB_PROOF"],
         post=[EVPIPE_REPLAY + " --num-qp 4"]),
    Test("evpipe_proof_storm", "unit", top="tb_evpipe", filelist="dv/unit/evpipe/evpipe.f",
         seed=4, plusargs=["+phase=storm"], defines=["VG_TB_PROOF"]),
]
