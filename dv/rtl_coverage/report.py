#!/usr/bin/env python3
"""Merge the Verilator coverage of the suites, score the shipped RTL and check the cover points."""

import argparse
import re
import shutil
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

import yaml
from xml.etree import ElementTree

ROOT = Path(__file__).absolute().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run  # noqa: E402

SHIPPED = ROOT / "rtl" / "cbt_top.f"
EXCLUSIONS = ROOT / "dv" / "rtl_coverage" / "exclusions.txt"
TARGET = 90.0
TOP_MODULE = "cbt_top"
COVER_FILE = "coverage_top.yml"

# Suites that the CI coverage run leaves out, because the suites and tests it
# runs reach every line point, branch arm and cover bin that these reach.
# Each still runs in make test on the simulator, where its checks count, and
# --all fails if one of them ever reaches something that the run misses.
LEFT_OUT = (
    # unit suites
    "correct",
    "entry",
    "ext",
    "gf",
    "interp",
    "kes",
    "ram",
    "rob",
    "rob_ext",
    "rob_flush",
    "syndrome",
    # cbt_fifo's last arm is now reached by tp_smoke as well
    "fifo",
    # tp_core, tp_front and tp_release together reach every point that tp
    # reaches, and the first two took 130 s under Verilator to tp's 237 s
    "tp",
    # top-level suites
    "top_combine",
    "top_ext_faults",
    "top_soft_corners",
    "top_random_bus",
    "top_random_frames",
    "top_random_timeout",
    "top_random",
    "top_ext_random",
    "top_erase_random",
    "top_soft_wrong_word",
    "top_soft",
    # every point and bin of top_tp is reached by top_tp_faults and the unit
    # suites of the fallback
    "top_tp",
    # the earlier targets measured again with TP_ETA set, which reach nothing more
    "top_tp_targets",
    # copies and short codes at line rate, which reach nothing more
    "top_line_rate",
)

# Suites that the CI coverage run cuts to fewer tests: to those that reach
# what no other suite of the run reaches, or to all but long tests that reach
# nothing more. --all runs their other tests as well and fails if those reach
# anything more.
FILTERED = {
    "engine_faults": ("test_parity_word_ram",),
    # every test but the two line-rate runs at RS(255,223) depth 8, which reach nothing more
    "top_erase": ("test_erase_bursts_depth8", "test_erase_first_and_last_positions", "test_erase_shapes_and_fcr",
                  "test_erase_en_off_and_mixed", "test_erase_combined_copies", "test_erase_in_lock_zero_llrs",
                  "test_erase_screen", "test_erase_soft_rules", "test_erase_extrinsic",
                  "test_erase_parity_hard_buffer_retry", "test_erase_parity_hard_buffer_and_retention",
                  "test_erase_parity_retention_hard_extrinsic", "test_erase_parity_retention_soft_once",
                  "test_erase_flush_mid_burst", "test_erase_reset_mid_burst", "test_erase_max_recommit_under_traffic"),
    # every test but the list sizes and stopping rules, 260 s of Verilator time, which reach nothing more
    "top_ext": ("test_ext_hard_beta_and_shapes", "test_ext_hard_copies_extreme_lambda",
                "test_ext_soft_ties_and_far_competitors", "test_ext_soft_competitor_counts",
                "test_ext_speculative_slot_rewritten", "test_ext_ring_wrap_lagging_consumer", "test_ext_flush_aborted",
                "test_ext_iteration_resent"),
    "top_flush": ("test_flush_slots_resident",),
    "top_parity": ("test_parity_engine0_node_ram_once",),
    # TP_ROUTE 3 (hand-over) and 1 (bypass), and every bin of the fallback's
    # cover points (route by outcome, eta, TP_FOUND, winning pattern, full
    # queue on each policy). The other four tests reach nothing more.
    "top_tp_faults": ("test_handover_engine_failure", "test_handover_watchdog", "test_bypass_route",
                      "test_codewords_found", "test_fallback_parity", "test_flush_fallback_busy",
                      "test_bypass_route_outcomes", "test_bypass_route_flush", "test_engine_then_fallback_parity",
                      "test_engine_route_screen_flush", "test_queue_full_stall", "test_queue_full_bypass"),
}
SELECTION_DIR = "selection"

# Verilator files the arms ahead of the last in an if/else-if chain, every
# case item and some arms inside loops as line points, so those comments are
# counted as branch arms too.
ARM_COMMENTS = {"if", "else", "elsif", "case"}
LINE_TYPES = {"line", "branch"}

EXCLUSION_LINE = re.compile(
    r"^(?P<file>\S+)\s+(?P<where>\d+(?:-\d+)?|/(?:[^/\\]|\\.)+/)(?:@(?P<arm>\w+))?(?:\s+(?P<reason>.*))?$")


class ReportError(Exception):
    pass


@dataclass
class Point:
    path: Path
    line: int
    column: int
    kind: str
    comment: str
    lines: set
    count: int = 0
    excluded: bool = False

    @property
    def arm(self):
        return self.kind == "branch" or self.comment in ARM_COMMENTS


@dataclass
class Exclusion:
    number: int
    path: Path
    first: int = 0
    last: int = 0
    pattern: re.Pattern = None
    arm: str = ""
    reason: str = ""
    points: list = field(default_factory=list)

    def where(self):
        if self.pattern is not None:
            text = f"/{self.pattern.pattern}/"
        else:
            text = str(self.first) if self.first == self.last else f"{self.first}-{self.last}"
        return text + (f"@{self.arm}" if self.arm else "")


# Sources and suites

def is_package(path):
    return re.search(r"^\s*package\s+\w+", path.read_text(), re.MULTILINE) is not None


def shipped_files():
    sources, include_dirs, defines = [], [], {}
    try:
        run.read_filelist(SHIPPED, sources, include_dirs, defines)
    except run.SuiteError as error:
        raise ReportError(str(error)) from error
    files = [path.resolve() for path in sources]
    return [path for path in files if not is_package(path)], [path for path in files if is_package(path)]


@dataclass
class Plan:
    compiled: dict
    tops: list
    whole: list
    filtered: dict
    left_out: list

    def tests_pattern(self):
        """The tests of FILTERED, as a filter on cocotb's module.test names."""
        return r"\.(" + "|".join(name for names in self.filtered.values() for name in names) + r")\b"

    def other_tests_pattern(self):
        return r"^(?!.*" + self.tests_pattern() + ")"


@dataclass
class Run:
    """The coverage files of one suite, or of the tests of a suite on one side of FILTERED."""
    suite: str
    folder: Path
    label: str
    top: bool

    @property
    def data(self):
        return self.folder / "coverage.dat"

    @property
    def cover(self):
        return self.folder / COVER_FILE


def coverage_plan(scored):
    """Suites that compile scored files, and how the CI coverage run takes each of them."""
    suites, errors = run.discover(ROOT)
    compiled, tops, groups = {}, [], {}
    for suite in suites.values():
        if suite.pytest is not None or not suite.toplevel or suite.on_request:
            continue
        if suite.sims is not None and "verilator" not in suite.sims:
            continue
        try:
            sources, _, _ = run.collect_sources(suite)
        except run.SuiteError as error:
            errors.append(str(error))
            continue
        files = set(sources) & set(scored)
        if files:
            compiled[suite.name] = files
            if suite.toplevel == TOP_MODULE:
                tops.append(suite.name)
                groups.setdefault(run.build_group(suite), []).append(suite.name)

    for table, names in (("LEFT_OUT", LEFT_OUT), ("FILTERED", FILTERED)):
        unknown = [name for name in names if name not in compiled]
        if unknown:
            errors.append(f"{table} names {', '.join(unknown)}, which are not Verilator suites of scored files")
    both = sorted(set(LEFT_OUT) & set(FILTERED))
    if both:
        errors.append(f"{', '.join(both)} both left out and filtered")
    for name, tests in FILTERED.items():
        if not tests or not all(re.fullmatch(r"\w+", test) for test in tests):
            errors.append(f"FILTERED gives {name} no test names")

    # One cbt_top model serves every top-level suite only if they agree on
    # toplevel, sources and parameters. A second group costs a second build.
    if len(groups) > 1:
        split = "; ".join(", ".join(sorted(names)) for names in groups.values())
        errors.append(f"the {TOP_MODULE} suites fall into {len(groups)} builds ({split}), so the run would "
                      f"build {TOP_MODULE} {len(groups)} times")
    if errors:
        raise ReportError("; ".join(errors))

    whole = sorted(name for name in compiled if name not in LEFT_OUT and name not in FILTERED)
    plan = Plan(compiled=compiled, tops=sorted(tops), whole=whole,
                filtered={name: FILTERED[name] for name in sorted(FILTERED)},
                left_out=[name for name in LEFT_OUT])
    if not [name for name in plan.tops if name not in LEFT_OUT]:
        raise ReportError(f"no Verilator suite of the run has {TOP_MODULE} as its top, so no cover points are sampled")
    return plan


def coverage_runs(plan, sim_dir, out_dir, everything):
    """The runs that the report counts, and those that --all checks against them."""
    kept = [Run(name, sim_dir / name, name, name in plan.tops) for name in plan.whole]
    left = []
    for name, tests in plan.filtered.items():
        folder = out_dir / SELECTION_DIR / name if everything else sim_dir / name
        kept.append(Run(name, folder, f"{name} ({', '.join(tests)})", name in plan.tops))
    if everything:
        left = [Run(name, sim_dir / name, name, name in plan.tops) for name in plan.left_out]
        left += [Run(name, sim_dir / name, f"{name} (its other tests)", name in plan.tops) for name in plan.filtered]
    return kept, left


def keep_selection(plan, sim_dir, out_dir, since):
    """Copy the files of the filtered runs aside, before --all runs those suites again."""
    errors = []
    for name in plan.filtered:
        target = out_dir / SELECTION_DIR / name
        shutil.rmtree(target, ignore_errors=True)
        target.mkdir(parents=True)
        wanted = ["coverage.dat", "results.xml"] + ([COVER_FILE] if name in plan.tops else [])
        for file_name in wanted:
            source = sim_dir / name / file_name
            if not source.is_file():
                errors.append(f"{relative(source)} is missing")
            elif since is not None and source.stat().st_mtime < since.stat().st_mtime:
                errors.append(f"{relative(source)} is older than this run")
            else:
                shutil.copy2(source, target / file_name)
    return errors


def tests_run(folder):
    try:
        return [test.name for test in run.read_results(folder / "results.xml")]
    except (OSError, ElementTree.ParseError) as error:
        raise ReportError(f"{relative(folder / 'results.xml')} is not readable: {error}") from error


def check_tests(plan, kept, left):
    """A filtered run holds exactly the tests of FILTERED, and its other side none of them."""
    errors = []
    for side, runs in (("kept", kept), ("left", left)):
        for item in runs:
            if item.suite not in plan.filtered:
                continue
            wanted = set(plan.filtered[item.suite])
            try:
                names = set(tests_run(item.folder))
            except ReportError as error:
                errors.append(str(error))
                continue
            if side == "kept" and names != wanted:
                errors.append(f"{item.suite} ran {', '.join(sorted(names)) or 'no test'} instead of "
                              f"{', '.join(sorted(wanted))}")
            if side == "left" and (not names or names & wanted):
                errors.append(f"{item.suite}, run for its other tests, ran {', '.join(sorted(names)) or 'no test'}")
    return errors


# Coverage data

def parse_ranges(text):
    lines = set()
    for item in filter(None, text.split(",")):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    for number, raw in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not raw or raw.startswith("#"):
            continue
        match = re.match(r"^C '(.*)' (\d+)$", raw)
        if not match:
            raise ReportError(f"{path}:{number}: not a coverage record")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{path}:{number}: field without a value")
            fields[key] = value
        missing = [key for key in ("f", "l", "n", "t") if key not in fields]
        if missing:
            raise ReportError(f"{path}:{number}: no {', '.join(missing)} field")
        points.append((fields, int(match.group(2))))
    return points


def merge_points(records, scored):
    """Sum every instance of a point, keyed by its place in the source."""
    merged, other_types = {}, {}
    for fields, count in records:
        path = Path(fields["f"]).resolve()
        if path not in scored:
            continue
        if fields["t"] not in LINE_TYPES:
            other_types[fields["t"]] = other_types.get(fields["t"], 0) + 1
            continue
        key = (path, int(fields["l"]), int(fields["n"]), fields["t"], fields.get("o", ""))
        point = merged.get(key)
        if point is None:
            point = merged[key] = Point(path, key[1], key[2], key[3], key[4], set())
        point.lines |= parse_ranges(fields.get("S", ""))
        point.count += count
    return list(merged.values()), other_types


def verilator_coverage(arguments, log):
    command = ["verilator_coverage"] + [str(item) for item in arguments]
    with open(log, "a") as stream:
        stream.write("$ " + " ".join(command) + "\n")
        stream.flush()
        try:
            code = subprocess.run(command, stdout=stream, stderr=subprocess.STDOUT).returncode
        except OSError as error:
            raise ReportError(f"verilator_coverage does not start: {error}") from error
    if code != 0:
        raise ReportError(f"verilator_coverage exited {code}, see {log}")


# Exclusions

def read_exclusions(path, scored, errors):
    exclusions = []
    if not path.is_file():
        errors.append(f"{relative(path)} is missing")
        return exclusions
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        place = f"{relative(path)}:{number}"
        match = EXCLUSION_LINE.match(text)
        if not match:
            errors.append(f"{place}: not FILE LINES-or-/PATTERN/[@ARM] REASON")
            continue
        source = (ROOT / match.group("file")).resolve()
        if source not in scored:
            errors.append(f"{place}: {match.group('file')} is not a scored file of {relative(SHIPPED)}")
            continue
        reason = (match.group("reason") or "").strip()
        if not re.search(r"[A-Za-z]{2,}.*\s.*[A-Za-z]{2,}", reason):
            errors.append(f"{place}: exclusion without a reason")
            continue
        exclusion = Exclusion(number=number, path=source, arm=match.group("arm") or "", reason=reason)
        where = match.group("where")
        if where.startswith("/"):
            try:
                exclusion.pattern = re.compile(where[1:-1])
            except re.error as error:
                errors.append(f"{place}: bad pattern: {error}")
                continue
        else:
            first, _, last = where.partition("-")
            exclusion.first, exclusion.last = int(first), int(last or first)
            if exclusion.last < exclusion.first:
                errors.append(f"{place}: range runs backwards")
                continue
        exclusions.append(exclusion)
    return exclusions


def apply_exclusions(exclusions, points, sources, errors):
    for exclusion in exclusions:
        text = sources[exclusion.path]
        for point in points:
            if point.path != exclusion.path or exclusion.arm not in ("", point.comment):
                continue
            if exclusion.pattern is not None:
                hit = exclusion.pattern.search(text[point.line - 1]) is not None
            else:
                hit = exclusion.first <= point.line <= exclusion.last
            if hit:
                exclusion.points.append(point)
        place = f"{relative(EXCLUSIONS)}:{exclusion.number}"
        if not exclusion.points:
            errors.append(f"{place}: {exclusion.where()} matches no coverage point in {relative(exclusion.path)}")
        reached = [point for point in exclusion.points if point.count]
        if reached:
            lines = ", ".join(str(point.line) for point in reached)
            errors.append(f"{place}: excludes code that ran (line {lines} of {relative(exclusion.path)})")
        for point in exclusion.points:
            point.excluded = True


# Scoring

@dataclass
class Score:
    lines_hit: int = 0
    lines: int = 0
    arms_hit: int = 0
    arms: int = 0
    missed_lines: list = field(default_factory=list)
    missed_arms: list = field(default_factory=list)

    def add(self, other):
        self.lines_hit += other.lines_hit
        self.lines += other.lines
        self.arms_hit += other.arms_hit
        self.arms += other.arms


def percent(hit, total):
    return 100.0 * hit / total if total else None


def score_file(points):
    """A line counts as covered when every point attached to it ran."""
    score = Score()
    attached = {}
    for point in points:
        if point.excluded:
            continue
        for line in point.lines:
            attached.setdefault(line, []).append(point)
        if point.arm:
            score.arms += 1
            if point.count:
                score.arms_hit += 1
            else:
                score.missed_arms.append(point)
    for line, owners in sorted(attached.items()):
        score.lines += 1
        if all(owner.count for owner in owners):
            score.lines_hit += 1
        else:
            score.missed_lines.append(line)
    return score


def figure(hit, total):
    value = percent(hit, total)
    return "-" if value is None else f"{value:5.1f}% {hit:>5}/{total:<5}"


def ranges(numbers):
    spans, start, previous = [], None, None
    for number in sorted(numbers):
        if start is None:
            start = previous = number
        elif number == previous + 1:
            previous = number
        else:
            spans.append((start, previous))
            start = previous = number
    if start is not None:
        spans.append((start, previous))
    return spans


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


# Cover points

def read_cover_file(path):
    try:
        database = yaml.safe_load(path.read_text())
    except (OSError, yaml.YAMLError) as error:
        raise ReportError(f"{relative(path)} is not readable: {error}") from error
    if not isinstance(database, dict):
        raise ReportError(f"{relative(path)} holds no cover points")
    items = {}
    for name, item in database.items():
        if not isinstance(item, dict) or "bins:_hits" not in item:
            continue
        bins = item["bins:_hits"]
        least = item.get("at_least", 1)
        if not isinstance(bins, dict) or not bins or not isinstance(least, int):
            raise ReportError(f"{relative(path)}: cover point {name} is not understood")
        for value, hits in bins.items():
            if not isinstance(hits, int):
                raise ReportError(f"{relative(path)}: bin {value} of {name} has no hit count")
        items[name] = (least, bins)
    if not items:
        raise ReportError(f"{relative(path)} holds no cover points")
    return items


def sum_bins(paths):
    merged = {}
    for path in paths:
        items = read_cover_file(path)
        if merged and set(items) != set(merged):
            raise ReportError(f"{relative(path)} names other cover points than {relative(paths[0])}")
        for name, (least, bins) in items.items():
            known = merged.setdefault(name, (least, {value: 0 for value in bins}))
            if known[0] != least or set(known[1]) != set(bins):
                raise ReportError(f"{relative(path)}: cover point {name} has other bins than {relative(paths[0])}")
            for value, hits in bins.items():
                known[1][value] += hits
    return merged


def bins_hit(merged):
    return {(name, value) for name, (least, bins) in merged.items() for value, hits in bins.items() if hits >= least}


def cover_report(runs, out):
    """Sum the bins over the top-level runs and return the bins not hit."""
    merged = sum_bins([item.cover for item in runs])
    out("")
    out(f"Cover points of the top-level suites ({', '.join(item.label for item in runs)})")
    out(f"{'cover point':28} {'bins hit':>9}  bins missed")
    hit_total = bins_total = 0
    missed_all = []
    for name, (least, bins) in sorted(merged.items()):
        missed = [str(value) for value, hits in bins.items() if hits < least]
        hit = len(bins) - len(missed)
        hit_total += hit
        bins_total += len(bins)
        missed_all += [f"{name} {value}" for value in missed]
        out(f"{name:28} {hit:>4}/{len(bins):<4}  {', '.join(missed) if missed else '-'}")
    out(f"{'all cover points':28} {hit_total:>4}/{bins_total:<4}")
    return missed_all


# Report

LISTS = {
    "suites": "the suites that the CI run runs whole",
    "filtered": "the suites that it cuts to the tests of FILTERED",
    "tests": "those tests, as a filter for TESTS",
    "rest": "the suites that --all runs after the CI run",
    "rest-tests": "a filter for TESTS that leaves out the tests of FILTERED",
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", choices=LISTS,
                        help="print one list for the Makefile and stop: " + ", ".join(
                            f"{name} ({text})" for name, text in LISTS.items()))
    parser.add_argument("--keep-selection", action="store_true",
                        help=f"copy the filtered runs' files to OUT/{SELECTION_DIR} and stop")
    parser.add_argument("--sim-dir", type=Path, default=ROOT / "build" / "verilator", help="the runner's build folder")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage", help="report folder")
    parser.add_argument("--since", type=Path, help="stamp file that every coverage file must be newer than")
    parser.add_argument("--all", action="store_true",
                        help="count every suite and test, and check that those outside the CI run add nothing to it")
    args = parser.parse_args()

    try:
        scored, packages = shipped_files()
        plan = coverage_plan(scored)
    except ReportError as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    if args.list:
        print({
            "suites": ",".join(plan.whole),
            "filtered": ",".join(plan.filtered),
            "tests": plan.tests_pattern() if plan.filtered else "",
            "rest": ",".join(plan.left_out + list(plan.filtered)),
            "rest-tests": plan.other_tests_pattern() if plan.filtered else "",
        }[args.list])
        return 0
    if args.keep_selection:
        errors = keep_selection(plan, args.sim_dir, args.out, args.since)
        for line in errors:
            print(f"coverage: {line}", file=sys.stderr)
        return 1 if errors else 0

    args.out.mkdir(parents=True, exist_ok=True)
    report_lines = []

    def out(text=""):
        print(text)
        report_lines.append(text)

    kept, left = coverage_runs(plan, args.sim_dir, args.out, args.all)
    runs = kept + left
    errors = []
    try:
        errors += check_inputs(args, scored, plan, runs)
        if errors:
            raise ReportError("coverage data incomplete")
        errors += check_tests(plan, kept, left)
        filtered_tests = [(item, tests_run(item.folder)) for item in runs if item.suite in plan.filtered]
        log = args.out / "verilator_coverage.log"
        log.unlink(missing_ok=True)
        merged = args.out / "merged.dat"
        verilator_coverage(["--write", merged] + [item.data for item in runs], log)
        verilator_coverage(["--write-info", args.out / "merged.info", merged], log)
        annotate = args.out / "annotate"
        shutil.rmtree(annotate, ignore_errors=True)
        verilator_coverage(["--annotate", annotate, "--annotate-min", 1, "--annotate-all", merged], log)
        records = read_points(merged)
        points, other_types = merge_points(records, set(scored))
    except ReportError as error:
        for line in errors:
            print(f"coverage: {line}")
        print(f"coverage: {error}")
        return 1

    sources = {path: path.read_text().splitlines() for path in scored}
    exclusions = read_exclusions(EXCLUSIONS, set(scored), errors)
    apply_exclusions(exclusions, points, sources, errors)

    whole = [item.label for item in runs if item.suite not in plan.filtered]
    out(f"Line and branch coverage of {relative(SHIPPED)} from suites {', '.join(whole)}")
    for item, names in filtered_tests:
        side = "its other tests" if item in left else "cut to FILTERED"
        out(f"  {item.suite} ({side}), tests run: {', '.join(names)}")
    if not args.all:
        out(f"Left out of this run and run only by make test: {', '.join(plan.left_out)}, "
            f"and the other tests of {', '.join(plan.filtered)}")
    out("")
    out(f"{'module':22} {'lines':>18}   {'branches':>18}")
    total = Score()
    scores = {}
    for path in scored:
        score = score_file([point for point in points if point.path == path])
        scores[path] = score
        total.add(score)
        if not score.lines and not score.arms:
            out(f"{path.stem:22} {'no coverage points':>18}")
            continue
        out(f"{path.stem:22} {figure(score.lines_hit, score.lines):>18}   {figure(score.arms_hit, score.arms):>18}")
    out(f"{'total':22} {figure(total.lines_hit, total.lines):>18}   {figure(total.arms_hit, total.arms):>18}")
    out(f"{'target':22} {TARGET:5.1f}%{'':12}   {TARGET:5.1f}%")
    package_points, _ = merge_points(records, set(packages))
    for path in packages:
        score = score_file([point for point in package_points if point.path == path])
        if score.lines or score.arms:
            out(f"{path.stem + ' (not scored)':22} {figure(score.lines_hit, score.lines):>18}   "
                f"{figure(score.arms_hit, score.arms):>18}")

    # Code not reached, after the exclusions
    for path, score in scores.items():
        if not score.missed_lines and not score.missed_arms:
            continue
        low = [value for value in (percent(score.lines_hit, score.lines), percent(score.arms_hit, score.arms))
               if value is not None and value < TARGET]
        out("")
        out(f"{relative(path)}{f' is under {TARGET:.0f}%' if low else ''}, code not reached:")
        text = sources[path]
        arm_lines = {point.line for point in score.missed_arms}
        for first, last in ranges(set(score.missed_lines) | arm_lines):
            for number in range(first, last + 1):
                marks = sorted({point.comment for point in score.missed_arms if point.line == number})
                label = f" [{','.join(marks)}]" if marks else ""
                out(f"  {number:5}{label:12} {text[number - 1].strip()}")

    out("")
    out(f"Exclusions ({relative(EXCLUSIONS)})")
    for exclusion in exclusions:
        out(f"  {relative(exclusion.path)} {exclusion.where()}: {len(exclusion.points)} point{'s' if len(exclusion.points) != 1 else ''}, {exclusion.reason}")
    if not exclusions:
        out("  none")
    if other_types:
        kinds = ", ".join(f"{count} {kind}" for kind, count in sorted(other_types.items()))
        out(f"Points of other kinds in the scored files, not counted: {kinds}")

    try:
        missed = cover_report([item for item in runs if item.top], out)
        errors += [f"cover bin not hit: {bin_name}" for bin_name in missed]
    except ReportError as error:
        errors.append(str(error))

    if args.all:
        errors += check_left_out(kept, left, set(scored), out)

    line_percent = percent(total.lines_hit, total.lines)
    arm_percent = percent(total.arms_hit, total.arms)
    if line_percent is None or line_percent < TARGET:
        errors.append(f"line coverage {figure(total.lines_hit, total.lines).strip()} is under {TARGET:.0f}%")
    if arm_percent is None or arm_percent < TARGET:
        errors.append(f"branch coverage {figure(total.arms_hit, total.arms).strip()} is under {TARGET:.0f}%")
    out("")
    for line in errors:
        out(f"FAIL {line}")
    out("coverage: " + ("failed" if errors else "passed"))
    (args.out / "report.txt").write_text("\n".join(report_lines) + "\n")
    return 1 if errors else 0


def reached_points(path, scored):
    points, _ = merge_points(read_points(path), scored)
    return {(point.path, point.line, point.column, point.kind, point.comment) for point in points if point.count}


def check_left_out(kept, left, scored, out):
    """Line points, branch arms and cover bins that only the runs outside the CI selection reach."""
    try:
        kept_points = set().union(*(reached_points(item.data, scored) for item in kept))
        kept_bins = bins_hit(sum_bins([item.cover for item in kept if item.top]))
    except ReportError as error:
        return [str(error)]

    errors = []
    out("")
    out("Suites and tests outside the CI coverage run, and what only they reach")
    out(f"{'':40} {'line points':>11} {'branch arms':>11} {'cover bins':>10}")
    for item in left:
        try:
            extra = sorted(reached_points(item.data, scored) - kept_points, key=lambda place: place[:3])
            bins = sorted(bins_hit(sum_bins([item.cover])) - kept_bins, key=str) if item.top else []
        except ReportError as error:
            errors.append(str(error))
            continue
        arms = [place for place in extra if place[3] == "branch" or place[4] in ARM_COMMENTS]
        out(f"  {item.label:38} {len(extra) - len(arms):>11} {len(arms):>11} {len(bins) if item.top else '-':>10}")
        places = [f"{relative(path)}:{line} {kind}{f' {comment}' if comment else ''}"
                  for path, line, _, kind, comment in extra]
        for place in places[:10]:
            out(f"      {place}")
        if len(places) > 10:
            out(f"      and {len(places) - 10} more")
        for name, value in bins:
            out(f"      bin {name} {value}")
        errors += [f"{item.label}, outside the CI coverage run, reaches {place}, which that run misses"
                   for place in places]
        errors += [f"{item.label}, outside the CI coverage run, hits cover bin {name} {value}, which that run misses"
                   for name, value in bins]
    return errors


def check_inputs(args, scored, plan, runs):
    errors = []
    compiled = set().union(*(plan.compiled[item.suite] for item in runs))
    for path in scored:
        if path not in compiled:
            errors.append(f"{relative(path)} is compiled by no Verilator suite of this run")
    since = args.since.stat().st_mtime if args.since else None
    wanted = [item.data for item in runs] + [item.cover for item in runs if item.top]
    wanted += [item.folder / "results.xml" for item in runs if item.suite in plan.filtered]
    for path in wanted:
        if not path.is_file():
            errors.append(f"{relative(path)} is missing")
        elif since is not None and path.stat().st_mtime < since:
            errors.append(f"{relative(path)} is older than this run")
    return errors


if __name__ == "__main__":
    sys.exit(main())
