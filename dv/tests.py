"""The test list: shared RTL here, unit and top-level tests from their own lists."""
from testdef import Test
from tests_unit import TESTS as UNIT_TESTS
from tests_top import TESTS as TOP_TESTS

TESTS = [
    Test("shared_fifo_ram", "unit", top="tb_shared", filelist="dv/unit/shared/shared.f", seed=1),
] + UNIT_TESTS + TOP_TESTS
