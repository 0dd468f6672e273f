#!/usr/bin/env python3
"""Plant each fault of faults.csv in a copy of its unit and check that the proof catches it."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).absolute().parent
FAILED = re.compile(r"failed assertion \w+_formal\.(?:\S*\.)?(\w+) at")
DONE = re.compile(r"DONE \((\w+), rc=(\d+)\)")

# Bounded check of each unit's proof file, run on the planted copy
UNIT_TASKS = {
    "cbt_rob": ("cbt_rob.sby", "faults_depth4"),
    "cbt_esc_sched": ("cbt_esc_sched.sby", "faults"),
    "cbt_mult_assign": ("cbt_mult_assign.sby", "faults_budget"),
    "cbt_mult_limit": ("cbt_mult_assign.sby", "faults_capacity"),
    "cbt_out_dma": ("cbt_out_dma.sby", "faults"),
    "cbt_ext_queue": ("cbt_out_dma.sby", "faults"),
    "cbt_correct": ("cbt_correct.sby", "faults"),
    "cbt_correct_decide": ("cbt_correct.sby", "faults"),
    "cbt_chien": ("cbt_chien.sby", "faults"),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True,
                        help="folder holding the prepared src/ and the .sby files")
    parser.add_argument("--unit", action="append",
                        help="run the rows of this unit only (repeatable)")
    args = parser.parse_args()

    with open(HERE / "faults.csv", newline="") as table:
        rows = list(csv.DictReader(table))
    if args.unit:
        rows = [row for row in rows if row["unit"].split(":")[0] in args.unit]
    if not rows:
        print("faults: no rows to run")
        return 1

    missed = []
    for row in rows:
        name = row["name"]
        # A unit may name its own task, as in cbt_out_dma:faults_buffer
        unit, _, own_task = row["unit"].partition(":")
        if unit not in UNIT_TASKS:
            print(f"faults: {name}: unit {unit} has no proof")
            missed.append(name)
            continue
        sby_file, task = UNIT_TASKS[unit]
        task = own_task or task
        source = (args.work / "src" / f"{unit}.sv").read_text()
        if source.count(row["original"]) != 1:
            print(f"faults: {name}: the original line is not found exactly once")
            missed.append(name)
            continue

        # One copy of the proof folder per fault
        run_dir = args.work / "faults" / name
        shutil.rmtree(run_dir, ignore_errors=True)
        (run_dir / "src").mkdir(parents=True)
        for path in (args.work / "src").iterdir():
            shutil.copy(path, run_dir / "src" / path.name)
        shutil.copy(args.work / sby_file, run_dir)
        (run_dir / "src" / f"{unit}.sv").write_text(
            source.replace(row["original"], row["replacement"]))

        result = subprocess.run(["sby", "-f", sby_file, task], cwd=run_dir,
                                capture_output=True, text=True)
        (run_dir / "sby.log").write_text(result.stdout + result.stderr)
        done = DONE.search(result.stdout)
        status = done.group(1) if done else "no status"
        failed = sorted(set(FAILED.findall(result.stdout)))
        expected = row["expected"].split()
        caught = status == "FAIL" and all(prop in failed for prop in expected)
        print(f"faults: {name}: {status}, failed {', '.join(failed) or 'nothing'}"
              f"{'' if caught else ', expected ' + ', '.join(expected)}", flush=True)
        if not caught:
            missed.append(name)

    if missed:
        print(f"faults: {len(missed)} of {len(rows)} not caught: {', '.join(missed)}")
        return 1
    print(f"faults: all {len(rows)} caught")
    return 0


if __name__ == "__main__":
    sys.exit(main())
