import os
from pathlib import Path

# The synthesized netlist with the kit's cell models and our own SRAM macro
# models. Runs only when named, because the netlist comes from make synth.
netlist = os.environ.get("CBT_GLS_NETLIST", "build/synth/cbt_top/cbt_top.v")
cell_dir = Path(os.environ.get("FLOW_HOME", "FLOW_HOME-is-not-set")) / "platforms/asap7/verilog/stdcell"
cells = sorted(str(path) for path in cell_dir.glob("asap7sc7p5t_*_RVT_*.v"))

TOPLEVEL = "cbt_top"
SOURCES = [netlist, "dv/gls/sram_models.sv"] + (cells or [str(cell_dir / "asap7sc7p5t_RVT_models.v")]) + [
    str(cell_dir / "empty.v")]
MODULES = ["test_gls"]
SIMS = ["poppy"]
GATE_LEVEL = True
ON_REQUEST = True
TIMEOUT_S = 7200
KNOWN_FAIL = []
