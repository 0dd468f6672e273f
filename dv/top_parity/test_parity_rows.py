"""Parity of the soft engines' node RAM rows in one cycle, with the parity tests of dv/top."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "top"))

from test_top_parity_rows import *  # noqa: E402,F401,F403
