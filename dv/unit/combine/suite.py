# The ingest suite's testbench and sources in the same order, so that both
# suites share one build
import runpy
from pathlib import Path

_ingest = runpy.run_path(str(Path(__file__).resolve().parent.parent / "ingest" / "suite.py"))

TOPLEVEL = _ingest["TOPLEVEL"]
SOURCES = _ingest["SOURCES"]
MODULES = ["test_combine"]
SIMS = _ingest["SIMS"]
TIMEOUT_S = 1800
KNOWN_FAIL = []
