#!/usr/bin/env python3
"""Merge Verilator coverage files, annotate the sources and write a summary."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")


def fail(text):
    sys.exit(f"ERROR: {text}")


# Read the points of one merged file: (kind, file, line) -> hit count
def read_points(path):
    points = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = POINT.match(line)
        if not match:
            fail(f"{path}:{number}: cannot read the coverage point '{line[:80]}'")
        fields = dict(item.split("\x02", 1) for item in match.group("keys").split("\x01") if "\x02" in item)
        kind = fields.get("page", "unknown").split("/", 1)[0].removeprefix("v_")
        key = (kind, fields.get("f", "?"), fields.get("l", "0"), fields.get("n", ""), fields.get("o", ""),
               fields.get("h", ""))
        points[key] = points.get(key, 0) + int(match.group("count"))
    if not points:
        fail(f"{path} holds no coverage points")
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--out", required=True)
    parser.add_argument("data", nargs="+")
    arguments = parser.parse_args()
    if shutil.which(arguments.tool) is None:
        fail(f"{arguments.tool} is not on PATH")
    out = Path(arguments.out)
    merged = out / "merged.dat"

    # Merge the runs and annotate the sources
    print(f"coverage: merging {len(arguments.data)} runs", flush=True)
    subprocess.run([arguments.tool, "--write", str(merged), *arguments.data], check=True)
    annotate = subprocess.run([arguments.tool, "--annotate", str(out / "annotated"), "--annotate-min", "1",
                               str(merged)], check=True, capture_output=True, text=True)
    (out / "annotate.log").write_text(annotate.stdout + annotate.stderr)

    # Count hit and total points by kind and by design file
    points = read_points(merged)
    by_kind = defaultdict(lambda: [0, 0])
    by_file = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    for (kind, file, *_), count in points.items():
        relative = file.split(str(ROOT) + "/", 1)[-1]
        for table in (by_kind[kind], by_file[relative][kind]):
            table[0] += count > 0
            table[1] += 1
    kinds = sorted(by_kind)
    lines = [f"Coverage of {len(arguments.data)} runs, points hit at least once", "",
             f"{'kind':10} {'hit':>8} {'points':>8} {'percent':>8}"]
    for kind in kinds:
        hit, total = by_kind[kind]
        lines.append(f"{kind:10} {hit:8} {total:8} {100.0 * hit / total:7.1f}%")
    lines += ["", f"{'file':56} " + " ".join(f"{kind:>16}" for kind in kinds)]
    for file in sorted(by_file):
        cells = []
        for kind in kinds:
            hit, total = by_file[file].get(kind, [0, 0])
            cells.append(f"{hit:>6}/{total:<6}" + (f"{100.0 * hit / total:3.0f}%" if total else "   -"))
        lines.append(f"{file:56} " + " ".join(cells))
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines[:3 + len(kinds)]))
    print(f"coverage: summary {out / 'summary.txt'}, annotated sources {out / 'annotated'}")


if __name__ == "__main__":
    main()
