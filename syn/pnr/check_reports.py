#!/usr/bin/env python3
"""Judge one routed unit from the flow's reports and write its figures."""

import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"
SLACK_LINE = re.compile(rf"^\s+({NUMBER})\s+slack \((MET|VIOLATED)\)$")
PATH_ROW = re.compile(rf"^(\s+{NUMBER})+(\s+[\^v])?(\s+\S.*)?$")
PATH_HEADER = re.compile(
    r"^(Startpoint|Endpoint|Path Group|Path Type|Corner|Scene): \S.*$"
)
TABLE_HEADER = re.compile(r"^(Fanout\s+)?(Cap\s+)?(Slew\s+)?Delay\s+Time\s+Description$")
# A long start or end name puts its kind on a line of its own
NAME_KIND = re.compile(r"^\s+\([a-z][a-z -]+ (clocked by|against) [^)]*\)$")
ENDS_HEADER = re.compile(r"^(Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack)$")
ENDS_GROUP = re.compile(r"^\S+ group \S+$")
ENDS_ROW = re.compile(
    rf"^(\S+)( \(\S+\))?\s+({NUMBER})\s+({NUMBER})\s+({NUMBER}) \((MET|VIOLATED)\)$"
)


# Setup and hold at the slow (WC) and the fast (BC) corner
CHECKS = [(check, corner) for corner in ("WC", "BC") for check in ("setup", "hold")]
GROUPS = ("clk", "asynchronous")
ASYNCHRONOUS_CHECK = {"setup": "recovery", "hold": "removal"}


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def worst_paths(path, corner):
    """Worst slack of each path group in a full report at one corner."""
    slacks = {}
    group = None
    corner_named = False
    for number, line in enumerate(read(path), 1):
        stripped = line.strip()
        header = PATH_HEADER.match(line)
        slack = SLACK_LINE.match(line)
        if header:
            if header.group(1) == "Path Group":
                group = line.split(":", 1)[1].strip()
            elif header.group(1) in ("Corner", "Scene"):
                if line.split(":", 1)[1].strip() != corner:
                    raise ReportError(f"{path}:{number}: not at corner {corner}")
                corner_named = True
        elif slack:
            if group is None:
                raise ReportError(f"{path}:{number}: slack without a path group")
            if not corner_named:
                raise ReportError(f"{path}:{number}: slack of a path that names no corner")
            if group in slacks:
                raise ReportError(f"{path}:{number}: second path in group {group}")
            slacks[group] = float(slack.group(1))
            group = None
            corner_named = False
        elif (
            not stripped
            or set(stripped) == {"-"}
            or TABLE_HEADER.match(stripped)
            or PATH_ROW.match(line)
            or NAME_KIND.match(line)
        ):
            continue
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    if not slacks:
        raise ReportError(f"{path}: no path")
    return slacks


def negative_ends(path):
    """Endpoints below zero from a report of end format; their slack sum."""
    total = 0.0
    count = 0
    answered = False
    for number, line in enumerate(read(path), 1):
        stripped = line.strip()
        row = ENDS_ROW.match(stripped)
        answered = answered or bool(row) or stripped == "No paths found."
        if row:
            slack = float(row.group(5))
            if slack < 0:
                total += slack
                count += 1
        elif (
            not stripped
            or set(stripped) == {"-"}
            or ENDS_HEADER.match(stripped)
            or ENDS_GROUP.match(stripped)
            or stripped == "No paths found."
        ):
            continue
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    if not answered:
        raise ReportError(f"{path}: neither endpoints nor 'No paths found.'")
    return count, total


def signoff(path):
    """Nets, cells and area written by route_report.tcl."""
    figures = {}
    open_nets = []
    for number, line in enumerate(read(path), 1):
        words = line.split()
        if len(words) == 2 and words[0] == "open_net":
            open_nets.append(words[1])
        elif len(words) == 2 and words[0] in ("nets_routed", "nets_open", "cells", "area_um2"):
            figures[words[0]] = float(words[1])
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for key in ("nets_routed", "nets_open", "cells", "area_um2"):
        if key not in figures:
            raise ReportError(f"{path}: no {key}")
    if figures["nets_open"] != len(open_nets):
        raise ReportError(f"{path}: {len(open_nets)} open nets named, {figures['nets_open']:.0f} counted")
    return figures


def route_violations(report, log):
    """Violations in the final DRC report, checked against the router's last count."""
    in_report = sum(1 for line in read(report) if line.startswith("violation type:"))
    counts = [
        int(match.group(1))
        for line in read(log)
        if (match := re.search(r"Number of violations = (\d+)\.", line))
    ]
    if not counts:
        raise ReportError(f"{log}: no count of violations")
    if counts[-1] != in_report:
        raise ReportError(f"{report}: {in_report} violations, the router counted {counts[-1]}")
    return in_report


def antennas(report, log):
    """Antenna violations of the check after the route.

    The report lists violating nets only, so any line in it fails. The counts
    of the last check in the router's log must be there and be zero.
    """
    for number, line in enumerate(read(report), 1):
        if line.strip():
            raise ReportError(f"{report}:{number}: antenna violation or unparsed line: {line}")
    counts = {}
    for line in read(log):
        match = re.search(r"\[INFO ANT-000[12]\] Found (\d+) (net|pin) violations\.", line)
        if match:
            counts[match.group(2)] = int(match.group(1))
    for kind in ("net", "pin"):
        if kind not in counts:
            raise ReportError(f"{log}: no count of antenna {kind} violations")
    return counts["net"] + counts["pin"]


def antenna_rules(tech_lef):
    """Whether the technology LEF gives any antenna rule for the check to apply."""
    return any("ANTENNA" in line.upper() for line in read(tech_lef))


EMPTY_CELL = re.compile(r"^\[WARNING\] LEF Cell '(\S+)' ignored\. Matches GDS_ALLOW_EMPTY\.$")


def gds_merge(log, gds):
    """Cells left empty by the GDS merge, which must be SRAM macros alone."""
    if not gds.is_file() or gds.stat().st_size == 0:
        raise ReportError(f"{gds}: missing or empty")
    empty = []
    orphans_checked = False
    for number, line in enumerate(read(log), 1):
        match = EMPTY_CELL.match(line)
        if line.startswith("[ERROR]"):
            raise ReportError(f"{log}:{number}: {line}")
        elif match:
            if not match.group(1).startswith(("fakeram", "fakeregfile")):
                raise ReportError(f"{log}:{number}: {match.group(1)} has no GDS")
            empty.append(match.group(1))
        elif line == "[INFO] No orphan cells in the final layout":
            orphans_checked = True
    if not orphans_checked:
        raise ReportError(f"{log}: no orphan cell check")
    return empty


LATENCY_LINE = re.compile(rf"^\s+({NUMBER})\s+({NUMBER}) latency$")


def clock_latency(path):
    """Earliest and latest clock arrival at a register, rising edges."""
    for line in read(path):
        match = LATENCY_LINE.match(line)
        if match:
            return float(match.group(1)), float(match.group(2))
    raise ReportError(f"{path}: no clock latency")


def synthesis(path):
    figures = {}
    for line in read(path):
        words = line.split()
        if len(words) == 2 and words[0] in ("cells", "area_um2", "wns_ps"):
            figures[words[0]] = float(words[1])
    for key in ("cells", "area_um2", "wns_ps"):
        if key not in figures:
            raise ReportError(f"{path}: no {key}")
    return figures


def main():
    if len(sys.argv) != 3:
        print("usage: check_reports.py UNIT_DIR UNIT", file=sys.stderr)
        return 2
    unit_dir = Path(sys.argv[1])
    unit = sys.argv[2]
    reports = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    logs = unit_dir / "flow" / "logs" / "asap7" / unit / "base"
    results = unit_dir / "flow" / "results" / "asap7" / unit / "base"

    try:
        synth = synthesis(unit_dir / "synth" / "summary.txt")
        nets = signoff(reports / "5_route_signoff.rpt")
        spef = results / "5_route.spef"
        if not spef.is_file() or spef.stat().st_size == 0:
            raise ReportError(f"{spef}: missing or empty, so the timing saw no extracted wires")
        violations = route_violations(reports / "5_route_drc.rpt", logs / "5_2_route.log")
        timing = {}
        for check, corner in CHECKS:
            prefix = f"5_route_{check}_{corner.lower()}"
            worst = worst_paths(reports / f"{prefix}.rpt", corner)
            count, tns = negative_ends(reports / f"{prefix}_ends.rpt")
            timing[check, corner] = (worst, count, tns)
        antenna_violations = antennas(reports / "drt_antennas.log", logs / "5_2_route.log")
        rules = antenna_rules(unit_dir / "flow" / "objects" / "asap7" / unit / "base" / "klayout_tech.lef")
        empty_cells = gds_merge(logs / "6_1_merge.log", results / "6_final.gds")
        latency_bc = clock_latency(reports / "5_route_latency_bc.rpt")
        latency_wc = clock_latency(reports / "5_route_latency_wc.rpt")
        times = read(unit_dir / "flow_time.txt")
        if len(times) != 1 or not re.fullmatch(r"flow_seconds \d+", times[0]):
            raise ReportError(f"{unit_dir / 'flow_time.txt'}: unparsed")
        seconds = int(times[0].split()[1])
    except ReportError as error:
        print(f"check_reports: {error}", file=sys.stderr)
        return 1

    # Recovery and removal must be timed at both corners as well as the data
    # paths, or a cut in the constraints has crept back.
    failures = []
    for (check, corner), (worst, count, tns) in timing.items():
        for group in GROUPS:
            if group not in worst:
                failures.append(f"{check} at {corner}: no path in group {group}")

    if nets["nets_open"]:
        failures.append(f"{nets['nets_open']:.0f} nets not routed")
    if violations:
        failures.append(f"{violations} router DRC violations")
    if antenna_violations:
        failures.append(f"{antenna_violations} antenna violations")
    for (check, corner), (worst, count, tns) in timing.items():
        wns = min(worst.values())
        if wns < 0 or count:
            failures.append(f"{check} at {corner}: WNS {wns:.1f} ps over {count} endpoints")
        if (wns < 0) != (count > 0):
            failures.append(f"{check} at {corner}: the worst path and the list of endpoints disagree")

    lines = [
        f"unit {unit}",
        f"synth_cells {synth['cells']:.0f}",
        f"synth_area_um2 {synth['area_um2']:.1f}",
        f"cells {nets['cells']:.0f}",
        f"area_um2 {nets['area_um2']:.1f}",
    ]
    for (check, corner), (worst, count, tns) in timing.items():
        suffix = f"{corner.lower()}_ps"
        asynchronous = ASYNCHRONOUS_CHECK[check]
        lines += [
            f"{check}_wns_{suffix} {min(worst.values()):.1f}",
            f"{check}_tns_{suffix} {tns:.1f}",
            f"{check}_failing_ends_{corner.lower()} {count}",
            f"{asynchronous}_wns_{suffix} {worst['asynchronous']:.1f}"
            if "asynchronous" in worst
            else f"{asynchronous}_wns_{suffix} none",
        ]
    lines += [
        f"drc_violations {violations}",
        f"antenna_violations {antenna_violations}",
        f"antenna_rules {'yes' if rules else 'none'}",
        f"gds_empty_cells {' '.join(sorted(set(empty_cells))) or 'none'}",
        f"clock_latency_bc_ps {latency_bc[0]:.1f} {latency_bc[1]:.1f}",
        f"clock_latency_wc_ps {latency_wc[0]:.1f} {latency_wc[1]:.1f}",
        f"nets_routed {nets['nets_routed']:.0f}",
        f"nets_open {nets['nets_open']:.0f}",
        f"flow_seconds {seconds}",
        "verdict " + ("pass" if not failures else "fail"),
    ]
    (unit_dir / "pnr_summary.txt").write_text("\n".join(lines + failures) + "\n")
    print("\n".join(lines))
    for failure in failures:
        print(f"check_reports: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
