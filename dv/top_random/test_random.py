"""Random top-level tests of dv/top that no other suite runs."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

import split_suites  # noqa: E402

globals().update(split_suites.tests_for("test_top_random", "top_random"))
