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

ROOT = Path(__file__).absolute().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run  # noqa: E402

SHIPPED = ROOT / "rtl" / "cbt_top.f"
EXCLUSIONS = ROOT / "dv" / "rtl_coverage" / "exclusions.txt"
TARGET = 90.0
TOP_MODULE = "cbt_top"
COVER_FILE = "coverage_top.yml"

# Long top-level suites, most of them random traffic, that the CI coverage
# run leaves out. Each still runs in make test on the simulator, where its
# checks count. In a run of every Verilator suite none of them reached a line
# point, branch arm or cover bin that the other suites missed, and --all
# fails if one ever does.
LEFT_OUT = (
    "top_random_bus",
    "top_random_frames",
    "top_random_timeout",
    "top_random",
    "top_ext_random",
    "top_erase_random",
    "top_soft_wrong_word",
    "top_soft",
)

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


def coverage_suites(scored, everything=False):
    """Suites that compile scored files, and those of them that run the shipped top."""
    suites, errors = run.discover(ROOT)
    unknown = [name for name in LEFT_OUT if name not in suites]
    if unknown:
        errors.append(f"LEFT_OUT names {', '.join(unknown)}, which are not suites")
    chosen, tops = {}, []
    for suite in suites.values():
        if suite.name in LEFT_OUT and not everything:
            continue
        if suite.pytest is not None or not suite.toplevel or suite.on_request:
            continue
        if suite.sims is not None and "verilator" not in suite.sims:
            continue
        try:
            sources, _, _ = run.collect_sources(suite)
        except run.SuiteError as error:
            errors.append(str(error))
            continue
        compiled = set(sources) & set(scored)
        if compiled:
            chosen[suite.name] = compiled
            if suite.toplevel == TOP_MODULE:
                tops.append(suite.name)
    if errors:
        raise ReportError("; ".join(errors))
    if not tops:
        raise ReportError(f"no Verilator suite runs {TOP_MODULE}, so no cover points are sampled")
    return chosen, sorted(tops)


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


def cover_report(paths, out):
    """Sum the bins over the top-level suites and return the bins not hit."""
    merged = sum_bins(paths)
    out("")
    out(f"Cover points of the top-level suites ({', '.join(path.parent.name for path in paths)})")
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

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list-suites", action="store_true", help="print the suites to run, comma-separated, and stop")
    parser.add_argument("--sim-dir", type=Path, default=ROOT / "build" / "verilator", help="the runner's build folder")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "coverage", help="report folder")
    parser.add_argument("--since", type=Path, help="stamp file that every coverage file must be newer than")
    parser.add_argument("--all", action="store_true",
                        help="every suite, LEFT_OUT too, and check that those add nothing to the rest")
    args = parser.parse_args()

    try:
        scored, packages = shipped_files()
        suites, tops = coverage_suites(scored, everything=args.all)
    except ReportError as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    if args.list_suites:
        print(",".join(sorted(suites)))
        return 0

    args.out.mkdir(parents=True, exist_ok=True)
    report_lines = []

    def out(text=""):
        print(text)
        report_lines.append(text)

    errors = []
    try:
        errors += check_inputs(args, scored, suites, tops)
        if errors:
            raise ReportError("coverage data incomplete")
        log = args.out / "verilator_coverage.log"
        log.unlink(missing_ok=True)
        data = [args.sim_dir / name / "coverage.dat" for name in sorted(suites)]
        merged = args.out / "merged.dat"
        verilator_coverage(["--write", merged] + data, log)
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

    out(f"Line and branch coverage of {relative(SHIPPED)} from suites {', '.join(sorted(suites))}")
    if not args.all:
        out(f"Left out of this run and run only by make test: {', '.join(LEFT_OUT)}")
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
        missed = cover_report([args.sim_dir / name / COVER_FILE for name in tops], out)
        errors += [f"cover bin not hit: {bin_name}" for bin_name in missed]
    except ReportError as error:
        errors.append(str(error))

    if args.all:
        errors += check_left_out(args.sim_dir, suites, tops, set(scored), out)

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


def check_left_out(sim_dir, suites, tops, scored, out):
    """Points and bins that only the suites of LEFT_OUT reach."""
    kept_points, left_points = set(), {}
    for name in sorted(suites):
        try:
            points, _ = merge_points(read_points(sim_dir / name / "coverage.dat"), scored)
        except ReportError as error:
            return [str(error)]
        reached = {(point.path, point.line, point.column, point.kind, point.comment)
                   for point in points if point.count}
        if name in LEFT_OUT:
            left_points[name] = reached
        else:
            kept_points |= reached
    kept_tops = [sim_dir / name / COVER_FILE for name in tops if name not in LEFT_OUT]
    try:
        kept_bins = bins_hit(sum_bins(kept_tops)) if kept_tops else set()
        all_bins = bins_hit(sum_bins([sim_dir / name / COVER_FILE for name in tops]))
    except ReportError as error:
        return [str(error)]

    errors = []
    out("")
    out("Suites left out of the CI coverage run, and what only they reach")
    for name in LEFT_OUT:
        extra = sorted(left_points.get(name, set()) - kept_points)
        places = [f"{relative(path)}:{line} {kind}{f' {comment}' if comment else ''}"
                  for path, line, _, kind, comment in extra]
        out(f"  {name}: {len(places)} point{'s' if len(places) != 1 else ''}{': ' if places else ''}{', '.join(places[:10])}")
        errors += [f"{name}, left out of the CI coverage run, reaches {place}, which that run misses"
                   for place in places]
    missed = sorted(all_bins - kept_bins, key=str)
    out(f"  cover bins hit only with them: {', '.join(f'{item} {value}' for item, value in missed) or 'none'}")
    errors += [f"cover bin {item} {value} is hit only with the suites left out of the CI coverage run"
               for item, value in missed]
    return errors


def check_inputs(args, scored, suites, tops):
    errors = []
    compiled = set().union(*suites.values()) if suites else set()
    for path in scored:
        if path not in compiled:
            errors.append(f"{relative(path)} is compiled by no Verilator suite")
    since = args.since.stat().st_mtime if args.since else None
    wanted = [args.sim_dir / name / "coverage.dat" for name in sorted(suites)]
    wanted += [args.sim_dir / name / COVER_FILE for name in tops]
    for path in wanted:
        if not path.is_file():
            errors.append(f"{relative(path)} is missing")
        elif since is not None and path.stat().st_mtime < since:
            errors.append(f"{relative(path)} is older than this run")
    return errors


if __name__ == "__main__":
    sys.exit(main())
