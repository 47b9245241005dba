"""The test list. Each test names its testbench top, file list and plusargs."""
from testdef import Test

TESTS = [
    Test("shared_fifo_ram", "unit", top="tb_shared", filelist="dv/unit/shared/shared.f", seed=1),
]
