"""Poppy command line for the cocotb runner (dv/run.py loads it by simulator name)."""

from cocotb_tools import config


def commands(job):
    """Return the build steps and the run command of one suite."""
    vpi = config.lib_name_path("vpi", "icarus")
    run = [
        "poppy", "sim",
        "--top", job.toplevel,
        "--timescale", job.timescale,
        "-vpi", str(vpi),
        "--seed", str(job.seed),
        "--threads", str(job.threads),
        "--build-threads", str(job.threads),
        # Reports in the same words and with the same time stamps as
        # Verilator's, so the runner reads both logs alike.
        "--messages", "verilator",
    ]
    if job.gate_level:
        # A netlist starts from X in four states, and the cell models' specify
        # blocks are left out because the netlist carries no delays.
        run += ["-nospecify"]
    else:
        # Every register and memory of the design under test starts from its
        # own random two-state value, drawn from the suite seed.
        run += [f"--two-state=random:{job.seed}", "--two-state-module", job.toplevel]
    run += [f"+incdir+{path}" for path in job.include_dirs]
    run += [f"+define+{name}={value}" for name, value in job.defines.items()]
    for name, value in job.parameters.items():
        run += ["-G", f"{name}={value}"]
    if job.waves:
        run += ["-vcd", str(job.build_dir / "waves.vcd")]
    run += [str(path) for path in job.sources]
    return [], run, {}
