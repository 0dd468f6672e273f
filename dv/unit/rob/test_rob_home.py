"""Reorder buffer tests of test_rob that no other suite runs."""

import split_suites

globals().update(split_suites.tests_for("test_rob", "rob"))
