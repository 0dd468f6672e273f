# The abort and parity tests of test_engine, split from engine
# (dv/split_suites.py) so that they run beside it on the same build
import runpy
from pathlib import Path

_engine = runpy.run_path(str(Path(__file__).resolve().parent.parent / "engine" / "suite.py"))

TOPLEVEL = _engine["TOPLEVEL"]
SOURCES = _engine["SOURCES"]
MODULES = ["test_engine_faults"]
SIMS = _engine["SIMS"]
TIMEOUT_S = 3000
