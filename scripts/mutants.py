#!/usr/bin/env python3
"""One-line RTL mutants: draw rows into the table, prune rows, run them."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import secrets
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
ENABLED = ROOT / "dv/mutants/enabled_units.txt"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
WORK = ROOT / "build/mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "seed"]
MAX_WAIVERS = 2

# Tests that should kill a mutant of each unit, separated by spaces
# A file belongs to the longest unit name that starts its own name.
UNIT_TESTS = {
    "lnc_crc16": "common_crc16",
    "lnc_secded_enc": "common_secded",
    "lnc_secded_dec": "common_secded",
    "lnc_rr_arb": "common_arb",
    "lnc_prio_rr_arb": "common_arb",
    "lnc_cdc_fifo": "common_cdc_fifo",
    "lnc_cdc_reset_ctrl": "common_cdc_fifo",
    "lnc_ram_1r1w": "common_ram_1r1w",
    "lnc_sync": "common_cdc_fifo",
    "lnc_reset_sync": "ni_tile_reset",
    "lnc_ibuf": "ibuf_random",
    "lnc_bist": "ibuf_random",
    "lnc_route": "router_random",
    "lnc_alloc": "alloc_random",
    "lnc_xbar": "router_random",
    "lnc_link": "link_random",
    "lnc_probe": "probe_unit",
    "lnc_fmgr": "fmgr_boot fmgr_causes fmgr_exchange fmgr_router_death",
    "lnc_router": "router_random",
    "lnc_axi_ni": "ni_loopback",
    "lnc_axi_ni_tags": "ni_loopback ni_timeout",
    "lnc_axi_ni_rob": "ni_loopback ni_same_id_read",
    "lnc_axi_ni_wbuf": "ni_loopback ni_old_write",
    "lnc_axi_ni_rd_pack": "ni_loopback ni_loopback_w64",
    "lnc_axi_ni_wr_pack": "ni_loopback ni_loopback_w64",
    "lnc_axi_ni_resp_pack": "ni_loopback ni_loopback_w64",
    "lnc_axi_ni_req_unpack": "ni_loopback ni_loopback_w64",
    "lnc_axi_ni_resp_unpack": "ni_loopback ni_loopback_w64",
    "lnc_axi_ni_tracker": "ni_loopback ni_faults",
    "lnc_axi_ni_release": "ni_loopback ni_tile_reset",
    "lnc_axi_ni_exclusive": "ni_exclusive",
    "lnc_axis_ni": "mesh_axis",
    "lnc_regs": "regs_access",
    "lnc_regs_file": "regs_access regs_counters regs_reset regs_fault",
    "lnc_regs_apb": "regs_access regs_counters regs_reset regs_fault",
    "lnc_tile_axi": "ni_mesh_smoke",
    "lnc_mesh_axi": "ni_mesh_smoke",
}

CONTROL = re.compile(
    r"\b(if|case|unique|priority)\b|state|valid|ready|credit|count|full|empty"
    r"|grant|req|ack|busy|stall|retire|enable|_en\b")
# Lines that are never drawn
# Reset branches are left out, because every testbench kills their mutants at
# once and they would crowd out the lines that tell tests apart.
SKIPPED_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|interface\b|package\b|import\b"
    r"|input\b|output\b|inout\b|parameter\b|localparam\b|typedef\b|genvar\b"
    r"|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|function\b|task\b"
    r"|for\s*\(\s*genvar\b|end\b|begin\b|else\s*begin\b|default\s*:\s*begin|\)|\(|$)"
    r"|\b(assert|assume|cover|property|sequence|initial|final)\b|\$|\brst\w*")


def code_part(text):
    return text.split("//", 1)[0]


def fill_for(key):
    return "'1" if int(hashlib.sha256(key.encode()).hexdigest(), 16) % 2 else "'0"


# Operators
# Each takes the code part of a line and returns every mutated form, in order.
def flip_compare(code):
    swaps = {"==": "!=", "!=": "==", ">=": "<", ">": "<="}
    results = []
    for match in re.finditer(r"==|!=|>=|(?<![-=>])>(?![>=])", code):
        results.append(code[:match.start()] + swaps[match.group()] + code[match.end():])
    for match in re.finditer(r"(?<![<=!])<(?![<=])", code):
        results.append(code[:match.start()] + ">=" + code[match.end():])
    return results


def swap_logic(code):
    swaps = {"&&": "||", "||": "&&"}
    return [code[:m.start()] + swaps[m.group()] + code[m.end():]
            for m in re.finditer(r"&&|\|\|", code)]


def invert_condition(code):
    results = []
    for match in re.finditer(r"\bif\s*\(", code):
        depth = 0
        for index in range(match.end() - 1, len(code)):
            depth += {"(": 1, ")": -1}.get(code[index], 0)
            if depth == 0:
                inner = code[match.end():index]
                results.append(code[:match.end()] + "!(" + inner + ")" + code[index:])
                break
    return results


def off_by_one(code):
    results = []
    for match in re.finditer(r"(?<![\w'.$])(\d+'[dD])?(\d+)(?![\w.'])", code):
        prefix, value = match.group(1) or "", int(match.group(2))
        new_value = value + 1 if value == 0 or prefix else value - 1
        results.append(code[:match.start()] + f"{prefix}{new_value}" + code[match.end():])
    return results


def swap_bit_index(code):
    return [code[:m.start()] + f"[{int(m.group(1)) ^ 1}]" + code[m.end():]
            for m in re.finditer(r"(?<=\w)\[(\d+)\]", code)]


def stuck_value(code):
    match = re.match(r"^(\s*(assign\s+)?[\w.\[\]:+\-* ]+?\s*(<=|=)\s*)(?!=)(.+?);\s*$", code)
    if not match:
        return []
    value = match.group(4).strip()
    if value in ("1'b0", "1'b1"):
        return [match.group(1) + ("1'b1" if value == "1'b0" else "1'b0") + ";"]
    if re.fullmatch(r"(\d*'[sS]?[bBdDhHoO]?[\w]+|\d+|'[01xz]|[A-Z][A-Z0-9_]*)", value):
        return []
    return [match.group(1) + fill_for(code) + ";"]


def drop_negation(code):
    return [code[:m.start()] + code[m.end():]
            for m in re.finditer(r"[!~](?!=)", code)]


def swap_add_sub(code):
    swaps = {"+": "-", "-": "+"}
    return [code[:m.start()] + swaps[m.group()] + code[m.end():]
            for m in re.finditer(r"(?<=[\w)\]] )[+-](?= [\w(])", code)]


OPERATORS = [flip_compare, swap_logic, invert_condition, off_by_one,
             swap_bit_index, stuck_value, drop_negation, swap_add_sub]


def mutations(text):
    code = code_part(text).rstrip()
    found = []
    for operator in OPERATORS:
        for mutated in operator(code):
            if mutated != code and mutated not in found:
                found.append(mutated)
    return found


def pick(options, key):
    return options[int(hashlib.sha256(key.encode()).hexdigest(), 16) % len(options)]


# Units and lines
def unit_of(path):
    stem = path.stem
    matches = [unit for unit in UNIT_TESTS if stem == unit or stem.startswith(unit + "_")]
    return max(matches, key=len) if matches else stem


def unit_files():
    files = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        relative = path.relative_to(ROOT)
        name = path.stem
        if relative.parts[1] == "macros" or name.endswith(("_pkg", "_if", "_chk", "_bind")):
            continue
        text = path.read_text()
        if re.search(r"^\s*(package|interface)\b", text, re.M) or not re.search(r"^\s*module\b", text, re.M):
            continue
        files.append(relative)
    return files


def candidate_lines(drawn, units):
    control, other = [], []
    for relative in unit_files():
        if units and unit_of(relative) not in units:
            continue
        for number, text in enumerate((ROOT / relative).read_text().splitlines(), 1):
            if "\t" in text or SKIPPED_LINE.search(text) or not mutations(text):
                continue
            if (str(relative), text.strip()) in drawn:
                continue
            entry = f"{unit_of(relative)}\t{relative}\t{number}"
            (control if CONTROL.search(code_part(text)) else other).append(entry)
    return control, other


def shuffled(entries, count, seed):
    if count == 0 or not entries:
        return []
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as listing:
        block = hashlib.sha256(seed.encode()).digest()
        for counter in range(32768):
            source.write(hashlib.sha256(block + counter.to_bytes(4, "big")).digest())
        source.flush()
        listing.write("\n".join(entries) + "\n")
        listing.flush()
        output = subprocess.run(
            ["shuf", f"--random-source={source.name}", "-n", str(count), listing.name],
            check=True, capture_output=True, text=True).stdout
    return output.splitlines()


# Table
def read_table():
    if not TABLE.exists():
        return []
    lines = TABLE.read_text().splitlines()
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"ERROR: {TABLE.relative_to(ROOT)} does not start with the header {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"ERROR: {TABLE.relative_to(ROOT)}:{number}: expected {len(COLUMNS)} columns")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = ["\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def read_list(path, fields):
    if not path.exists():
        sys.exit(f"ERROR: {path.relative_to(ROOT)} is missing")
    entries = []
    for line in path.read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            entries.append(line.split("\t" if fields > 1 else None, fields - 1))
    return entries


def registered_tests():
    output = subprocess.run(["make", "-s", "-C", str(ROOT), "list-tests"],
                            check=True, capture_output=True, text=True).stdout
    return set(output.split())


def draw(arguments):
    rows = read_table()
    drawn = {(row["file"], row["old"]) for row in rows}
    numbers = [int(row["id"][1:]) for row in rows]
    units = set(arguments.units.replace(",", " ").split()) if arguments.units else set()
    unknown = sorted(units - UNIT_TESTS.keys())
    if unknown:
        sys.exit(f"ERROR: units without a mapped test: {' '.join(unknown)}")

    # Pick a seed when none is given, and keep it in each row so the draw can be repeated
    base_seed = arguments.seed or secrets.token_hex(4)
    if not re.fullmatch(r"[\w.-]+", base_seed):
        sys.exit(f"ERROR: seed '{base_seed}' may hold only letters, digits, '.', '-' and '_'")
    print(f"draw: seed {base_seed}, {len(rows)} rows in the table"
          + (f", units {' '.join(sorted(units))}" if units else ", every unit"))
    control, other = candidate_lines(drawn, units)
    seed = f"{base_seed}:{len(rows)}"
    picked = (shuffled(control, arguments.count // 2, seed + ":control")
              + shuffled(other, arguments.count - arguments.count // 2, seed + ":other"))
    if len(picked) < arguments.count:
        sys.exit(f"ERROR: only {len(picked)} lines can be drawn, {arguments.count} were asked for")

    unmapped = sorted({entry.split("\t")[0] for entry in picked} - UNIT_TESTS.keys())
    if unmapped:
        sys.exit(f"ERROR: no test is mapped for units {' '.join(unmapped)} in {Path(__file__).name}")
    missing = sorted({test for entry in picked for test in UNIT_TESTS[entry.split("\t")[0]].split()}
                     - registered_tests())
    if missing:
        print(f"warning: tests not registered yet: {' '.join(missing)}")

    next_number = max(numbers, default=0) + 1
    for entry in picked:
        unit, file, number = entry.split("\t")
        old = (ROOT / file).read_text().splitlines()[int(number) - 1]
        indent = old[:len(old) - len(old.lstrip())]
        new = pick(mutations(old), f"{file}:{old}")
        row = {"id": f"m{next_number:03d}", "unit": unit, "file": file, "line": number,
               "old": old.strip(), "new": new.strip(), "test": UNIT_TESTS[unit], "seed": base_seed}
        assert indent + row["new"] != old
        rows.append(row)
        next_number += 1
        print(f"{row['id']} {unit} {file}:{number}\n  - {row['old']}\n  + {row['new']}")
    write_table(rows)
    print(f"{len(picked)} rows added to {TABLE.relative_to(ROOT)}, {len(rows)} in all")


# Apply one mutant to a copy of the tree
def locate(row, lines):
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def copy_tree(name):
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=lambda folder, names: {"build", ".git"} & set(names)
                    if Path(folder) == ROOT else set())
    return copy


def make_copy(row):
    copy = copy_tree(row["id"])
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return None
    old = lines[index]
    indent = old[:len(old) - len(old.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return copy


# Run make in a copy
# The caller's make variables (BUILD, JOBS) are dropped, so the copy writes its
# results where run_one reads them.
def run_make(copy, target, test, log, extra=()):
    environment = {name: value for name, value in os.environ.items()
                   if name not in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL")}
    with open(log, "a") as handle:
        return subprocess.run(["make", "-C", str(copy), target, f"T={test}", "BUILD=build", *extra],
                              stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                              env=environment).returncode


# Run every named test on the tree as it is
# A test that fails without a mutant cannot tell a mutant apart, so its rows
# are reported instead of being counted as killed.
# Results of the same tree's test step (CI) are taken instead of a new run.
def run_reference(tests, jobs, timeout, results_dir):
    failing = set()
    remaining = set()
    for test in tests:
        found = [path.read_text().strip() for path in results_dir.glob(f"{test}.*.result")] if results_dir else []
        if not found:
            remaining.add(test)
        elif any(not result.startswith("PASS") for result in found):
            failing.add(test)
    if results_dir:
        print(f"mutants: {len(tests) - len(remaining)} tests taken from {results_dir}, {len(remaining)} to run")
    if not remaining:
        return failing
    copy = copy_tree("reference")
    log = WORK / "reference.log"
    log.unlink(missing_ok=True)
    extra = [f"JOBS={jobs}"] + ([f"TEST_TIMEOUT={timeout}"] if timeout else [])
    run_make(copy, "test", " ".join(sorted(remaining)), log, extra)
    for test in remaining:
        found = [path.read_text().strip() for path in (copy / "build/test").glob(f"{test}.*.result")]
        if not found or any(not result.startswith("PASS") for result in found):
            failing.add(test)
    return failing


def run_one(row, timeout):
    log = WORK / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    copy = make_copy(row)
    if copy is None:
        return "line gone"
    tests = row["test"].split()
    for test in tests:
        if run_make(copy, "test-build", test, log) != 0:
            return "no build"
    extra = ["JOBS=1"] + ([f"TEST_TIMEOUT={timeout}"] if timeout else [])

    # Run the tests in turn and stop at the first that fails
    # Every test needs a result, so a test that did not run is never read as a pass.
    results = []
    for test in tests:
        run_make(copy, "test", test, log, extra)
        found = [path.read_text().strip() for path in (copy / "build/test").glob(f"{test}.*.result")]
        if not found:
            return "no result"
        results += found
        if any(result.startswith("FAIL") for result in found):
            break
    if any(result.startswith("FAIL") for result in results):
        # Keep the lines that killed it, since the copy goes
        with open(log, "a") as handle:
            for test_log in sorted((copy / "build/test").glob("*.log")):
                lines = [line for line in test_log.read_text(errors="replace").splitlines()
                         if re.match(r"^(FAIL|%?Error|%?Fatal|\[\d+\] )", line)]
                for line in lines[:5]:
                    handle.write(f"{test_log.name}: {line}\n")
        shutil.rmtree(copy, ignore_errors=True)
        return "killed"
    if any(result.startswith("TIMEOUT") for result in results):
        return "time-out"
    return "survived"


def run(arguments):
    rows = read_table()
    if not rows:
        sys.exit(f"ERROR: {TABLE.relative_to(ROOT)} is missing or empty; draw it first")
    enabled = {entry[0] for entry in read_list(ENABLED, 1)}
    waivers = {entry[0]: entry[1].strip() if len(entry) > 1 else "" for entry in read_list(WAIVERS, 2)}
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"ERROR: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    for name, reason in waivers.items():
        if not reason:
            sys.exit(f"ERROR: waiver {name} gives no reason")
    unknown = sorted(enabled - UNIT_TESTS.keys())
    if unknown:
        sys.exit(f"ERROR: enabled units without a mapped test: {' '.join(unknown)}")

    selected = [row for row in rows if row["unit"] in enabled]
    unregistered = sorted({test for row in selected for test in row["test"].split()} - registered_tests())
    if unregistered:
        sys.exit(f"ERROR: enabled rows name tests that are not registered: {' '.join(unregistered)}")
    print(f"mutants: {len(selected)} of {len(rows)} rows belong to {len(enabled)} enabled units")
    WORK.mkdir(parents=True, exist_ok=True)
    outcomes = {}

    # Check the tests on the tree without a mutant first
    tests = {test for row in selected for test in row["test"].split()}
    print(f"mutants: checking {len(tests)} tests without a mutant", flush=True)
    results_dir = Path(arguments.reference) if arguments.reference else None
    failing = run_reference(tests, arguments.jobs, arguments.timeout, results_dir)
    if failing:
        print(f"mutants: these tests fail without a mutant, see {WORK / 'reference.log'}: {' '.join(sorted(failing))}")
    for row in selected:
        if set(row["test"].split()) & failing:
            outcomes[row["id"]] = "test fails"
            print(f"{row['id']:5} {'test fails':18} {row['unit']:16} {row['file']}:{row['line']}  {row['test']}")
    runnable = [row for row in selected if row["id"] not in outcomes]

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_one, row, arguments.timeout): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome = future.result()
            if outcome in ("survived", "time-out") and row["id"] in waivers:
                outcome += ", waived"
            outcomes[row["id"]] = outcome
            print(f"{row['id']:5} {outcome:18} {row['unit']:16} {row['file']}:{row['line']}  {row['test']}",
                  flush=True)

    # Summarize
    counts = {}
    for outcome in outcomes.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    bad = sorted(name for name, outcome in outcomes.items() if outcome not in ("killed",) and "waived" not in outcome)
    for name in bad:
        log = WORK / f"{name}.log"
        print(f"mutants: {name} {outcomes[name]}" + (f", log {log}" if log.exists() else ""))
    if any(outcomes[name] in ("line gone", "no build") for name in bad):
        print("mutants: rows whose line is gone or that do not build leave the table: make mutants-prune")
    return 1 if bad else 0


def prune(arguments):
    rows = read_table()
    tests = registered_tests()
    kept = []
    for row in rows:
        copy = make_copy(row)
        reason = None
        if copy is None:
            reason = "line gone"
        elif not set(row["test"].split()) <= tests:
            print(f"{row['id']} kept: test {row['test']} is not registered, so its build is not checked")
        elif any(run_make(copy, "test-build", test, WORK / f"{row['id']}.log") != 0 for test in row["test"].split()):
            reason = "does not build"
        if copy is not None:
            shutil.rmtree(copy, ignore_errors=True)
        if reason:
            print(f"{row['id']} removed: {reason}")
        else:
            kept.append(row)
    write_table(kept)
    print(f"{len(rows) - len(kept)} rows removed, {len(kept)} kept")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", default="", help="folder for the mutated copies and their logs")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows to the table")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--seed", default="", help="draw seed, random when empty")
    draw_parser.add_argument("--units", default="", help="draw only from these units, by name")
    run_parser = commands.add_parser("run", help="run the mutants of the enabled units")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=0, help="seconds per test run")
    run_parser.add_argument("--reference", default="",
                            help="result folder of a test step on this tree, used instead of a reference run")
    commands.add_parser("prune", help="remove rows whose line is gone or that do not build")
    arguments = parser.parse_args()
    global WORK
    if arguments.work:
        WORK = Path(arguments.work).resolve()
    WORK.mkdir(parents=True, exist_ok=True)
    sys.exit({"draw": draw, "run": run, "prune": prune}[arguments.command](arguments))


if __name__ == "__main__":
    main()
