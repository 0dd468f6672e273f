"""The random combining timeout test of dv/top, in a suite of its own."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import split_suites  # noqa: E402

globals().update(split_suites.tests_for("test_top_random", "top_random_timeout"))
