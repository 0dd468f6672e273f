#!/usr/bin/env python3
"""Plant each mutant of table.csv in a copy of the RTL and run its catching test."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
TABLE = HERE / "table.csv"
UNITS_IN_CI = HERE / "units_in_ci.txt"
WORK = ROOT / "build" / "mutants"
COPIED = ("rtl", "dv", "include", "tools")
MAX_WAIVERS = 2

# Outcomes. Only a failing test kills; every outcome but killed and waived
# fails the run.
KILLED = "killed"
SURVIVED = "survived"
NOT_BUILT = "not built"
LINE_GONE = "line gone"
TIMED_OUT = "timed out"
NO_TEST = "no test"
BASELINE_FAILS = "baseline fails"
PROOF_FAILS = "proof fails"
ERROR = "error"


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    rows = list(csv.DictReader(lines))
    for row in rows:
        row["line"] = int(row["line"])
    return rows


def read_units_in_ci():
    if not UNITS_IN_CI.is_file():
        return []
    units = []
    for raw in UNITS_IN_CI.read_text().splitlines():
        word = raw.split("#")[0].strip()
        if word:
            units.append(word)
    return units


def waiver_reason(row):
    match = re.search(r"(?:^|,\s*)waived\s*:\s*(.+)$", row["status"], re.IGNORECASE)
    return match.group(1).strip() if match else ""


def proof(row):
    """The equivalence proof named in the status column, as 'proved: HOW'."""
    match = re.search(r"(?:^|,\s*)proved\s*:\s*(.+)$", row["status"], re.IGNORECASE)
    return match.group(1).strip() if match else ""


def suite_exists(name):
    return any(path.parent.name == name for path in (ROOT / "dv").rglob("suite.py"))


# Copies

def make_copy(destination):
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.exists():
            shutil.copytree(source, destination / name,
                            ignore=shutil.ignore_patterns("__pycache__", "*.pyc", "mutants"))


def plant(copy, row):
    """Apply the row's change in the copy. Returns (line used, note) or (None, reason)."""
    path = copy / row["file"]
    if not path.is_file():
        return None, f"{row['file']} no longer exists"
    text = path.read_text()
    lines = text.split("\n")
    number = row["line"]
    if 1 <= number <= len(lines) and lines[number - 1] == row["old"]:
        used, note = number, ""
    else:
        matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if not matches:
            return None, f"old text of line {number} not found"
        # A copy of the text added since the draw leaves the drawn line on the
        # match nearest its old number. An equal distance is ambiguous.
        distances = sorted(abs(match - number) for match in matches)
        if len(distances) > 1 and distances[0] == distances[1]:
            return None, f"old text of line {number} found on {len(matches)} lines, none nearest"
        used = min(matches, key=lambda match: abs(match - number))
        note = f"moved from line {number} to {used}"
        if len(matches) > 1:
            note += f", nearest of lines {', '.join(str(match) for match in matches)}"
    lines[used - 1] = row["new"]
    path.write_text("\n".join(lines))
    return used, note


# Runs

def run_test(copy, suite, test, args, log):
    command = [sys.executable, str(ROOT / "dv" / "run.py"), "--root", str(copy), "--sim", args.sim,
               "--suite", suite, "--tests", rf"\.{re.escape(test)}$", "--seed", str(args.seed),
               "--jobs", "1", "--threads", str(args.threads)]
    started = time.monotonic()
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL)
    log.write_text("$ " + " ".join(command) + "\n" + result.stdout + result.stderr)
    return judge(copy, suite, test, args.sim, result.stdout + result.stderr), time.monotonic() - started


def judge(copy, suite, test, sim, output):
    """Outcome and detail of one runner call, read from its report and results file."""
    build = copy / "build" / sim / suite
    results = build / "results.xml"
    sim_log = build / "sim.log"
    if re.search(r"ERROR timed out after", output):
        return TIMED_OUT, "wall-clock limit of the suite"
    ran = {}
    if results.is_file():
        try:
            for case in ElementTree.parse(results).getroot().iter("testcase"):
                ran[case.get("name")] = case
        except ElementTree.ParseError as error:
            return ERROR, f"results file not readable: {error}"
    if not ran:
        text = sim_log.read_text(errors="replace") if sim_log.is_file() else ""
        if compile_failed(text, output):
            return NOT_BUILT, first_error(text) or "compile error"
        return ERROR, "no test ran: " + (last_error(output) or "see log")
    if test not in ran:
        return ERROR, f"{test} did not run (ran {', '.join(sorted(ran))})"

    failure = re.search(rf"^  FAIL {re.escape(test)}\n((?:    .*\n?)*)", output, re.MULTILINE)
    if failure:
        detail = [line.strip() for line in failure.group(1).splitlines() if line.strip()]
        return KILLED, kill_reason(detail)
    errors = re.findall(r"^  ERROR (.*)$", output, re.MULTILINE)
    if errors:
        return ERROR, errors[0]
    if re.search(rf"^[a-z]+ {re.escape(suite)}: 1 passed, 0 failed", output, re.MULTILINE):
        return SURVIVED, "test passed"
    return ERROR, "runner report not understood: " + (last_error(output) or output.strip()[-200:])


def kill_reason(detail):
    for line in detail:
        if re.match(r"^\[\d+\] %(Error|Fatal)", line):
            return "assertion: " + line[:160]
    for line in reversed(detail):
        if "no progress" in line or "cycles" in line and ("after" in line or "still" in line):
            return "cycle watchdog: " + line[:160]
    for line in reversed(detail):
        if "Error" in line or "assert" in line:
            return "test failed: " + line[:160]
    return "test failed: " + (detail[-1][:160] if detail else "")


def compile_failed(sim_text, output):
    patterns = (r"^%Error(?!-ASSERT)", r"syntax error", r"\berror\b.*\.sv:\d+", r"elaboration failed",
                r"compil\w* (failed|error)")
    text = sim_text + "\n" + output
    return any(re.search(pattern, text, re.IGNORECASE | re.MULTILINE) for pattern in patterns)


def first_error(text):
    for line in text.splitlines():
        if re.search(r"error", line, re.IGNORECASE) and not line.startswith("$"):
            return line.strip()[:200]
    return ""


def last_error(output):
    lines = [line.strip() for line in output.splitlines() if "ERROR" in line or "error" in line]
    return lines[-1][:200] if lines else ""


def recheck_proof(row):
    """Run a proved row's lockstep miter again on the current RTL."""
    command = [sys.executable, str(HERE / "miter.py"), row["id"], "--work", str(WORK)]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    lines = (result.stdout + result.stderr).strip().splitlines()
    return result.returncode == 0, (lines[-1] if lines else f"miter.py exit {result.returncode}")


def run_row(row, args, baseline):
    identifier = row["id"]
    copy = WORK / identifier
    outcome = {"id": identifier, "unit": row["unit"], "class": row["class"], "test": row["test"],
               "result": "", "detail": "", "seconds": 0.0}
    if row["test"] in ("", "none"):
        outcome.update(result=NO_TEST, detail="no catching test named yet")
        return outcome
    suite, _, test = row["test"].partition("::")
    if not suite_exists(suite):
        outcome.update(result=NO_TEST, detail=f"no suite {suite}")
        return outcome
    known = baseline.get(row["test"])
    if known and known[0] != SURVIVED:
        outcome.update(result=BASELINE_FAILS, detail=f"unmutated copy: {known[0]}, {known[1]}")
        return outcome

    make_copy(copy)
    used, note = plant(copy, row)
    if used is None:
        outcome.update(result=LINE_GONE, detail=note)
        return outcome
    (result, detail), seconds = run_test(copy, suite, test, args, copy / "run.log")
    if note:
        detail = f"{detail} ({note})"
    if result == SURVIVED and proof(row):
        started = time.monotonic()
        proved, detail = recheck_proof(row)
        seconds += time.monotonic() - started
        if not proved:
            result = PROOF_FAILS
    outcome.update(result=result, detail=detail, seconds=seconds)
    if not args.keep and result in (KILLED, SURVIVED):
        for name in COPIED:
            shutil.rmtree(copy / name, ignore_errors=True)
    return outcome


def run_baseline_test(name, args):
    """One catching test on an unmutated copy. A kill only counts when the same
    test passes there. A suite builds in one folder, so every test gets its own copy."""
    suite, _, test = name.partition("::")
    copy = WORK / "baseline" / f"{suite}.{test}"
    make_copy(copy)
    (result, detail), seconds = run_test(copy, suite, test, args, copy / "run.log")
    return name, result, detail, seconds


def main():
    global WORK
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ids", default="", help="comma-separated mutant ids")
    parser.add_argument("--units", default="", help="comma-separated units")
    parser.add_argument("--ci", action="store_true", help=f"only the units listed in {UNITS_IN_CI.name}")
    parser.add_argument("--sim", default="poppy")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1, help="mutants run at once")
    parser.add_argument("--threads", type=int, default=1, help="simulator threads per mutant")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the unmutated run of each catching test")
    parser.add_argument("--keep", action="store_true", help="keep every copy, not only the unresolved ones")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=WORK, help="build folder of the copies and results")
    args = parser.parse_args()
    WORK = args.work.resolve()

    rows = read_table(args.table)
    waivers = [row for row in rows if waiver_reason(row)]
    if any(re.search(r"(?:^|,\s*)waived\b", row["status"], re.IGNORECASE) and not waiver_reason(row) for row in rows):
        print("a waiver without a reason is not accepted")
        return 1
    if any(waiver_reason(row) and proof(row) for row in rows):
        print("a row is either waived or proved, not both")
        return 1
    if len(waivers) > MAX_WAIVERS:
        print(f"{len(waivers)} waivers in the table, at most {MAX_WAIVERS} are allowed")
        return 1

    selected = rows
    if args.ci:
        units = read_units_in_ci()
        unknown = sorted(set(units) - {row["unit"] for row in rows})
        if unknown:
            print(f"{UNITS_IN_CI.name} names units without rows: {', '.join(unknown)}")
            return 1
        selected = [row for row in selected if row["unit"] in units]
    if args.units:
        wanted = set(args.units.split(","))
        selected = [row for row in selected if row["unit"] in wanted]
    if args.ids:
        wanted = set(args.ids.split(","))
        missing = sorted(wanted - {row["id"] for row in rows})
        if missing:
            print(f"no mutant {', '.join(missing)} in the table")
            return 1
        selected = [row for row in selected if row["id"] in wanted]
    if not selected:
        print("no mutant selected")
        return 0 if args.ci else 1

    started = time.monotonic()
    WORK.mkdir(parents=True, exist_ok=True)
    print(f"{len(selected)} mutants on {args.sim}, seed {args.seed}, {args.jobs} at once", flush=True)
    # Each row starts as soon as the baseline of its test has passed, not
    # after every baseline, and the rows of the longest tests go first.
    baseline = {}
    outcomes = []

    def report(outcome):
        outcomes.append(outcome)
        print(f"{outcome['id']} {outcome['unit']:11} {outcome['result']:14} {outcome['test']:40} "
              f"{outcome['seconds']:5.0f} s  {outcome['detail']}", flush=True)

    def runnable(name):
        return name not in ("", "none") and suite_exists(name.partition("::")[0])

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if args.no_baseline:
            futures = {pool.submit(run_row, row, args, baseline): "row" for row in selected}
        else:
            waiting = {}
            futures = {}
            for row in selected:
                if runnable(row["test"]):
                    waiting.setdefault(row["test"], []).append(row)
                else:
                    futures[pool.submit(run_row, row, args, baseline)] = "row"
            for name in sorted(waiting):
                futures[pool.submit(run_baseline_test, name, args)] = "baseline"
        while futures:
            done, _ = concurrent.futures.wait(futures, return_when=concurrent.futures.FIRST_COMPLETED)
            finished = []
            for future in done:
                if futures.pop(future) == "row":
                    report(future.result())
                    continue
                name, result, detail, seconds = future.result()
                baseline[name] = (result, detail)
                print(f"baseline {name}: {'passed' if result == SURVIVED else result} "
                      f"({seconds:.0f} s){'' if result == SURVIVED else ', ' + detail}", flush=True)
                finished.append((seconds, name))
            for _, name in sorted(finished, reverse=True):
                for row in waiting.pop(name):
                    futures[pool.submit(run_row, row, args, baseline)] = "row"
    outcomes.sort(key=lambda outcome: outcome["id"])

    with open(WORK / "results.csv", "w", newline="") as stream:
        writer = csv.DictWriter(stream, fieldnames=list(outcomes[0]), lineterminator="\n")
        writer.writeheader()
        writer.writerows(outcomes)

    # Summary
    by_id = {row["id"]: row for row in rows}
    counts = {}
    failing = []
    for outcome in outcomes:
        counts[outcome["result"]] = counts.get(outcome["result"], 0) + 1
        if outcome["result"] == KILLED:
            continue
        reason = waiver_reason(by_id[outcome["id"]])
        if outcome["result"] == SURVIVED and reason:
            print(f"{outcome['id']} survived, waived: {reason}")
            continue
        how = proof(by_id[outcome["id"]])
        if outcome["result"] == SURVIVED and how:
            print(f"{outcome['id']} survived, proved equivalent: {how}")
            continue
        failing.append(outcome)
    print()
    print(", ".join(f"{number} {name}" for name, number in sorted(counts.items())))
    for outcome in failing:
        print(f"  {outcome['id']} {outcome['result']}: {outcome['detail']}")
    print(f"{time.monotonic() - started:.0f} s in all, results in {WORK / 'results.csv'}")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
