#!/usr/bin/env python3
"""Figures of one layout run from the flow's reports, and its pass or fail."""

import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"no {key} in {path}")
    return data[key]


STAGES = (("1_", "synthesis"), ("2_", "floorplan"), ("3_", "placement"), ("4_", "clock tree"),
          ("5_1_", "global route"), ("5_2_", "detailed route"), ("5_3_", "fill"), ("6_1_", "fill"),
          ("6_", "final report"))


def stage_times(logs):
    minutes = {}
    for log in sorted(logs.glob("[1-6]_*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", log.read_text())
        if not match:
            raise ReportError(f"{log}: no elapsed time line")
        seconds = 3600 * int(match[1] or 0) + 60 * int(match[2]) + float(match[3])
        stage = next((name for prefix, name in STAGES if log.name.startswith(prefix)), None)
        if stage is None:
            raise ReportError(f"{log}: step of no known stage")
        minutes[stage] = minutes.get(stage, 0) + seconds / 60
    unfinished = [log.name[:-len(".tmp.log")] for log in sorted(logs.glob("[1-6]_*.tmp.log"))
                  if not log.with_name(log.name[:-len(".tmp.log")] + ".log").is_file()]
    return minutes, unfinished


def parse_corners(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slack = {}
    skew = {}
    gates = None
    unrouted = None
    enables = {}
    latency = {}
    section = None
    check = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := re.fullmatch(r"KT slack (\w+) (setup|hold) worst (\S+) total (\S+)", line):
            slack[match[1], match[2]] = (float(match[3]), float(match[4]))
        elif match := re.fullmatch(r"KT skew (\w+) (setup|hold)", line):
            section = ("skew", match[1], match[2])
        elif match := re.fullmatch(r"KT clock gates (\d+)", line):
            gates = int(match[1])
            section = None
        elif match := re.fullmatch(r"KT gate enables (\w+)", line):
            section = ("enables", match[1])
        elif match := re.fullmatch(r"KT unrouted nets (\d+)", line):
            unrouted = int(match[1])
            section = None
        elif match := re.fullmatch(r"KT gated clock latency (\w+) (\d+) ports min (\S+) max (\S+)", line):
            latency[match[1]] = (int(match[2]), float(match[3]), float(match[4]))
            section = None
        elif line.startswith("KT "):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        elif section and section[0] == "skew":
            if match := re.fullmatch(r"\s*(-?[\d.]+) (setup|hold) skew", line):
                skew[section[1], section[2]] = float(match[1])
        elif section and section[0] == "enables":
            if match := re.search(r"library (setup|hold) time", line):
                check = match[1]
            elif match := re.fullmatch(r"\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line):
                enables[section[1], check] = float(match[1])
    if gates is None or unrouted is None:
        raise ReportError(f"{path}: clock gate or unrouted net line missing")
    return slack, skew, gates, enables, latency, unrouted


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: pnr_report.py <unit> <run folder>")
    unit, run = sys.argv[1], Path(sys.argv[2])
    logs = run / "logs/asap7" / unit / "base"
    reports = run / "reports/asap7" / unit / "base"
    failures = []
    try:
        minutes, unfinished = stage_times(logs)
        if not minutes:
            raise ReportError(f"no step logs in {logs}")
    except (ReportError, OSError) as error:
        print(f"PNR {unit} report error: {error}")
        sys.exit(1)
    times = ", ".join(f"{name} {value:.1f}" for name, value in minutes.items())
    print(f"PNR {unit} minutes per stage: {times}, total {sum(minutes.values()):.1f}")
    if unfinished:
        print(f"PNR {unit} step not ended: {', '.join(unfinished)}")

    try:
        finish = read_json(logs / "6_report.json")
        cells = metric(finish, "finish__design__instance__count__stdcell", logs / "6_report.json")
        area = metric(finish, "finish__design__instance__area__stdcell", logs / "6_report.json")
        utilization = metric(finish, "finish__design__instance__utilization", logs / "6_report.json")

        route = read_json(logs / "5_2_route.json")
        drc = metric(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")
        drc_file = reports / "5_route_drc.rpt"
        if not drc_file.is_file():
            raise ReportError(f"missing report {drc_file}")
        listed = sum(1 for line in drc_file.read_text().splitlines()
                     if line.startswith("violation type"))
        if listed != drc:
            raise ReportError(f"{drc_file} lists {listed} violations, the router counted {drc}")

        slack, skew, gates, enables, latency, unrouted = parse_corners(reports / "6_kt_corners.rpt")
    except (ReportError, json.JSONDecodeError, OSError) as error:
        print(f"PNR {unit} report error: {error}")
        sys.exit(1)

    print(f"PNR {unit} cells {cells} area {area:.1f} um2 utilization {100 * utilization:.1f}%"
          f" unrouted nets {unrouted} router DRC violations {drc}")
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if drc:
        failures.append(f"{drc} router DRC violations")

    for corner in ("WC", "BC"):
        figures = []
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                print(f"PNR {unit} report error: no {check} slack at {corner}")
                sys.exit(1)
            worst, total = slack[corner, check]
            figures.append(f"{check} WNS {worst:+.1f} TNS {total:.1f}")
            if worst < 0:
                failures.append(f"{check} slack {worst:.1f} ps at {corner}")
        for check in ("setup", "hold"):
            if (corner, check) not in skew:
                print(f"PNR {unit} report error: no {check} skew at {corner}")
                sys.exit(1)
            figures.append(f"{check} skew {skew[corner, check]:.1f}")
        print(f"PNR {unit} {corner} " + ", ".join(figures) + " ps")

    # The enables of the clock-gating cells must show up as clock-gating checks
    if gates:
        for corner in ("WC", "BC"):
            if (corner, "setup") not in enables or (corner, "hold") not in enables:
                print(f"PNR {unit} report error: no clock-gating check paths at {corner}")
                sys.exit(1)
            print(f"PNR {unit} {corner} {gates} clock gates, enable checks setup "
                  f"{enables[corner, 'setup']:+.1f}, hold {enables[corner, 'hold']:+.1f} ps")

    for corner, (ports, low, high) in sorted(latency.items()):
        print(f"PNR {unit} {corner} gated clock latency at {ports} ports {low:.1f} to {high:.1f} ps"
              f" (spread {high - low:.1f})")

    if failures:
        print(f"PNR {unit} FAILED: " + ", ".join(failures))
        sys.exit(1)
    print(f"PNR {unit} passed")


if __name__ == "__main__":
    main()
