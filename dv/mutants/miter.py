#!/usr/bin/env python3
"""Check a surviving mutant against the unmutated module from reset with a SymbiYosys miter."""

import argparse
import os
import signal
import subprocess
import sys
from pathlib import Path

from equiv import ROOT, WORK, read_row, sources

# Wrappers that drive a module the way its neighbours do and mask its data
# outputs by their valids, one per module that has one
ENVIRONMENTS = {
    "cbt_word_entry": ("cbt_word_entry_env", ROOT / "dv" / "mutants" / "env" / "cbt_word_entry_env.sv"),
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--engine", default="abc pdr", help="sby engine line")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds before the run counts as no answer")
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

    (work / "miter.sby").write_text("\n".join([
        "[options]", "mode prove", "", "[engines]", args.engine, "",
        "[script]", "read_rtlil miter.il", "async2sync", "dffunmap", "",
        "[files]", "miter.il", ""]))
    # sby runs its engines as children, so a time-out ends its whole group
    process = subprocess.Popen(["sby", "-f", "miter.sby"], cwd=work, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=args.timeout)
        code = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        output, _ = process.communicate()
        code = None
    (work / "sby.log").write_text(output)
    if code is None:
        verdict = f"no answer within {args.timeout} s"
    elif code == 0 and "DONE (PASS" in output:
        verdict = "equivalent"
    else:
        verdict = f"not proved (sby exit {code})"
    print(f"{args.id}: {verdict} (log {work / 'sby.log'})")
    return 0 if verdict == "equivalent" else 1


if __name__ == "__main__":
    sys.exit(main())
