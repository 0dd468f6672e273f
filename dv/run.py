#!/usr/bin/env python3
"""Build and run the cocotb suites under dv/ on one simulator and check every result."""

import argparse
import hashlib
import importlib.util
import json
import os
import re
import runpy
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ElementTree
from dataclasses import dataclass, field
from pathlib import Path

from cocotb_tools import config

ROOT = Path(__file__).absolute().parent.parent
TIMESCALE = "1ns/1ps"
PRECISION_PER_NS = 1000
DEFAULT_TIMEOUT_S = 600
BUILD_TIMEOUT_S = 1800
LOG_TAIL_LINES = 25
MESSAGES_PER_TEST = 20
JOBS_FILE_POLL_S = 5

SETTINGS = {
    "TOPLEVEL": str,
    "SOURCES": list,
    "MODULES": list,
    "PARAMETERS": dict,
    "SIMS": list,
    "TIMEOUT_S": (int, float),
    "KNOWN_FAIL": list,
    "PYTEST": list,
    "GATE_LEVEL": bool,
    "ON_REQUEST": bool,
}
REQUIRED = ("TOPLEVEL", "SOURCES", "MODULES")
# A suite that sets PYTEST runs those paths under pytest instead of a simulator
PYTEST_REQUIRED = ("PYTEST",)

# Both simulators report in Verilator's words, with the time in precision units
TIMED_MESSAGE = re.compile(r"^\[(\d+)\] %(Error|Fatal)(?:-[A-Z0-9_]+)?: (.*)")
UNTIMED_MESSAGE = re.compile(r"^%(Error|Fatal)(?:-[A-Z0-9_]+)?: (.*)")

print_lock = threading.Lock()
build_locks = {}
build_locks_lock = threading.Lock()


class SuiteError(Exception):
    pass


@dataclass
class Suite:
    name: str
    directory: Path
    toplevel: str
    sources: list
    modules: list
    parameters: dict = field(default_factory=dict)
    sims: list = None
    timeout_s: float = DEFAULT_TIMEOUT_S
    known_fail: list = field(default_factory=list)
    warnings: list = field(default_factory=list)
    pytest: list = None
    gate_level: bool = False
    on_request: bool = False


@dataclass
class Job:
    toplevel: str
    sources: list
    include_dirs: list
    defines: dict
    parameters: dict
    seed: int
    build_dir: Path
    threads: int
    waves: bool
    coverage: bool
    timescale: str = TIMESCALE
    obj_dir: Path = None
    # A netlist with cell models: no timing checks and no random start state
    gate_level: bool = False
    # Compile jobs of a build, set only when it runs, so it never changes the build's stamp
    build_jobs: int = 0


@dataclass
class TestResult:
    name: str
    status: str
    message: str = ""
    start_ns: float = 0.0
    stop_ns: float = 0.0


@dataclass
class SuiteResult:
    suite: Suite
    tests: list = field(default_factory=list)
    errors: list = field(default_factory=list)
    log: Path = None
    seconds: float = 0.0
    filtered: bool = False


# Suite discovery

def load_suite(path):
    try:
        values = runpy.run_path(str(path))
    except Exception as error:
        raise SuiteError(f"{path.relative_to(ROOT)} does not load: {error!r}") from error
    suite_dir = path.parent
    warnings = []
    for name in values:
        if name.isupper() and name not in SETTINGS:
            warnings.append(f"unknown setting {name} in {path.relative_to(ROOT)} is ignored")
    for name in (PYTEST_REQUIRED if "PYTEST" in values else REQUIRED):
        if name not in values:
            raise SuiteError(f"{path.relative_to(ROOT)} does not set {name}")
    for name, kind in SETTINGS.items():
        if name in values and not isinstance(values[name], kind):
            raise SuiteError(f"{name} in {path.relative_to(ROOT)} has the wrong type")
    return Suite(
        name=suite_dir.name,
        directory=suite_dir,
        toplevel=values.get("TOPLEVEL", ""),
        sources=list(values.get("SOURCES", [])),
        modules=list(values.get("MODULES", [])),
        parameters=dict(values.get("PARAMETERS", {})),
        sims=values.get("SIMS"),
        timeout_s=float(values.get("TIMEOUT_S", DEFAULT_TIMEOUT_S)),
        known_fail=list(values.get("KNOWN_FAIL", [])),
        warnings=warnings,
        pytest=values.get("PYTEST"),
        gate_level=values.get("GATE_LEVEL", False),
        on_request=values.get("ON_REQUEST", False),
    )


def discover(root):
    suites, errors = {}, []
    for path in sorted((root / "dv").rglob("suite.py")):
        try:
            suite = load_suite(path)
        except SuiteError as error:
            errors.append(str(error))
            continue
        if suite.name in suites:
            other = suites[suite.name].directory.relative_to(root)
            errors.append(f"two suites are named {suite.name}: {other} and {suite.directory.relative_to(root)}")
            continue
        suites[suite.name] = suite
    return suites, errors


# File lists

def read_filelist(path, sources, include_dirs, defines):
    if not path.is_file():
        raise SuiteError(f"file list {path.relative_to(ROOT)} not found")
    for raw in path.read_text().splitlines():
        tokens = re.sub(r"(//|#).*", "", raw).split()
        position = 0
        while position < len(tokens):
            token = tokens[position]
            position += 1
            if token.startswith("+incdir+"):
                include_dirs += [ROOT / item for item in token[8:].split("+") if item]
            elif token.startswith("+define+"):
                for item in token[8:].split("+"):
                    if item:
                        name, _, value = item.partition("=")
                        defines[name] = value or "1"
            elif token in ("-f", "-F") and position < len(tokens):
                nested = tokens[position]
                position += 1
                base = ROOT if token == "-f" else path.parent
                read_filelist(base / nested, sources, include_dirs, defines)
            elif token.startswith(("-", "+")):
                raise SuiteError(f"{path.relative_to(ROOT)}: option {token} is not understood")
            else:
                sources.append(ROOT / token)


def collect_sources(suite):
    sources, include_dirs, defines = [], [], {}
    for entry in suite.sources:
        path = ROOT / entry
        if entry.endswith(".f"):
            read_filelist(path, sources, include_dirs, defines)
        else:
            sources.append(path)
    unique = list(dict.fromkeys(path.resolve() for path in sources))
    for path in unique:
        if not path.is_file():
            raise SuiteError(f"source {path} not found")
    return unique, list(dict.fromkeys(include_dirs)), defines


# Simulators

def verilator_commands(job):
    libs = config.libs_dir
    build = [
        "verilator", "--cc", "--exe", "--build",
        "--vpi", "--public-flat-rw",
        "--prefix", "Vtop", "-o", "sim",
        "-Mdir", str(job.obj_dir or job.build_dir / "obj"),
        "--top-module", job.toplevel,
        "--timescale", job.timescale,
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
        # The model's hot code at -O1 instead of Verilator's -Os takes a
        # quarter to a third less compile time and runs about as fast. At -O0
        # the cbt_top model ran several times slower.
        "-MAKEFLAGS", "OPT_FAST=-O1",
    ]
    if job.waves:
        build += ["--trace-fst", "--trace-structs"]
    if job.coverage:
        build += ["--coverage-line", "--coverage-user"]
    build += [f"+incdir+{path}" for path in job.include_dirs]
    build += [f"+define+{name}={value}" for name, value in job.defines.items()]
    build += [f"-G{name}={value}" for name, value in job.parameters.items()]
    build += [str(config.share_dir / "lib" / "verilator" / "verilator.cpp")]
    build += [str(path) for path in job.sources]
    # Verilator calls make with -j 1 unless it is given a job count, and that
    # overrides MAKEFLAGS. With a count it would also merge the C++ files into
    # one per job, which built more slowly here than the files one by one.
    if job.build_jobs:
        build += ["--build-jobs", str(job.build_jobs), "--output-groups", "0"]

    # Random start values from the seed; assertion failures are counted
    # against the running test instead of ending the simulation.
    run = [
        str((job.obj_dir or job.build_dir / "obj") / "sim"),
        "+verilator+rand+reset+2",
        f"+verilator+seed+{job.seed}",
        "+verilator+error+limit+1000000",
    ]
    if job.waves:
        run += ["--trace", "--trace-file", str(job.build_dir / "waves.fst")]
    if job.coverage:
        run += [f"+verilator+coverage+file+{job.build_dir / 'coverage.dat'}"]
    return [build], run, {"COCOTB_TRUST_INERTIAL_WRITES": "1"}


def load_simulator(name):
    if name == "verilator":
        return verilator_commands
    path = ROOT / "tools" / f"sim_{name}.py"
    if not path.is_file():
        sys.exit(f"run.py: no command line for simulator {name} ({path.relative_to(ROOT)} is missing)")
    spec = importlib.util.spec_from_file_location(f"sim_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.commands


# Running

def build_stamp(builds, job):
    """Hash of the build commands and every input, to skip an unchanged build."""
    digest = hashlib.sha256(repr(builds).encode())
    inputs = list(job.sources)
    for directory in job.include_dirs:
        inputs += sorted(path for path in Path(directory).rglob("*") if path.is_file())
    for path in inputs:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def run_logged(command, log, cwd, env, deadline):
    with open(log, "a") as stream:
        stream.write("$ " + " ".join(command) + "\n")
        stream.flush()
        try:
            process = subprocess.Popen(command, cwd=cwd, env=env, stdout=stream,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                       start_new_session=True)
        except OSError as error:
            stream.write(f"{error}\n")
            return 127
        try:
            return process.wait(timeout=max(1.0, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def cocotb_env(suite, results, args):
    env = dict(os.environ)
    # cocotb reads COVERAGE as its own switch for Python coverage, and make
    # exports it when RTL coverage is asked for on its command line.
    env.pop("COVERAGE", None)
    env["COCOTB_USER_COVERAGE"] = "0"
    python_path = [str(ROOT / "dv"), str(suite.directory)]
    if env.get("PYTHONPATH"):
        python_path.append(env["PYTHONPATH"])
    libpython = subprocess.run([sys.executable, "-m", "cocotb_tools.config", "--libpython"],
                               capture_output=True, text=True, check=True).stdout.strip()
    env.update({
        "PYTHONPATH": os.pathsep.join(python_path),
        "PYTHONUNBUFFERED": "1",
        "PYGPI_PYTHON_BIN": sys.executable,
        "GPI_USERS": f"{libpython};{config.pygpi_entry_point()}",
        "COCOTB_TOPLEVEL": suite.toplevel,
        "TOPLEVEL_LANG": "verilog",
        "COCOTB_TEST_MODULES": ",".join(suite.modules),
        "COCOTB_RESULTS_FILE": str(results),
        "COCOTB_RANDOM_SEED": str(args.seed),
        "COCOTB_ANSI_OUTPUT": "0",
        # Assertion rewriting of imported packages breaks galois's compiled
        # functions, so only the test modules are rewritten.
        "COCOTB_REWRITE_ASSERTION_FILES": "test_*.py",
        # dv/sizes.py reads it: the CI size of make test or the full size of make regress
        "CBT_TEST_SIZE": args.size,
    })
    if args.tests:
        env["COCOTB_TEST_FILTER"] = args.tests
    return env


def read_results(path):
    tests = []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        properties = {item.get("name"): item.get("value") for item in case.iter("property")}
        scale = {"ps": 1e-3, "ns": 1.0, "us": 1e3, "ms": 1e6}.get(properties.get("sim_time_unit", "ns"), 1.0)
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        if failure is not None:
            status, message = "failed", failure.get("message") or failure.text or ""
        elif case.find("skipped") is not None:
            status, message = "skipped", ""
        else:
            status, message = "passed", ""
        tests.append(TestResult(
            name=case.get("name"),
            status=status,
            message=message.strip(),
            start_ns=float(properties.get("sim_time_start", 0)) * scale,
            stop_ns=float(properties.get("sim_time_stop", 0)) * scale,
        ))
    return tests


def attribute_messages(log, result):
    """Fail the test that was running when the simulator reported an error."""
    timed, untimed = [], []
    for line in log.read_text(errors="replace").splitlines():
        match = TIMED_MESSAGE.match(line)
        if match:
            timed.append((int(match.group(1)) / PRECISION_PER_NS, line.strip()))
        elif UNTIMED_MESSAGE.match(line):
            untimed.append(line.strip())
    ran = [test for test in result.tests if test.status != "skipped"]
    # An assertion that fails on every cycle can print hundreds of thousands of
    # lines, so each test keeps its first few and counts the rest
    kept = {}
    dropped = {}
    for time_ns, line in timed:
        owner = None
        for test in ran:
            if test.start_ns <= time_ns:
                owner = test
        if owner is None or time_ns > ran[-1].stop_ns + 1.0:
            if len(result.errors) < MESSAGES_PER_TEST:
                result.errors.append(f"simulator error outside any test: {line}")
            continue
        if owner.status == "passed":
            owner.status = "failed"
            owner.message = line
            kept[id(owner)] = 1
        elif line in owner.message:
            continue
        elif kept.get(id(owner), 0) < MESSAGES_PER_TEST:
            owner.message += "\n" + line
            kept[id(owner)] = kept.get(id(owner), 0) + 1
        else:
            dropped[id(owner)] = dropped.get(id(owner), 0) + 1
    for test in ran:
        if dropped.get(id(test)):
            test.message += f"\n... and {dropped[id(test)]} more simulator errors"
    return bool(timed), untimed


def run_pytest(suite, args):
    result = SuiteResult(suite=suite, filtered=bool(args.tests))
    started = time.monotonic()
    build_dir = ROOT / "build" / "pytest" / suite.name
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    result.log = build_dir / "pytest.log"
    for stale in (results, result.log):
        stale.unlink(missing_ok=True)
    env = dict(os.environ)
    env["CBT_TEST_SIZE"] = args.size
    env["PYTHONPATH"] = os.pathsep.join([str(ROOT / "dv"), str(suite.directory)] +
                                        ([env["PYTHONPATH"]] if env.get("PYTHONPATH") else []))
    env["PYTHONHASHSEED"] = str(args.seed)
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
               f"--junitxml={results}"] + [str(suite.directory / path) for path in suite.pytest]
    if args.tests:
        command += ["-k", args.tests]
    code = run_logged(command, result.log, ROOT, env, started + suite.timeout_s)
    result.seconds = time.monotonic() - started
    if code is None:
        result.errors.append(f"timed out after {suite.timeout_s:.0f} s")
    if not results.is_file():
        if not result.errors:
            result.errors.append(f"pytest exited {code} without a results file")
        return result
    try:
        result.tests = read_results(results)
    except ElementTree.ParseError as error:
        result.errors.append(f"results file is not readable: {error}")
        return result
    if not result.tests:
        result.errors.append("no tests ran")
    elif code not in (0, 1, None):
        result.errors.append(f"pytest exited {code}")
    return result


def run_suite(suite, simulator, args):
    if suite.pytest is not None:
        args.build_done(build_group(suite))
        return run_pytest(suite, args)
    result = SuiteResult(suite=suite, filtered=bool(args.tests))
    started = time.monotonic()
    build_dir = ROOT / "build" / args.sim / suite.name
    build_dir.mkdir(parents=True, exist_ok=True)
    results = build_dir / "results.xml"
    result.log = build_dir / "sim.log"
    for stale in (results, result.log):
        stale.unlink(missing_ok=True)

    try:
        sources, include_dirs, defines = collect_sources(suite)
    except SuiteError as error:
        result.errors.append(str(error))
        return result

    job = Job(toplevel=suite.toplevel, sources=sources, include_dirs=include_dirs,
              defines=defines, parameters=suite.parameters, seed=args.seed,
              build_dir=build_dir, threads=args.threads, waves=args.waves,
              coverage=args.coverage, gate_level=suite.gate_level)
    # Suites with the same sources, options and parameters (the top-level ones)
    # share one build, in a folder named after the hash of its inputs.
    shared = ROOT / "build" / args.sim / "shared"
    job.obj_dir = shared / "pending"
    builds, run, extra_env = simulator(job)
    if builds:
        job.obj_dir = shared / build_stamp(builds, job)[:16]
        builds, run, extra_env = simulator(job)
    env = cocotb_env(suite, results, args)
    env.update(extra_env)

    # TIMEOUT_S covers the simulation alone, so a slow C++ build does not eat it
    stamp_path = job.obj_dir / "build.stamp"
    stamp = build_stamp(builds, job) if builds else ""
    with build_locks_lock:
        lock = build_locks.setdefault(stamp, threading.Lock())
    with lock:
        if builds and not (stamp_path.is_file() and stamp_path.read_text() == stamp):
            args.build_started(build_group(suite))
            stamp_path.unlink(missing_ok=True)
            job.obj_dir.mkdir(parents=True, exist_ok=True)
            # The suites waiting on a shared build lend it their threads
            threads = min(os.cpu_count() or 1, args.threads * args.sharing.get(build_group(suite), 1))
            job.build_jobs = threads
            builds, _, _ = simulator(job)
            build_env = dict(env, MAKEFLAGS=f"-j{threads}")
            for command in builds:
                code = run_logged(command, result.log, build_dir, build_env, started + BUILD_TIMEOUT_S)
                if code != 0:
                    reason = "timed out" if code is None else f"exited {code}"
                    result.errors.append(f"build {reason}")
                    result.seconds = time.monotonic() - started
                    return result
            stamp_path.write_text(stamp)
        elif builds:
            with open(result.log, "a") as stream:
                stream.write(f"build in {job.obj_dir.relative_to(ROOT)} is up to date\n")
    args.build_done(build_group(suite))

    code = run_logged(run, result.log, build_dir, env, time.monotonic() + suite.timeout_s)
    result.seconds = time.monotonic() - started
    if code is None:
        result.errors.append(f"timed out after {suite.timeout_s:.0f} s")
    elif code < 0 or code > 128:
        result.errors.append(f"simulator crashed (exit {code})")

    if not results.is_file():
        if not result.errors:
            result.errors.append("no results file was written")
        return result
    try:
        result.tests = read_results(results)
    except ElementTree.ParseError as error:
        result.errors.append(f"results file is not readable: {error}")
        return result
    if not result.tests:
        result.errors.append("no tests ran")
        return result

    timed, untimed = attribute_messages(result.log, result)
    failed = any(test.status == "failed" for test in result.tests)
    if code not in (0, None) and not (timed or failed or result.errors):
        result.errors.append(f"simulator exited {code} with every test passed")
        result.errors += untimed[:5]
    return result


def build_group(suite):
    return suite.toplevel, tuple(suite.sources), tuple(sorted(suite.parameters.items()))


# Scheduling

def durations_path(sim, size):
    return ROOT / "build" / sim / ("durations.json" if size == "ci" else f"durations_{size}.json")


def expected_seconds(sim, size):
    """Seconds per suite from the last run here at this size, else from dv/suite_times.txt."""
    times = {}
    table = ROOT / "dv" / "suite_times.txt"
    if table.is_file():
        lines = [line.split() for line in table.read_text().splitlines() if line.strip() and not line.startswith("#")]
        header, rows = lines[0], lines[1:]
        if sim in header:
            column = header.index(sim)
            times = {row[0]: float(row[column]) for row in rows if row[column] != "-"}
    history_path = durations_path(sim, size)
    history = json.loads(history_path.read_text()) if history_path.is_file() else {}
    return {**times, **history}, history


def read_jobs_file(path, jobs, warned):
    if path is None or not path.is_file():
        return jobs
    text = path.read_text().strip()
    if text.isdigit() and int(text) > 0:
        return int(text)
    if not warned:
        print(f"  warning: {path} holds {text!r}, not a job count, so the limit stays at {jobs}")
        warned.append(path)
    return jobs


def run_scheduled(selected, simulator, args, jobs, on_result):
    """Run the suites in the given order, at most the job limit at once.

    A suite whose shared build another suite is making does not take a slot
    until that build is done, so the slot runs the next suite instead. Until
    the first suite of a group has found out whether it must build, nothing
    later in the order starts. The limit is read again from --jobs-file
    whenever a suite ends and every few seconds, so a caller can hand over
    cores that it no longer needs.
    """
    pending = list(selected)
    running = set()
    finished = []
    undecided, building, built = set(), set(), set()
    changed = threading.Condition()
    warned = []

    def build_started(group):
        with changed:
            undecided.discard(group)
            building.add(group)
            changed.notify()

    def build_done(group):
        with changed:
            undecided.discard(group)
            building.discard(group)
            built.add(group)
            changed.notify()

    def next_suite():
        for suite in pending:
            group = build_group(suite)
            if group in undecided:
                return None
            if group not in building:
                return suite
        return None

    def worker(suite):
        try:
            result = run_suite(suite, simulator, args)
        except Exception as error:
            result = SuiteResult(suite=suite, filtered=bool(args.tests))
            result.errors.append(f"runner error: {error!r}")
        build_done(build_group(suite))
        with changed:
            running.discard(suite.name)
            finished.append(result)
            changed.notify()

    args.build_started = build_started
    args.build_done = build_done
    with changed:
        while pending or running or finished:
            jobs = read_jobs_file(args.jobs_file, jobs, warned)
            while len(running) < jobs:
                suite = next_suite()
                if suite is None:
                    break
                pending.remove(suite)
                if build_group(suite) not in built:
                    undecided.add(build_group(suite))
                running.add(suite.name)
                threading.Thread(target=worker, args=(suite,), daemon=True).start()
            while finished:
                result = finished.pop(0)
                changed.release()
                try:
                    on_result(result)
                finally:
                    changed.acquire()
            if pending or running:
                changed.wait(timeout=JOBS_FILE_POLL_S if args.jobs_file else None)


# Report

def classify(result):
    counts = {"passed": 0, "failed": 0, "skipped": 0, "known": 0, "unexpected": 0}
    lines = []
    known = set(result.suite.known_fail)
    for test in result.tests:
        listed = test.name in known
        if test.status == "skipped":
            counts["skipped"] += 1
        elif test.status == "passed":
            counts["passed"] += 1
            if listed:
                counts["unexpected"] += 1
                lines.append(f"  PASS {test.name} (listed as a known issue, passed unexpectedly)")
        elif listed:
            counts["known"] += 1
            lines.append(f"  known issue {test.name}: {first_line(test.message)}")
        else:
            counts["failed"] += 1
            lines.append(f"  FAIL {test.name}")
            lines += ["    " + line for line in test.message.splitlines()[-12:]]
    counts["failed"] += len(result.errors)
    lines += [f"  ERROR {error}" for error in result.errors]
    if result.tests and not result.filtered:
        names = {test.name for test in result.tests}
        lines += [f"  warning: known issue {name} names no test" for name in result.suite.known_fail if name not in names]
    return counts, lines


def first_line(text):
    return text.splitlines()[0] if text else ""


def report(result, sim):
    counts, lines = classify(result)
    head = (f"{sim} {result.suite.name}: {counts['passed']} passed, {counts['failed']} failed"
            f", {counts['skipped']} skipped, {counts['known']} known issues ({result.seconds:.1f} s)")
    with print_lock:
        print(head)
        for warning in result.suite.warnings:
            print(f"  warning: {warning}")
        for line in lines:
            print(line)
        if result.errors and result.log and result.log.is_file():
            print(f"  last lines of {result.log.relative_to(ROOT)}:")
            for line in result.log.read_text(errors="replace").splitlines()[-LOG_TAIL_LINES:]:
                print("    " + line)
        elif counts["failed"] and result.log and result.log.is_file():
            print(f"  log: {result.log.relative_to(ROOT)}")
        sys.stdout.flush()
    return counts


def main():
    global ROOT
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulator name (verilator, or one with tools/sim_NAME.py)")
    parser.add_argument("--suite", default="", help="comma-separated suite names (default: all)")
    parser.add_argument("--tests", default="", help="regular expression on test names")
    parser.add_argument("--seed", type=int, default=1, help="seed of the random start state and of the tests")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="suites run at once")
    parser.add_argument("--waves", action="store_true", help="write a waveform per suite")
    parser.add_argument("--coverage", action="store_true", help="collect line and user coverage (Verilator only)")
    parser.add_argument("--root", type=Path, default=ROOT, help="repository to run (default: this one)")
    parser.add_argument("--list", action="store_true", help="list the suites and stop")
    parser.add_argument("--threads", type=int, default=0, help="simulator threads per suite (default: cores over jobs)")
    parser.add_argument("--timeout", type=float, default=0, help="seconds per suite, over the suite's TIMEOUT_S")
    parser.add_argument("--jobs-file", type=Path, help="file whose number, once written, replaces --jobs")
    parser.add_argument("--size", choices=("ci", "full"), default="ci",
                        help="test counts: the CI size of make test or the full size of make regress")
    args = parser.parse_args()
    ROOT = args.root.resolve()
    if args.jobs_file:
        args.jobs_file = args.jobs_file.absolute()

    if args.seed < 1:
        parser.error("--seed must be 1 or more")
    if args.coverage and args.sim != "verilator":
        parser.error("--coverage needs --sim verilator")
    simulator = load_simulator(args.sim)
    suites, load_errors = discover(ROOT)
    for error in load_errors:
        print(f"ERROR {error}")
    if args.suite:
        load_errors = []

    if args.list:
        for suite in suites.values():
            sims = ",".join(suite.sims) if suite.sims is not None else "every simulator"
            when = ", when named" if suite.on_request else ""
            print(f"{suite.name:24} {suite.directory.relative_to(ROOT)}  {sims}{when}")
        return 0

    chosen = [name for name in args.suite.split(",") if name]
    unknown = [name for name in chosen if name not in suites]
    if unknown:
        print(f"run.py: no suite named {', '.join(unknown)}")
        print("0 passed, 1 failed")
        return 1
    # A suite marked ON_REQUEST runs only when named. A suite without a time
    # keeps its folder order after the timed ones.
    selected = [suite for suite in suites.values()
                if suite.name in chosen or (not chosen and not suite.on_request)]
    for suite in selected:
        if suite.sims is not None and args.sim not in suite.sims:
            print(f"{args.sim} {suite.name}: not run, the suite declares SIMS = {suite.sims}")
    selected = [suite for suite in selected if suite.sims is None or args.sim in suite.sims]
    if args.timeout > 0:
        for suite in selected:
            suite.timeout_s = args.timeout

    # Longest suites first, from the last run's times or the committed table
    expected, history = expected_seconds(args.sim, args.size)
    selected.sort(key=lambda suite: -expected.get(suite.name, 0.0))
    jobs = max(1, min(args.jobs, len(selected) or 1))
    args.threads = args.threads or max(1, (os.cpu_count() or 1) // jobs)
    args.sharing = {}
    for suite in selected:
        args.sharing[build_group(suite)] = min(jobs, args.sharing.get(build_group(suite), 0) + 1)

    later = f", or as many as {args.jobs_file} says" if args.jobs_file else ""
    print(f"running {len(selected)} suites on {args.sim}, seed {args.seed}, {args.size} size, {jobs} at once{later}")
    started = time.monotonic()
    totals = {"passed": 0, "failed": len(load_errors), "skipped": 0, "known": 0, "unexpected": 0}

    def on_result(result):
        history[result.suite.name] = round(result.seconds, 1)
        for key, value in report(result, args.sim).items():
            totals[key] += value

    run_scheduled(selected, simulator, args, jobs, on_result)

    history_path = durations_path(args.sim, args.size)
    history_path.parent.mkdir(parents=True, exist_ok=True)
    history_path.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")
    ran = totals["passed"] + totals["failed"] + totals["known"]
    if ran == 0 and totals["failed"] == 0:
        print("no test ran")
        totals["failed"] = 1
    print(f"{time.monotonic() - started:.0f} s in all")
    if totals["known"] or totals["unexpected"]:
        print(f"known issues: {totals['known']} failed as expected, {totals['unexpected']} passed unexpectedly")
    print(f"{totals['passed']} passed, {totals['failed']} failed, {totals['skipped']} skipped")
    return 1 if totals["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
