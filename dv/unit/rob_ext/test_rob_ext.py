"""Extrinsic output tests of the reorder buffer and output DMA, in a suite of their own."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "rob"))

import split_suites  # noqa: E402

globals().update(split_suites.tests_for("test_rob", "rob_ext"))
