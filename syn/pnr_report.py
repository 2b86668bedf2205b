#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
TIMING = re.compile(rf"timing (\w+) (\w+) worst {NUMBER} total {NUMBER} failing ([0-9]+)$")
AREA = re.compile(rf"area die {NUMBER} core {NUMBER} cells {NUMBER} utilization {NUMBER}$")
COUNT = re.compile(r"count cells ([0-9]+) macros ([0-9]+) physical ([0-9]+)$")
ANTENNA = re.compile(r"\[INFO ANT-000[12]\] Found ([0-9]+) (net|pin) violations\.$")
SLACK = re.compile(rf"\s*{NUMBER}\s+slack \((MET|VIOLATED)\)$")
POWER = re.compile(r"power (\w+) (connected|cut off)$")
CROSSING = re.compile(
    rf"crossing (\w+) (line host|host line) (?:worst {NUMBER} )?paths ([0-9]+)$")
DIRECTIONS = (("line", "host"), ("host", "line"))
DRC_COUNT = re.compile(r"\[INFO DRT-0199\] +Number of violations = ([0-9]+)\.$")


class ReportError(Exception):
    pass


class Unfinished(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def read_corners(path):
    timing = {}
    area = None
    count = None
    power = {}
    crossings = {}
    one_clock = False
    for line in read_lines(path):
        if match := TIMING.match(line):
            corner, check = match.group(1), match.group(2)
            timing[corner, check] = (float(match.group(3)), float(match.group(4)),
                                     int(match.group(5)))
        elif match := AREA.match(line):
            area = tuple(float(value) for value in match.groups())
        elif match := COUNT.match(line):
            count = tuple(int(value) for value in match.groups())
        elif match := POWER.match(line):
            power[match.group(1)] = match.group(2) == "connected"
        elif match := CROSSING.match(line):
            corner, direction, worst, paths = match.groups()
            if (worst is None) != (paths == "0"):
                raise ReportError(f"{path}: cannot parse '{line}'")
            # A crossing that the constraints cut or leave open has no bounded path.
            if worst is None:
                raise ReportError(f"{path}: no bounded {direction.replace(' ', ' to ')} "
                                  f"crossing path at corner {corner}")
            crossings[(corner, *direction.split())] = (float(worst), int(paths))
        elif line == "crossing none":
            one_clock = True
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in timing:
                raise ReportError(f"{path}: no {check} timing at corner {corner}")
    if area is None or count is None:
        raise ReportError(f"{path}: no area or count section")
    if set(power) != {"VDD", "VSS"}:
        raise ReportError(f"{path}: no power grid check of VDD and VSS")
    # A unit on two clocks has both directions at every corner, a unit on one clock none.
    if not one_clock and not crossings:
        raise ReportError(f"{path}: no clock crossing section")
    if one_clock and crossings:
        raise ReportError(f"{path}: crossing paths of a unit on one clock")
    for corner in CORNERS:
        for source, target in DIRECTIONS if crossings else ():
            if (corner, source, target) not in crossings:
                raise ReportError(f"{path}: no {source} to {target} crossing at corner {corner}")
    return timing, area, count, all(power.values()), crossings


def read_route_log(path):
    # The last count of each kind is that of the finished route.
    drc = None
    antennas = {}
    for line in read_lines(path):
        if match := DRC_COUNT.search(line):
            drc = int(match.group(1))
        elif match := ANTENNA.search(line):
            antennas[match.group(2)] = int(match.group(1))
    if drc is None or set(antennas) != {"net", "pin"}:
        raise ReportError(f"{path}: no violation count of the router or the antenna check")
    return drc, antennas["net"] + antennas["pin"]


def read_drc(path):
    # The router lists the violations of its last iteration here, none where it left none.
    violations = 0
    for line in read_lines(path):
        if line.startswith("violation type:"):
            violations += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}: cannot parse '{line}'")
    return violations


def read_worst_path(path):
    # The report holds the worst path of each path group, and the least slack among them is taken.
    worst = None
    start = end = None
    for line in read_lines(path):
        if line.startswith("Startpoint:"):
            start = line.split(":", 1)[1].strip()
        elif line.startswith("Endpoint:"):
            end = line.split(":", 1)[1].strip()
        elif match := SLACK.match(line):
            if start is None or end is None:
                raise ReportError(f"{path}: slack without its path")
            slack = float(match.group(1))
            if worst is None or slack < worst[0]:
                worst = (slack, start, end)
            start = end = None
    if worst is None:
        raise ReportError(f"{path}: no path")
    return worst[1], worst[2]


def unfinished_stage(logs):
    # A stage that is running or was stopped keeps its log under a temporary name, and a final
    # report older than the floorplan belongs to an earlier run.
    names = sorted(path.name.removesuffix(".log") for path in logs.glob("*.log"))
    if not names:
        return "not laid out"
    running = [name.removesuffix(".tmp") for name in names if name.endswith(".tmp")]
    if running:
        return f"not finished, stopped in {running[-1]}"
    final = logs / "6_report.log"
    floorplan = logs / "2_1_floorplan.log"
    if not final.is_file() or final.stat().st_mtime < floorplan.stat().st_mtime:
        return f"not finished, last stage {names[-1]}"
    return None


def design_of(root, run):
    # A run laid out with parameters has its own folder, named by PNR_RUN, around the design's.
    designs = sorted(path.name for path in (root / run / "logs" / "asap7").glob("*") if path.is_dir())
    if run in designs or not designs:
        return run
    if len(designs) > 1:
        raise ReportError(f"{run}: more than one design laid out: {' '.join(designs)}")
    return designs[0]


def read_unit(root, unit):
    design = design_of(root, unit)
    reports = root / unit / "reports" / "asap7" / design / "base"
    logs = root / unit / "logs" / "asap7" / design / "base"
    stage = unfinished_stage(logs)
    if stage:
        raise Unfinished(stage)
    timing, area, count, powered, crossings = read_corners(reports / "6_corners.rpt")
    drc, antennas = read_route_log(logs / "5_2_route.log")
    listed = read_drc(reports / "5_route_drc.rpt")
    if (listed == 0) != (drc == 0):
        raise ReportError(f"{unit}: the router counts {drc} violations and lists {listed}")
    read_lines(reports / "drt_antennas.log")
    worst = read_worst_path(reports / "6_worst_setup_WC.rpt")
    met = drc == 0 and antennas == 0 and powered and all(
        slack >= 0 for slack, _, _ in timing.values()) and all(
        slack >= 0 for slack, _ in crossings.values())
    return timing, area, count, drc, antennas, powered, worst, crossings, met


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py PNR_ROOT UNIT...")
    root = Path(sys.argv[1])
    header = ["unit"]
    for corner in CORNERS:
        for check in CHECKS:
            header.append(f"{corner} {check} WNS / TNS (ps)")
    header += ["core (um2)", "utilization", "cells", "macros", "DRC", "antenna", "power grid",
               "targets"]
    rows = []
    paths = []
    crossing_rows = []
    failed = False
    missed = False
    for unit in sys.argv[2:]:
        try:
            timing, area, count, drc, antennas, powered, worst, crossings, met = read_unit(
                root, unit)
        except ReportError as error:
            print(f"FAIL pnr-report {unit}: {error}", file=sys.stderr)
            failed = True
            continue
        except Unfinished as stage:
            rows.append([unit] + [""] * (len(header) - 2) + [f"missed ({stage})"])
            missed = True
            continue
        row = [unit]
        for corner in CORNERS:
            for check in CHECKS:
                slack, total, _ = timing[corner, check]
                row.append(f"{slack:+.1f} / {total:.1f}")
        row += [f"{area[1]:,.0f}", f"{area[3]:.1f} %", f"{count[0]:,}", str(count[1]), str(drc),
                str(antennas), "connected" if powered else "cut off",
                "met" if met else "missed"]
        rows.append(row)
        paths.append([unit, f"{timing['WC', 'setup'][0]:+.1f}", worst[0], worst[1]])
        if crossings:
            row = [unit]
            for corner in CORNERS:
                for source, target in DIRECTIONS:
                    slack, count_paths = crossings[corner, source, target]
                    row.append(f"{slack:+.1f} ({count_paths:,})")
            crossing_rows.append(row)
        missed |= not met
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    for row in rows:
        print("| " + " | ".join(row) + " |")
    print()
    print("| unit | WC setup slack (ps) | worst path from | to |")
    print("|---|---|---|---|")
    for row in paths:
        print("| " + " | ".join(row) + " |")
    if crossing_rows:
        header = ["unit"] + [f"{corner} {source} to {target} slack (ps, endpoints)"
                             for corner in CORNERS for source, target in DIRECTIONS]
        print()
        print("| " + " | ".join(header) + " |")
        print("|" + "---|" * len(header))
        for row in crossing_rows:
            print("| " + " | ".join(row) + " |")
    # a report that cannot be read fails before a missed target
    if failed:
        sys.exit(1)
    if missed:
        sys.exit(2)


if __name__ == "__main__":
    main()
