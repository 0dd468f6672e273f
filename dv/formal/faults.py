#!/usr/bin/env python3
"""Plant each fault of faults.csv in a copy of cbt_rob and check that the proof catches it."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).absolute().parent
FAILED = re.compile(r"failed assertion cbt_rob_formal\.(?:\S*\.)?(\w+) at")
DONE = re.compile(r"DONE \((\w+), rc=(\d+)\)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True,
                        help="folder holding the prepared src/ and cbt_rob.sby")
    parser.add_argument("--task", default="faults_depth4")
    args = parser.parse_args()

    source = (args.work / "src" / "cbt_rob.sv").read_text()
    missed = []
    with open(HERE / "faults.csv", newline="") as table:
        rows = list(csv.DictReader(table))
    if not rows:
        print("faults: faults.csv has no rows")
        return 1

    for row in rows:
        name = row["name"]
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
        shutil.copy(args.work / "cbt_rob.sby", run_dir)
        (run_dir / "src" / "cbt_rob.sv").write_text(
            source.replace(row["original"], row["replacement"]))

        result = subprocess.run(["sby", "-f", "cbt_rob.sby", args.task], cwd=run_dir,
                                capture_output=True, text=True)
        (run_dir / "sby.log").write_text(result.stdout + result.stderr)
        done = DONE.search(result.stdout)
        status = done.group(1) if done else "no status"
        failed = sorted(set(FAILED.findall(result.stdout)))
        expected = row["expected"].split()
        caught = status == "FAIL" and all(prop in failed for prop in expected)
        print(f"faults: {name}: {status}, failed {', '.join(failed) or 'nothing'}"
              f"{'' if caught else ', expected ' + ', '.join(expected)}")
        if not caught:
            missed.append(name)

    if missed:
        print(f"faults: {len(missed)} of {len(rows)} not caught: {', '.join(missed)}")
        return 1
    print(f"faults: all {len(rows)} caught")
    return 0


if __name__ == "__main__":
    sys.exit(main())
