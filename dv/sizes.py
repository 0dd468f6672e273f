"""Test sizes: the CI size that make test runs and the full size of make regress."""

import os

SIZES = ("ci", "full")
SIZE = os.environ.get("CBT_TEST_SIZE", "ci")
if SIZE not in SIZES:
    raise ValueError(f"CBT_TEST_SIZE is {SIZE!r}, not one of {', '.join(SIZES)}")
FULL = SIZE == "full"


def scaled(full, ci):
    """The full count under make regress, the CI count under make test."""
    return full if FULL else ci
