#!/usr/bin/env python3
"""Merge Verilator coverage files, annotate the sources and check the figures."""

import argparse
import fnmatch
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")
FIGURE_KINDS = ("line", "branch")


def fail(text):
    sys.exit(f"ERROR: {text}")


def relative(path):
    return path.split(str(ROOT) + "/", 1)[-1]


# Read the points of one merged file
# Instances of one module share their points, so a point is keyed by its
# place in the source and counts as hit when any instance hit it. A cover
# group bin is named by its group, cover point and bin.
def read_points(path):
    points = defaultdict(int)
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = POINT.match(line)
        if not match:
            fail(f"{path}:{number}: cannot read the coverage point '{line[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match.group("keys").split("\x01") if "\x02" in item)
        if "f" not in fields or "l" not in fields or "page" not in fields:
            fail(f"{path}:{number}: coverage point without file, line or page")
        kind = fields["page"].split("/", 1)[0].removeprefix("v_")
        name = fields.get("h", "") if kind == "covergroup" else fields.get("o", "")
        key = (kind, relative(fields["f"]), int(fields["l"]), fields.get("n", ""), name)
        points[key] += int(match.group("count"))
    if not points:
        fail(f"{path} holds no coverage points")
    return points


# Expand a design file list into its source files
def design_files(path, seen=()):
    if not path.exists():
        fail(f"design file list {relative(str(path))} is missing")
    if path in seen:
        fail(f"design file list {relative(str(path))} includes itself")
    files = []
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line or line.startswith("#") or line.startswith("+"):
            continue
        if line.startswith("-f "):
            files += design_files(ROOT / line[3:].strip(), seen + (path,))
        elif line.startswith("-"):
            fail(f"{relative(str(path))}: cannot read '{raw}'")
        else:
            files.append(line)
    return files


# Read a list of one entry a line, each with a reason at its end
# Returns (line number, fields, reason) for every entry.
def read_list(path, fields):
    entries = []
    if not path.exists():
        fail(f"{relative(str(path))} is missing")
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        parts = raw.split(None, fields)
        if len(parts) <= fields:
            fail(f"{relative(str(path))}:{number}: an entry needs {fields} fields and a reason")
        entries.append((number, parts[:fields], parts[fields]))
    return entries


# Read the waivers: a file pattern, optionally with a line or line range
def read_waivers(path):
    waivers = []
    for number, (place,), reason in read_list(path, 1):
        pattern, _, lines = place.partition(":")
        first, _, last = lines.partition("-")
        if lines and not (first.isdigit() and (not last or last.isdigit())):
            fail(f"{relative(str(path))}:{number}: cannot read the line range '{lines}'")
        first = int(first) if lines else 1
        last = int(last) if last else (first if lines else sys.maxsize)
        waivers.append({"number": number, "pattern": pattern, "first": first, "last": last, "reason": reason,
                        "points": 0})
    return waivers


def waiver_of(waivers, file, line):
    for waiver in waivers:
        if fnmatch.fnmatch(file, waiver["pattern"]) and waiver["first"] <= line <= waiver["last"]:
            return waiver
    return None


# Tell whether a source has statements that Verilator would count
# Verilator counts procedural blocks only, so a file of declarations and
# continuous assignments gives no points.
def has_logic(file):
    text = re.sub(r"//[^\n]*|/\*.*?\*/", "", (ROOT / file).read_text(), flags=re.S)
    return re.search(r"\b(always|always_ff|always_comb|always_latch|initial)\b", text) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else None


def measured(kind, figure):
    if figure is None:
        return "no bins" if kind == "point" else "not run"
    return f"{figure:.1f}%"


def cell(hit, total):
    if not total:
        return f"{'-':>17}"
    return f"{hit:>6}/{total:<6}{percent(hit, total):5.1f}%"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--out", required=True)
    parser.add_argument("--design", action="append", required=True, help="design file list")
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--shortfalls", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("data", nargs="+")
    arguments = parser.parse_args()
    if shutil.which(arguments.tool) is None:
        fail(f"{arguments.tool} is not on PATH")
    out = Path(arguments.out)
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"

    # Merge the runs and annotate the sources
    print(f"coverage: merging {len(arguments.data)} runs", flush=True)
    if subprocess.run([arguments.tool, "--write", str(merged), *arguments.data]).returncode != 0:
        fail(f"{arguments.tool} could not merge the runs into {merged}")
    annotate = subprocess.run([arguments.tool, "--annotate", str(out / "annotated"), "--annotate-min", "1",
                               str(merged)], capture_output=True, text=True)
    if annotate.returncode != 0:
        fail(f"{arguments.tool} could not annotate the sources: {annotate.stderr.strip()}")
    (out / "annotate.log").write_text(annotate.stdout + annotate.stderr)

    # Read the lists
    design = []
    for listing in arguments.design:
        design += [file for file in design_files(ROOT / listing) if file not in design]
    waivers = read_waivers(Path(arguments.waivers))
    shortfalls = {}
    for number, (unit, kind, figure), reason in read_list(Path(arguments.shortfalls), 3):
        if kind not in FIGURE_KINDS + ("point",):
            fail(f"{arguments.shortfalls}:{number}: kind '{kind}' is none of line, branch, point")
        shortfalls[(unit, kind)] = (figure, reason)
    plan = []
    for number, (name, pattern), description in read_list(Path(arguments.cover_points), 2):
        try:
            plan.append((name, re.compile(pattern), description))
        except re.error as error:
            fail(f"{arguments.cover_points}:{number}: bad pattern '{pattern}': {error}")

    # Count the design's line and branch points, less the waived ones
    points = read_points(merged)
    figures = defaultdict(lambda: {kind: [0, 0] for kind in FIGURE_KINDS})
    waived = defaultdict(int)
    cover = []
    for (kind, file, line, column, comment), count in sorted(points.items()):
        if kind in FIGURE_KINDS:
            if file not in design:
                continue
            waiver = waiver_of(waivers, file, line)
            if waiver:
                waiver["points"] += 1
                waived[file] += 1
                continue
            figures[file][kind][0] += count > 0
            figures[file][kind][1] += 1
        else:
            cover.append((f"{file}:{line} {comment}", count))

    # Check each design file against the target
    failures = []
    known = []
    lines = [f"Coverage of {len(arguments.data)} runs, points hit at least once, target {arguments.target:.0f}%", "",
             f"{'design file':52} {'line':>17} {'branch':>17} {'waived':>6}"]
    totals = {kind: [0, 0] for kind in FIGURE_KINDS}
    for file in design:
        if file not in figures and not waived[file]:
            if not has_logic(file):
                lines.append(f"{file:52} {'-':>17} {'-':>17} {0:>6}")
                continue
            lines.append(f"{file:52} {'not run':>17} {'not run':>17} {0:>6}")
            for kind in FIGURE_KINDS:
                (known if (file, kind) in shortfalls else failures).append((file, kind, None))
            continue
        row = figures[file]
        lines.append(f"{file:52} {cell(*row['line'])} {cell(*row['branch'])} {waived[file]:>6}")
        for kind in FIGURE_KINDS:
            hit, total = row[kind]
            totals[kind][0] += hit
            totals[kind][1] += total
            if total and percent(hit, total) < arguments.target:
                (known if (file, kind) in shortfalls else failures).append((file, kind, percent(hit, total)))
    lines.append(f"{'total of the files run':52} {cell(*totals['line'])} {cell(*totals['branch'])} {sum(waived.values()):>6}")
    for kind in FIGURE_KINDS:
        hit, total = totals[kind]
        if not total or percent(hit, total) < arguments.target:
            (known if ("total", kind) in shortfalls else failures).append(("total", kind, percent(hit, total)))

    # Check the cover points of the test plan
    lines += ["", f"{'cover point':32} {'bins hit':>10}  unhit bins"]
    for name, pattern, description in plan:
        bins = [(label, count) for label, count in cover if pattern.search(label)]
        unhit = [label for label, count in bins if count == 0]
        lines.append(f"{name:32} {sum(count > 0 for _, count in bins):>4}/{len(bins):<5}  "
                     + (", ".join(unhit) if unhit else "-" if bins else "no cover statement"))
        if not bins or unhit:
            figure = percent(len(bins) - len(unhit), len(bins))
            (known if (name, "point") in shortfalls else failures).append((name, "point", figure))
    others = [label for label, count in cover if count == 0 and not any(p.search(label) for _, p, _ in plan)]
    lines.append(f"{len(cover)} cover bins in the data, {len(others)} unhit outside the plan")

    # Report the waivers, the known shortfalls and the failures
    lines += ["", "waivers"]
    for waiver in waivers:
        place = waiver["pattern"] + (f":{waiver['first']}-{waiver['last']}" if waiver["last"] != sys.maxsize else "")
        lines.append(f"  {place}: {waiver['points']} point{'' if waiver['points'] == 1 else 's'}, {waiver['reason']}")
    stale = [key for key in shortfalls if key not in {(unit, kind) for unit, kind, _ in known}]
    lines += ["", "known shortfalls"]
    for unit, kind, figure in known:
        listed, reason = shortfalls[(unit, kind)]
        lines.append(f"  known shortfall: {unit} {kind} {measured(kind, figure)} (listed {listed}, {reason})")
    for unit, kind in stale:
        lines.append(f"  known shortfall now meets the target: {unit} {kind} ({shortfalls[(unit, kind)][1]})")
    lines += ["", "failures"]
    for unit, kind, figure in failures:
        lines.append(f"  FAIL {unit} {kind} {measured(kind, figure)}")
    lines.append(f"coverage: {len(failures)} below the target or unhit, {len(known)} known shortfalls")
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"coverage: summary {out / 'summary.txt'}, annotated sources {out / 'annotated'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
