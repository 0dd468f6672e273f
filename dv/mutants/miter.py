#!/usr/bin/env python3
"""Check a surviving mutant against the unmutated module from reset with a SymbiYosys miter."""

import argparse
import os
import re
import signal
import subprocess
import sys
from pathlib import Path
from typing import NamedTuple

from equiv import ROOT, WORK, read_row, sources

ENV = ROOT / "dv" / "mutants" / "env"

# Wrappers that drive a module the way its neighbours do and mask its data
# outputs by their valids, one per module that has one
ENVIRONMENTS = {
    "cbt_word_entry": ("cbt_word_entry_env", ENV / "cbt_word_entry_env.sv"),
    "cbt_esc_sched": ("cbt_esc_sched_env", ENV / "cbt_esc_sched_env.sv"),
    "cbt_out_dma": ("cbt_out_dma_env", ENV / "cbt_out_dma_env.sv"),
    # The extrinsic queue's slot goes to the DMA's burst FIFO, so its mutants
    # are compared at the output DMA
    "cbt_ext_queue": ("cbt_out_dma_env", ENV / "cbt_out_dma_env.sv"),
}


class Lockstep(NamedTuple):
    top: str
    harness: Path
    # Modules between the wrapper and the mutated one, copied for the gate
    # side with their names ending in _gate
    parents: tuple = ()
    # Files of the file list replaced by a stand-in in both copies
    stand_ins: dict = {}
    # Where set, every register pair of the two copies is asserted equal,
    # except those whose gold name matches one of these patterns (the
    # harness gives their invariant), and both copies start alike
    state_equal: tuple | None = None


# Hand-written lockstep miters of two wrapped copies, gold and a copy whose
# module names end in _gate, that also assert the invariants an induction
# proof needs
LOCKSTEP = {
    "cbt_word_entry": Lockstep("cbt_word_entry_lockstep", ENV / "cbt_word_entry_lockstep.sv"),
    "cbt_esc_sched": Lockstep("cbt_esc_sched_lockstep", ENV / "cbt_esc_sched_lockstep.sv"),
    "cbt_out_dma": Lockstep(
        "cbt_out_dma_lockstep", ENV / "cbt_out_dma_lockstep.sv",
        stand_ins={"rtl/cbt_ram_1r1w.sv": ENV / "cbt_ram_1r1w_free.sv"},
        state_equal=(),
    ),
    "cbt_ext_queue": Lockstep(
        "cbt_out_dma_lockstep", ENV / "cbt_out_dma_lockstep.sv",
        parents=("cbt_out_dma",),
        stand_ins={"rtl/cbt_ram_1r1w.sv": ENV / "cbt_ram_1r1w_free.sv"},
        state_equal=(r"\.u_ext_queue\.ext_head_slot$", r"\.u_burst_fifo\.entry_q\[\d+\]$"),
    ),
}


def read_design(top, files, name):
    return [
        f"read_slang --top {top} {' '.join(str(path) for path in files)}",
        f"prep -top {top}",
        "flatten",
        "memory_map",
        "opt_clean",
        f"rename {top} {name}",
        f"hierarchy -top {name}",
    ]


def renamed(text, names):
    for name in names:
        text = re.sub(rf"\b{name}\b", f"{name}_gate", text)
    return text


def run_sby(work, name, options, engine, timeout):
    (work / f"{name}.sby").write_text("\n".join([
        "[options]", *options, "", "[engines]", engine, "",
        "[script]", f"read_rtlil {name}.il", "async2sync", "dffunmap", "",
        "[files]", f"{name}.il", ""]))
    # sby runs its engines as children, so a time-out ends its whole group
    process = subprocess.Popen(["sby", "-f", f"{name}.sby"], cwd=work, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        output, _ = process.communicate()
        code = None
    (work / "sby.log").write_text(output)
    if code is None:
        return f"no answer within {timeout} s"
    if code == 0 and "DONE (PASS" in output:
        return "equivalent"
    return f"not proved (sby exit {code})"


def lockstep(row, module, lines, work, args):
    """Gold and the mutant side by side in one design, proved by k-induction
    with the miter's own invariants as further assertions."""
    setup = LOCKSTEP[module]
    env_top, environment = ENVIRONMENTS[module]
    names = [env_top, module, *setup.parents]
    gate_module = work / f"{module}_gate.sv"
    gate_module.write_text(renamed("\n".join(lines), names))
    gate_parents = []
    for parent in setup.parents:
        gate_parent = work / f"{parent}_gate.sv"
        gate_parent.write_text(renamed((ROOT / "rtl" / f"{parent}.sv").read_text(), names))
        gate_parents.append(gate_parent)
    gate_env = work / f"{env_top}_gate.sv"
    gate_env.write_text(renamed(environment.read_text(), names))
    files = [setup.stand_ins.get(name, ROOT / name) for name in sources()]
    files += [environment, gate_module, *gate_parents, gate_env, setup.harness]
    script = [
        f"read_slang --top {setup.top} {' '.join(str(path) for path in files)}",
        f"prep -top {setup.top}",
        "flatten",
        "memory_map",
        "opt_clean",
    ]
    if setup.stand_ins:
        script.append("cutpoint -blackbox")
    script.append("write_rtlil lockstep.il")
    (work / "lockstep.ys").write_text("\n".join(script) + "\n")
    built = subprocess.run(["yosys", "-ql", "lockstep.log", "lockstep.ys"], cwd=work)
    if built.returncode != 0:
        sys.exit(f"miter.py: yosys failed, see {work / 'lockstep.log'}")
    if setup.state_equal is not None:
        asserted, assumed = add_state_equality(work / "lockstep.il", setup.top, setup.state_equal)
        print(f"{row['id']}: {asserted} register pairs asserted equal, {assumed} without reset alike at power-up")
    return run_sby(work, "lockstep", ["mode prove", f"depth {args.depth}"], args.lockstep_engine, args.timeout)


FLOP_TYPES = re.compile(r"^\$(dffe?|sdffc?e?|ff|adffe?|aldffe?|dffsre?)$")
# Flops with an asynchronous reset or load. The wrapper holds reset in the
# first cycle, where these show their reset values, so they are not assumed
# alike then. Assuming it would contradict a mutated reset value and leave
# the proof without a trace to check.
ASYNC_TYPES = re.compile(r"^\$(adffe?|aldffe?|dffsre?)$")


def add_state_equality(path, top, exceptions):
    """Append to the flattened miter an assertion that each gold register
    equals its gate twin, except the registers matching the exceptions, and
    an assumption that each pair without an asynchronous reset is equal in
    the initial state. A register whose output is not named wires of one
    copy, or whose twin is missing, stops the run."""
    text = path.read_text()
    header = f"module \\{top}\n"
    begin = text.index(header)
    finish = text.index("\nend\n", begin)
    body = text[begin:finish]
    wires = {line.split()[-1] for line in body.splitlines() if line.startswith("  wire ")}
    pairs = []
    for cell in re.finditer(r"^  cell (\S+) (\S+)\n(.*?)^  end$", body, re.MULTILINE | re.DOTALL):
        kind, name, inside = cell.groups()
        if not FLOP_TYPES.match(kind):
            continue
        width = int(re.search(r"^    parameter \\WIDTH (\d+)$", inside, re.MULTILINE).group(1))
        output = re.search(r"^    connect \\Q (.+)$", inside, re.MULTILINE).group(1).strip()
        chunks = [token for token in output.split() if token not in "{}" and not token.startswith("[")]
        sides = {chunk.split(".")[0] for chunk in chunks}
        if sides not in ({"\\gold"}, {"\\gate"}):
            sys.exit(f"miter.py: register {name} drives {output}, not named wires of one copy")
        if sides == {"\\gate"}:
            continue
        twin = " ".join(token.replace("\\gold.", "\\gate.", 1) for token in output.split())
        for chunk in chunks:
            if chunk.replace("\\gold.", "\\gate.", 1) not in wires:
                sys.exit(f"miter.py: register {chunk} has no twin in the gate copy")
        checked = not any(re.search(pattern, chunk) for pattern in exceptions for chunk in chunks)
        pairs.append((output, twin, width, checked, not ASYNC_TYPES.match(kind)))

    added = ["  wire $lockstep$initial", "  cell $initstate $lockstep$initstate",
             "    connect \\Y $lockstep$initial", "  end"]
    for index, (gold, gate, width, checked, alike) in enumerate(pairs):
        added += [
            f"  wire $lockstep$equal${index}",
            f"  cell $eq $lockstep$compare${index}",
            "    parameter \\A_SIGNED 0",
            f"    parameter \\A_WIDTH {width}",
            "    parameter \\B_SIGNED 0",
            f"    parameter \\B_WIDTH {width}",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {gold}",
            f"    connect \\B {gate}",
            f"    connect \\Y $lockstep$equal${index}",
            "  end",
        ]
        if alike:
            added += [
                f"  cell $assume $lockstep$alike${index}",
                f"    connect \\A $lockstep$equal${index}",
                "    connect \\EN $lockstep$initial",
                "  end",
            ]
        if checked:
            added += [
                f"  cell $assert $lockstep$in_step${index}",
                f"    connect \\A $lockstep$equal${index}",
                "    connect \\EN 1'1",
                "  end",
            ]
    path.write_text(text[:finish] + "\n" + "\n".join(added) + text[finish:])
    return sum(1 for pair in pairs if pair[3]), sum(1 for pair in pairs if pair[4])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--engine", default="abc pdr", help="sby engine line")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds before the run counts as no answer")
    parser.add_argument("--method", choices=("miter", "lockstep"), default="",
                        help="yosys miter from reset, or the module's lockstep miter by induction "
                             "(default: lockstep where the module has one)")
    parser.add_argument("--depth", type=int, default=4, help="induction depth of the lockstep method")
    parser.add_argument("--lockstep-engine", default="smtbmc bitwuzla", help="sby engine line of the lockstep method")
    parser.add_argument("--work", type=Path, default=WORK, help="build folder, the run goes to WORK/miter/ID")
    args = parser.parse_args()

    row = read_row(args.id)
    module = Path(row["file"]).stem
    if module not in ENVIRONMENTS:
        sys.exit(f"miter.py: no environment for {module}")
    top, environment = ENVIRONMENTS[module]
    work = args.work.resolve() / "miter" / args.id
    work.mkdir(parents=True, exist_ok=True)

    lines = (ROOT / row["file"]).read_text().split("\n")
    matches = [index for index, line in enumerate(lines) if line == row["old"]]
    if len(matches) != 1:
        sys.exit(f"miter.py: the old text of {args.id} is on {len(matches)} lines of {row['file']}")
    lines[matches[0]] = row["new"]

    method = args.method or ("lockstep" if module in LOCKSTEP else "miter")
    if method == "lockstep":
        if module not in LOCKSTEP:
            sys.exit(f"miter.py: no lockstep miter for {module}")
        verdict = lockstep(row, module, lines, work, args)
        print(f"{args.id}: {verdict} by lockstep induction (log {work / 'sby.log'})")
        return 0 if verdict == "equivalent" else 1

    mutated = work / Path(row["file"]).name
    mutated.write_text("\n".join(lines))

    gold = [ROOT / name for name in sources()] + [environment]
    gate = [mutated if name == row["file"] else ROOT / name for name in sources()] + [environment]
    script = read_design(top, gold, "gold") + ["design -stash gold_design"]
    script += read_design(top, gate, "gate") + [
        "design -copy-from gold_design -as gold gold",
        "miter -equiv -flatten -make_assert gold gate miter",
        "hierarchy -top miter",
        "write_rtlil miter.il",
    ]
    (work / "miter.ys").write_text("\n".join(script) + "\n")
    built = subprocess.run(["yosys", "-ql", "miter.log", "miter.ys"], cwd=work)
    if built.returncode != 0:
        sys.exit(f"miter.py: yosys failed, see {work / 'miter.log'}")

    verdict = run_sby(work, "miter", ["mode prove"], args.engine, args.timeout)
    print(f"{args.id}: {verdict} (log {work / 'sby.log'})")
    return 0 if verdict == "equivalent" else 1


if __name__ == "__main__":
    sys.exit(main())
