"""Which unit each RTL file belongs to, and the tests run against its mutants."""
import re

UNITS = ["csr", "stats", "ctx", "evpipe", "rpalu", "recip", "twheel", "txacct", "np", "txarb",
         "pacer"]

# The tests that a unit's mutants are run against, named in the table when it is drawn
UNIT_TEST = {
    "csr": "top_reg_commands top_reg_reset top_reg_shadow",
    "stats": "top_reg_stats",
    "ctx": "evpipe_random_few",
    "evpipe": "evpipe_random_few evpipe_order",
    "rpalu": "rpalu_exact",
    "recip": "recip_sweep",
    "twheel": "twheel_random twheel_timebase",
    "txacct": "top_rp_bytes",
    "np": "top_tx_np_window top_tx_np_latency",
    "txarb": "top_tx_np_pause top_tx_fair_backpressure",
    "pacer": "pacer_random pacer_proof_unlink",
}

# Units whose own tests pass; only their mutants run in CI
CI_UNITS = ["csr", "stats", "ctx", "evpipe", "rpalu", "recip", "twheel", "txacct", "np",
            "txarb", "pacer"]


def unit_of(filename):
    match = re.match(r"vg_([a-z]+)(_[a-z0-9_]+)?\.sv$", filename)
    if not match or match.group(1) not in UNITS:
        return None
    return match.group(1)
