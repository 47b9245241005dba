"""Unit testbenches."""
from testdef import Test

RPALU_VECTORS = "{PY} {ROOT}/dv/unit/rpalu/rpalu_vectors.py"

TESTS = [
    Test("model_selftest", "unit", pre=["{PY} {ROOT}/dv/model/selftest.py"]),
    Test("rpalu_exact", "unit", top="tb_rpalu", filelist="dv/unit/rpalu/rpalu.f", seed=1,
         pre=[RPALU_VECTORS + " exact --seed 1 --wd {WD}"]),
    Test("rpalu_accuracy", "unit", top="tb_rpalu", filelist="dv/unit/rpalu/rpalu.f", seed=1,
         pre=[RPALU_VECTORS + " chains --seed 1 --wd {WD}"],
         post=[RPALU_VECTORS + " accuracy --seed 1 --wd {WD}"],
         known_issue="the specified rounding of the cut and the average drifts from float64 "
                     "past 0.1% + 1 LSB at low rates"),
    Test("recip_sweep", "unit", top="tb_recip", filelist="dv/unit/recip/recip.f", seed=1,
         plusargs=["+phase=sweep"]),
    Test("recip_ports", "unit", top="tb_recip", filelist="dv/unit/recip/recip.f", seed=1,
         plusargs=["+phase=ports"]),
]
