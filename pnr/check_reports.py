#!/usr/bin/env python3
"""Layout report check."""

import json
import re
import sys
from pathlib import Path

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?)"
CORNER_LINE = re.compile(
    rf"corner (\w+) setup_ws {NUMBER} setup_tns {NUMBER} hold_ws {NUMBER} hold_tns {NUMBER}$")
NETS_LINE = re.compile(r"nets routed ([0-9]+) needed ([0-9]+)$")
AREA_LINE = re.compile(rf"area cells {NUMBER} macros {NUMBER} macro_count ([0-9]+)$")
FINISH_SECTIONS = {
    "report_tns": re.compile(rf"tns max {NUMBER}$"),
    "report_wns": re.compile(rf"wns max {NUMBER}$"),
    "report_worst_slack": re.compile(rf"worst slack max {NUMBER}$"),
}
SIGNOFF_CORNERS = ("WC", "BC")
DRC_KEY = "detailedroute__route__drc_errors"


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"report {path} is missing or empty")
    return path.read_text().splitlines()


# Read the corner summary
def read_summary(path):
    corners = {}
    nets = None
    area = None
    for number, line in enumerate(read_lines(path), 1):
        line = line.strip()
        if not line:
            continue
        if match := CORNER_LINE.match(line):
            name = match.group(1)
            corners[name] = [float(value) for value in match.groups()[1:]]
        elif match := NETS_LINE.match(line):
            nets = (int(match.group(1)), int(match.group(2)))
        elif match := AREA_LINE.match(line):
            area = (float(match.group(1)), float(match.group(2)), int(match.group(3)))
        else:
            raise ReportError(f"{path}:{number}: line not understood: {line}")
    for corner in SIGNOFF_CORNERS:
        if corner not in corners:
            raise ReportError(f"{path}: no line for corner {corner}")
    if nets is None:
        raise ReportError(f"{path}: no routed net count")
    if area is None:
        raise ReportError(f"{path}: no area")
    return corners, nets, area


# Read the flow's final timing sections
# Every line between a section's rule and the next banner must be its value.
def read_finish(path):
    values = {}
    lines = read_lines(path)
    for index, line in enumerate(lines):
        heading = re.match(r"finish (report_\w+)$", line.strip())
        if not heading or heading.group(1) not in FINISH_SECTIONS:
            continue
        section = heading.group(1)
        body = []
        for text in lines[index + 2:]:
            if text.startswith("====="):
                break
            if text.strip():
                body.append(text.strip())
        if len(body) != 1 or not (match := FINISH_SECTIONS[section].match(body[0])):
            raise ReportError(f"{path}: section {section} not understood: {body}")
        values[section] = float(match.group(1))
    for section in FINISH_SECTIONS:
        if section not in values:
            raise ReportError(f"{path}: section {section} is missing")
    return values


# Read the router's violation count
def read_drc(path):
    if not path.is_file():
        raise ReportError(f"metrics {path} are missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"metrics {path} are not understood: {error}") from error
    if DRC_KEY not in metrics:
        raise ReportError(f"metrics {path} have no {DRC_KEY}")
    return int(metrics[DRC_KEY])


def main():
    if len(sys.argv) != 3:
        print("usage: check_reports.py WORK_FOLDER TOP", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    top = sys.argv[2]
    reports = work / "reports" / "asap7" / top / "base"
    logs = work / "logs" / "asap7" / top / "base"

    try:
        corners, (routed, needed), (cell_area, macro_area, macros) = read_summary(
            reports / "6_corners.rpt")
        finish = read_finish(reports / "6_finish.rpt")
        violations = read_drc(logs / "5_2_route.json")
    except ReportError as error:
        print(f"ERROR: pnr check: {error}", file=sys.stderr)
        return 1

    # Print the results
    print(f"pnr check {top}")
    print(f"  area: cells {cell_area:.1f} um2, {macros} macros {macro_area:.1f} um2")
    print(f"  nets routed: {routed} of {needed}")
    print(f"  router violations: {violations}")
    print("  corner  setup_ws  setup_tns  hold_ws  hold_tns  (ps)")
    for name, (setup_ws, setup_tns, hold_ws, hold_tns) in sorted(corners.items()):
        print(f"  {name:6}  {setup_ws:8.1f}  {setup_tns:9.1f}  {hold_ws:7.1f}  {hold_tns:8.1f}")
    print(f"  flow summary: wns {finish['report_wns']:.1f}, tns {finish['report_tns']:.1f}, "
          f"worst slack {finish['report_worst_slack']:.1f}")

    # Judge the targets
    failures = []
    if routed != needed:
        failures.append(f"{needed - routed} nets are not routed")
    if violations != 0:
        failures.append(f"{violations} router violations")
    for corner in SIGNOFF_CORNERS:
        setup_ws, _, hold_ws, _ = corners[corner]
        if setup_ws < 0:
            failures.append(f"setup slack at {corner} is {setup_ws:.1f} ps")
        if hold_ws < 0:
            failures.append(f"hold slack at {corner} is {hold_ws:.1f} ps")
    for failure in failures:
        print(f"ERROR: pnr check: {failure}", file=sys.stderr)
    if not failures:
        print("pnr check: passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
