"""Aborts and parity errors in the soft engine, in a suite of their own."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "engine"))

import split_suites  # noqa: E402

globals().update(split_suites.tests_for("test_engine", "engine_faults"))
