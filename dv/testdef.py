"""Test description used by dv/tests.py."""
import hashlib


class Test:
    def __init__(self, name, group, top=None, filelist=None, plusargs=(), pre=(), post=(),
                 defines=(), seed=1, timeout=600, random_init=True, known_issue=None,
                 known_in=None):
        self.name = name
        self.group = group
        self.top = top
        self.filelist = filelist
        self.plusargs = list(plusargs)
        self.pre = list(pre)
        self.post = list(post)
        self.defines = list(defines)
        self.seed = seed
        self.timeout = timeout
        self.random_init = random_init
        self.known_issue = known_issue
        self.known_in = known_in
        self.cov = False

    def known(self, sim):
        """The known issue of this test in the given simulator, or None. known_in names the
        simulators it holds in; None means every simulator."""
        if self.known_issue and (self.known_in is None or sim in self.known_in):
            return self.known_issue
        return None

    def dut(self):
        """The design module whose state starts random: vg_X under testbench tb_X."""
        if self.top == "tb_shared":
            return "vg_fifo"
        return "vg_" + self.top[len("tb_"):] if self.top.startswith("tb_") else self.top

    def build_key(self):
        text = f"{self.top}|{self.filelist}|{' '.join(sorted(self.defines))}|{self.cov}"
        return f"{self.top}_{hashlib.sha1(text.encode()).hexdigest()[:8]}"
