"""Packed struct layouts of vg_pkg, most significant field first."""


class Layout:
    def __init__(self, fields):
        self.fields = list(fields)
        self.width = sum(width for _, width in self.fields)
        self.names = [name for name, _ in self.fields]
        self.widths = dict(self.fields)

    def pack(self, values):
        word = 0
        for name, width in self.fields:
            value = values[name]
            if value < 0 or value >= 1 << width:
                raise ValueError(f"{name} = {value} does not fit {width} bits")
            word = (word << width) | value
        return word

    def unpack(self, word):
        if word < 0 or word >= 1 << self.width:
            raise ValueError(f"word does not fit {self.width} bits")
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values

    def offset(self, name):
        """Bit position of a field's least significant bit."""
        low = self.width
        for field, width in self.fields:
            low -= width
            if field == name:
                return low
        raise KeyError(name)


CLASS_PARAM = Layout([
    ("mode", 2), ("rp_en", 1), ("np_en", 1), ("hai_en", 1), ("tgt_clamp", 1),
    ("g_shift", 4), ("f_rounds", 8), ("k_us", 12), ("t_us", 12), ("b_bytes", 26),
    ("r_ai", 24), ("r_hai", 24), ("min_rate", 24), ("max_rate", 24), ("static_rate", 24),
    ("n_ns", 24), ("allowance_ns", 16), ("weight", 8),
])

RP_CTX = Layout([
    ("rc", 24), ("rt", 24), ("rc_frac", 8), ("rt_frac", 8), ("alpha", 25), ("tstage", 8), ("bstage", 8), ("inc_flag", 1),
    ("k_armed", 1), ("t_armed", 1), ("k_deadline", 18), ("t_deadline", 18), ("tc", 3),
    ("created", 1), ("gen", 4), ("epoch", 8),
])

RP_OP = Layout([("cnp", 1), ("alpha_decay", 1), ("inc_timer", 1), ("inc_byte", 1)])

TRACE = Layout([("op", RP_OP.width), ("cfg", 1), ("qpn", 13), ("now_us", 32),
                ("ctx", RP_CTX.width)])

RPALU_IN = Layout([
    ("op", RP_OP.width), ("rc", 24), ("rt", 24), ("rc_frac", 8), ("rt_frac", 8), ("alpha", 25),
    ("tstage", 8), ("bstage", 8), ("inc_flag", 1), ("prm", CLASS_PARAM.width),
])

RPALU_OUT = Layout([
    ("rc", 24), ("rt", 24), ("rc_frac", 8), ("rt_frac", 8), ("alpha", 25), ("tstage", 8), ("bstage", 8), ("inc_flag", 1),
    ("rate_changed", 1),
])

RU_OPS = {"rate": 0, "create": 1, "destroy": 2, "static": 3}

RATE_UPD = Layout([("op", 2), ("qpn", 13), ("tc", 3), ("gen", 4), ("rate", 24)])

IVL = Layout([("mant", 16), ("exp", 6)])

IVL_UPD = Layout([("op", 2), ("qpn", 13), ("tc", 3), ("gen", 4), ("ivl", IVL.width)])
