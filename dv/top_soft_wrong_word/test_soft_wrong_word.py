"""The wrong-word soft-path test of the block, in a suite of its own."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top_soft"))

import soft_bench  # noqa: E402,F401  (puts dv/top on the path)
import split_suites  # noqa: E402

globals().update(split_suites.tests_for("test_top_soft", "top_soft_wrong_word"))
