#!/usr/bin/env python3
"""Check a surviving mutant against the unmutated module with eqy."""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "table.csv"
WORK = ROOT / "build" / "mutants"


def read_row(identifier):
    lines = [line for line in TABLE.read_text().splitlines() if line and not line.startswith("#")]
    for row in csv.DictReader(lines):
        if row["id"] == identifier:
            return row
    sys.exit(f"equiv.py: no mutant {identifier} in {TABLE.name}")


def sources():
    names = []
    for raw in (ROOT / "rtl" / "cbt_top.f").read_text().splitlines():
        token = re.sub(r"(//|#).*", "", raw).strip()
        if token and not token.endswith("cbt_top.sv"):
            names.append(token)
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("--top", help="module to compare (default: the module of the mutated file)")
    parser.add_argument("--depth", type=int, default=20, help="induction depth of the sby strategy")
    parser.add_argument("--jobs", type=int, default=1, help="eqy partitions run at once")
    parser.add_argument("--work", type=Path, default=WORK, help="build folder, eqy runs in WORK/eqy/ID")
    args = parser.parse_args()

    row = read_row(args.id)
    top = args.top or Path(row["file"]).stem
    work = args.work.resolve() / "eqy" / args.id
    gate_rtl = work / "gate"
    gate_rtl.mkdir(parents=True, exist_ok=True)

    # Gate is the same file list with the mutated file swapped in
    lines = (ROOT / row["file"]).read_text().split("\n")
    number = int(row["line"])
    if not 1 <= number <= len(lines) or lines[number - 1] != row["old"]:
        matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if len(matches) != 1:
            sys.exit(f"equiv.py: the old text of line {number} of {row['file']} is on {len(matches)} lines")
        number = matches[0]
    lines[number - 1] = row["new"]
    mutated = gate_rtl / Path(row["file"]).name
    mutated.write_text("\n".join(lines))

    gold = [str(ROOT / name) for name in sources()]
    gate = [str(mutated) if name == row["file"] else str(ROOT / name) for name in sources()]
    config = "\n".join([
        "[gold]",
        f"read_slang --top {top} {' '.join(gold)}",
        f"prep -top {top}",
        "memory_map",
        "",
        "[gate]",
        f"read_slang --top {top} {' '.join(gate)}",
        f"prep -top {top}",
        "memory_map",
        "",
        "[strategy sby]",
        "use sby",
        f"depth {args.depth}",
        "engine smtbmc bitwuzla",
        "",
    ])
    path = work / f"{args.id}.eqy"
    path.write_text(config)
    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), path.name], cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    tail = [line for line in (result.stdout + result.stderr).splitlines() if line.strip()][-6:]
    print("\n".join(tail))
    verdict = "equivalent" if result.returncode == 0 and "Successfully proved" in result.stdout else "not proved"
    print(f"{args.id}: {verdict} (eqy exit {result.returncode}, log {work / 'eqy.log'})")
    return 0 if verdict == "equivalent" else 1


if __name__ == "__main__":
    sys.exit(main())
