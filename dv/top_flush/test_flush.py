"""Flush tests of dv/top, run as their own suite."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

from test_top_flush import *  # noqa: E402,F401,F403
