import os
from pathlib import Path

# The synthesized netlist with the kit's cell models and our own SRAM macro
# models. Runs only when named, because the netlist comes from make synth.
NETLIST = os.environ.get("CBT_GLS_NETLIST", "build/synth/cbt_top/cbt_top.v")
CELL_DIR = Path(os.environ.get("FLOW_HOME", "FLOW_HOME-is-not-set")) / "platforms/asap7/verilog/stdcell"
CELLS = sorted(str(path) for path in CELL_DIR.glob("asap7sc7p5t_*_RVT_*.v"))

TOPLEVEL = "cbt_top"
SOURCES = [NETLIST, "dv/gls/sram_models.sv"] + (CELLS or [str(CELL_DIR / "asap7sc7p5t_RVT_models.v")]) + [
    str(CELL_DIR / "empty.v")]
MODULES = ["test_gls"]
SIMS = ["poppy"]
GATE_LEVEL = True
ON_REQUEST = True
TIMEOUT_S = 7200
KNOWN_FAIL = []
