# The extrinsic tests of test_rob, split from rob (dv/split_suites.py) so that
# they run beside it on the same build
import runpy
from pathlib import Path

_rob = runpy.run_path(str(Path(__file__).resolve().parent.parent / "rob" / "suite.py"))

TOPLEVEL = _rob["TOPLEVEL"]
SOURCES = _rob["SOURCES"]
MODULES = ["test_rob_ext"]
SIMS = _rob["SIMS"]
TIMEOUT_S = 1200
