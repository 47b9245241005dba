"""Top-level tests."""
from testdef import Test  # noqa: F401

TESTS = [
]
