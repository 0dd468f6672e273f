"""Soft engine tests of test_engine that no other suite runs."""

import split_suites

globals().update(split_suites.tests_for("test_engine", "engine"))
