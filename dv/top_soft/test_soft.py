"""Soft-path tests of the block that no other suite runs."""

import soft_bench  # noqa: F401  (puts dv/top on the path)
import split_suites

globals().update(split_suites.tests_for("test_top_soft", "top_soft"))
