"""Unit testbenches."""
from testdef import Test  # noqa: F401

TESTS = [
]
