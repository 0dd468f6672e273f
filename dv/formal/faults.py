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
FAILED_NOW = re.compile(r"Assert failed in \w+_formal: (?:\S*\.)?(\w+)")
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


def run_check(sby_file, task, run_dir, expected):
    """Run the bounded check, and stop it once every expected property has failed."""
    # A check with --keep-going would otherwise go on to the last step for
    # the properties that the fault leaves intact, which took up to 15
    # minutes per scheduler fault
    process = subprocess.Popen(["sby", "-f", sby_file, task], cwd=run_dir, text=True,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT)
    output = []
    seen = set()
    stopped = False
    for line in process.stdout:
        output.append(line)
        match = FAILED_NOW.search(line)
        if match:
            seen.add(match.group(1))
            if all(prop in seen for prop in expected):
                stopped = True
                break
    if stopped:
        process.terminate()
        try:
            rest, _ = process.communicate(timeout=120)
        except subprocess.TimeoutExpired:
            process.kill()
            rest, _ = process.communicate()
        output.append(rest or "")
    else:
        process.wait()
    return "".join(output), sorted(seen), stopped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True,
                        help="folder holding the prepared src/ and the .sby files")
    parser.add_argument("--unit", action="append",
                        help="run the rows of this unit only (repeatable)")
    parser.add_argument("--fault", action="append",
                        help="run the row of this name only (repeatable)")
    args = parser.parse_args()

    with open(HERE / "faults.csv", newline="") as table:
        rows = list(csv.DictReader(table))
    if args.unit:
        rows = [row for row in rows if row["unit"].split(":")[0] in args.unit]
    if args.fault:
        rows = [row for row in rows if row["name"] in args.fault]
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

        expected = row["expected"].split()
        output, seen, stopped = run_check(sby_file, task, run_dir, expected)
        (run_dir / "sby.log").write_text(output)
        if stopped:
            status = "FAIL, stopped once every expected property failed"
            failed = seen
        else:
            done = DONE.search(output)
            status = done.group(1) if done else "no status"
            failed = sorted(set(FAILED.findall(output)))
        caught = status.startswith("FAIL") and all(prop in failed for prop in expected)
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
