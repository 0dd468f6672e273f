#!/usr/bin/env python3
"""Check a surviving mutant against the unmutated module from reset with a SymbiYosys miter."""

import argparse
import os
import re
import signal
import subprocess
import sys
from pathlib import Path

from equiv import ROOT, WORK, read_row, sources

ENV = ROOT / "dv" / "mutants" / "env"

# Wrappers that drive a module the way its neighbours do and mask its data
# outputs by their valids, one per module that has one
ENVIRONMENTS = {
    "cbt_word_entry": ("cbt_word_entry_env", ENV / "cbt_word_entry_env.sv"),
}

# Hand-written lockstep miters of two wrapped copies, gold and a copy whose
# module names end in _gate, that also assert the invariants an induction
# proof needs
LOCKSTEP = {
    "cbt_word_entry": ("cbt_word_entry_lockstep", ENV / "cbt_word_entry_lockstep.sv"),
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
    top, harness = LOCKSTEP[module]
    env_top, environment = ENVIRONMENTS[module]
    gate_module = work / f"{module}_gate.sv"
    gate_module.write_text(renamed("\n".join(lines), [module]))
    gate_env = work / f"{env_top}_gate.sv"
    gate_env.write_text(renamed(environment.read_text(), [env_top, module]))
    files = [ROOT / name for name in sources()] + [environment, gate_module, gate_env, harness]
    script = [
        f"read_slang --top {top} {' '.join(str(path) for path in files)}",
        f"prep -top {top}",
        "flatten",
        "memory_map",
        "opt_clean",
        "write_rtlil lockstep.il",
    ]
    (work / "lockstep.ys").write_text("\n".join(script) + "\n")
    built = subprocess.run(["yosys", "-ql", "lockstep.log", "lockstep.ys"], cwd=work)
    if built.returncode != 0:
        sys.exit(f"miter.py: yosys failed, see {work / 'lockstep.log'}")
    return run_sby(work, "lockstep", ["mode prove", f"depth {args.depth}"], args.lockstep_engine, args.timeout)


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
