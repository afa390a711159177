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
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"
ENABLED = ROOT / "dv/mutants/enabled_units.txt"
WAIVERS = ROOT / "dv/mutants/waivers.tsv"
PROOFS = ROOT / "dv/mutants/proofs.tsv"
REGRESSION_ROWS = ROOT / "dv/mutants/regression_rows.txt"
ROW_SETS = ("ci", "regression", "all")
PROOF_COLUMNS = ["id", "method", "top", "lists", "parameters", "unmatched", "reason"]
PROOF_METHODS = ("match", "reach")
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
    "lnc_bist": "bist_faults bist_coupling",
    "lnc_route": "router_random",
    "lnc_alloc": "alloc_random",
    "lnc_xbar": "router_circuit_bind router_random",
    "lnc_link": "link_random link_crc_replay",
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
    "lnc_axis_ni": "axis_smoke",
    "lnc_regs": "regs_access",
    "lnc_regs_file": "regs_access regs_counters regs_reset regs_fault",
    "lnc_regs_counters": "regs_access regs_counters regs_reset regs_fault",
    "lnc_regs_apb": "regs_access regs_counters regs_reset regs_fault",
    "lnc_tile_axi": "ni_mesh_smoke",
    "lnc_mesh_axi": "ni_mesh_smoke",
}

# Files whose own tests differ from their unit's
# The reroute cache belongs to the route unit by name but sits in the probe unit.
FILE_TESTS = {
    "lnc_route_cache": "route_cache probe_complete_cache probe_decerr",
}

# A line is control logic when its code holds a condition, a state or a
# handshake, count or grant name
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


def tests_of(file):
    return FILE_TESTS.get(Path(file).stem) or UNIT_TESTS[unit_of(Path(file))]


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


# Share the draw out over the units
# Each unit gets an equal share of the rows, and half of its share, rounded
# down, comes from its control lines. Units with an odd share then take one
# more control line each, in a seeded order, until half the draw is control.
def spread_draw(control, other, units, count, seed):
    order = shuffled(sorted(units), len(units), seed + ":units")
    base, extra = divmod(count, len(order))
    shares = {unit: base + (1 if index < extra else 0) for index, unit in enumerate(order)}
    control_shares = {unit: share // 2 for unit, share in shares.items()}
    odd = [unit for unit in order if shares[unit] % 2]
    for unit in odd[:max(count // 2 - sum(control_shares.values()), 0)]:
        control_shares[unit] += 1

    picked = []
    for unit in sorted(units):
        own_control = [entry for entry in control if entry.split("\t")[0] == unit]
        own_other = [entry for entry in other if entry.split("\t")[0] == unit]
        picked += shuffled(own_control, control_shares[unit], f"{seed}:{unit}:control")
        picked += shuffled(own_other, shares[unit] - control_shares[unit], f"{seed}:{unit}:other")
    return picked


# Table
# The table opens with comment lines, then the header
TABLE_NOTE = ("# Each row is a deliberate bug for the tests to find. It is applied only to a copy of the tree "
              "in the build folder, and the design has no switch for it.")


def read_table():
    if not TABLE.exists():
        return []
    every_line = TABLE.read_text().splitlines()
    lines = [line for line in every_line if not line.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit(f"ERROR: {TABLE.relative_to(ROOT)} does not start with the header {' '.join(COLUMNS)}")
    rows = []
    for number, line in enumerate(lines[1:], 2 + len(every_line) - len(lines)):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"ERROR: {TABLE.relative_to(ROOT)}:{number}: expected {len(COLUMNS)} columns")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = [TABLE_NOTE, "\t".join(COLUMNS)] + ["\t".join(row[column] for column in COLUMNS) for row in rows]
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
    if arguments.spread and len(units) < 2:
        sys.exit("ERROR: a spread draw needs two or more units")
    control, other = candidate_lines(drawn, units)
    seed = f"{base_seed}:{len(rows)}"
    if arguments.spread:
        picked = spread_draw(control, other, units, arguments.count, seed)
    else:
        picked = (shuffled(control, arguments.count // 2, seed + ":control")
                  + shuffled(other, arguments.count - arguments.count // 2, seed + ":other"))
    if len(picked) < arguments.count:
        sys.exit(f"ERROR: only {len(picked)} lines can be drawn, {arguments.count} were asked for")

    unmapped = sorted({entry.split("\t")[0] for entry in picked} - UNIT_TESTS.keys())
    if unmapped:
        sys.exit(f"ERROR: no test is mapped for units {' '.join(unmapped)} in {Path(__file__).name}")
    missing = sorted({test for entry in picked for test in tests_of(entry.split("\t")[1]).split()}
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
               "old": old.strip(), "new": new.strip(), "test": tests_of(file), "seed": base_seed}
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
        # A compile error in the simulation run is a build error and kills nothing.
        built = True
        with open(log, "a") as handle:
            for test_log in sorted((copy / "build/test").glob("*.log")):
                text = test_log.read_text(errors="replace").splitlines()
                if any(re.match(r"^\S+:\d+: error:", line) for line in text):
                    built = False
                lines = [line for line in text if re.match(r"^(FAIL|ERROR|FATAL|%?Error|%?Fatal)", line)]
                lines = lines or [line for line in text if re.match(r"^\[\d+\] ", line)]
                for line in lines[:5]:
                    handle.write(f"{test_log.name}: {line}\n")
        shutil.rmtree(copy, ignore_errors=True)
        return "killed" if built else "no build"
    if any(result.startswith("TIMEOUT") for result in results):
        return "time-out"
    return "survived"


# Equivalence proofs
# A row with a proof is proved instead of run against its tests. The unit is
# read from the tree and from the mutated copy at every parameter set.
# The match method splits both into bits, matches them by name and proves the
# matched nets equal by induction. Bits that only the mutant has stay
# unmatched, and so does each net named in the unmatched column.
# The reach method builds a miter of the two with every register starting at
# zero and proves by property-directed reachability that no input sequence
# tells them apart. It suits a mutant whose register differs from the design's
# in states where nothing reads it, which induction on matched nets cannot show.
def read_proofs():
    proofs = {}
    if not PROOFS.exists():
        return proofs
    for number, line in enumerate(PROOFS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != len(PROOF_COLUMNS) or not all(field.strip() for field in fields):
            sys.exit(f"ERROR: {PROOFS.relative_to(ROOT)}:{number}: expected {len(PROOF_COLUMNS)} filled columns")
        proof = dict(zip(PROOF_COLUMNS, fields))
        if proof["method"] not in PROOF_METHODS:
            sys.exit(f"ERROR: {PROOFS.relative_to(ROOT)}:{number}: method '{proof['method']}' is none of "
                     f"{' '.join(PROOF_METHODS)}")
        proofs[fields[0]] = proof
    return proofs


def yosys(script, folder, log, timeout):
    with open(log, "a") as handle:
        handle.write(f"yosys in {folder}: {script}\n")
        handle.flush()
        try:
            return subprocess.run(["yosys", "-q", "-p", script], cwd=folder, stdout=handle,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   env=dict(os.environ, TMPDIR="/tmp"), timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"yosys: no answer after {timeout} s\n")
            return None


def prove_one(row, proof, timeout):
    log = WORK / f"{row['id']}.log"
    log.unlink(missing_ok=True)
    if shutil.which("yosys") is None or shutil.which("yosys-abc") is None:
        return "no prover"
    copy = make_copy(row)
    if copy is None:
        return "line gone"
    work = WORK / f"{row['id']}.proof"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    blacklist = work / "unmatched.txt"
    blacklist.write_text("" if proof["unmatched"].strip() == "-" else "\n".join(proof["unmatched"].split()) + "\n")
    reads = " ".join(f"-f {name}" if name.endswith(".f") else name for name in proof["lists"].split())
    split = "splitnets; " if proof["method"] == "match" else ""
    top = proof["top"]
    sets = [entry.strip() for entry in proof["parameters"].split(";")]
    outcome = "proved"
    for number, entry in enumerate(sets):
        overrides = "" if entry == "-" else " ".join(f"-G {value}" for value in entry.split())
        with open(log, "a") as handle:
            handle.write(f"proof {number + 1} of {len(sets)}: {top} {entry}\n")

        # Read the tree and the mutant
        for side, tree in (("gold", ROOT), ("gate", copy)):
            status = yosys(f"read_slang {reads} --top {top} {overrides}; prep -flatten -top {top}; "
                           f"{split}rename {top} {side}; write_rtlil {work / side}.il", tree, log, timeout)
            if status != 0:
                outcome = "proof not built" if status is not None else "proof time-out"
                break
        if outcome != "proved":
            break

        if proof["method"] == "reach":
            outcome = prove_reach(work, log, timeout)
            if outcome != "proved":
                break
            continue

        # Prove the matched nets equal
        # Only an exit status of zero together with the prover's own verdict is a proof.
        status_file = work / "status.txt"
        status_file.unlink(missing_ok=True)
        status = yosys(f"read_rtlil {work}/gold.il; read_rtlil {work}/gate.il; "
                       f"equiv_make -blacklist {blacklist} gold gate equiv; hierarchy -top equiv; "
                       f"equiv_simple -seq 5; equiv_induct -seq 5; tee -q -o {status_file} equiv_status -assert",
                       work, log, timeout)
        verdict = status_file.read_text() if status_file.exists() else ""
        with open(log, "a") as handle:
            handle.write("".join(line.strip() + "\n" for line in verdict.splitlines() if "cells" in line))
        if status != 0 or "Equivalence successfully proven" not in verdict:
            outcome = "proof failed" if status is not None else "proof time-out"
            break
    shutil.rmtree(copy, ignore_errors=True)
    with open(log, "a") as handle:
        handle.write(f"{outcome}\n")
    return outcome


# Prove a miter of gold and gate unreachable
# Registers without a reset value start at zero in both, so the two start alike.
def prove_reach(work, log, timeout):
    aiger = work / "miter.aig"
    aiger.unlink(missing_ok=True)
    status = yosys(f"read_rtlil {work}/gold.il; read_rtlil {work}/gate.il; "
                   "miter -equiv -flatten gold gate miter; hierarchy -top miter; async2sync; techmap; "
                   "opt -fast; dffunmap; setundef -init -zero; opt_clean; aigmap; "
                   f"write_aiger -zinit {aiger}", work, log, timeout)
    if status != 0 or not aiger.exists():
        return "proof not built" if status is not None else "proof time-out"
    verdict_file = work / "verdict.txt"
    with open(verdict_file, "w") as handle:
        try:
            status = subprocess.run(["yosys-abc", "-c", f"read_aiger {aiger}; strash; scorr; pdr"],
                                    cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            status = None
    verdict = verdict_file.read_text(errors="replace")
    with open(log, "a") as handle:
        handle.write("".join(line + "\n" for line in verdict.splitlines()
                             if re.search(r"Property|asserted|Invariant|clauses", line))[-2000:])
    if status is None:
        return "proof time-out"
    if status == 0 and re.search(r"^Property proved", verdict, re.M):
        return "proved"
    return "proof failed"


def prove(arguments):
    rows = {row["id"]: row for row in read_table()}
    proofs = read_proofs()
    wanted = arguments.rows.replace(",", " ").split() or sorted(proofs)
    unknown = sorted(name for name in wanted if name not in proofs or name not in rows)
    if unknown:
        sys.exit(f"ERROR: rows without a proof or not in the table: {' '.join(unknown)}")
    failed = 0
    for name in wanted:
        outcome = prove_one(rows[name], proofs[name], arguments.timeout or 600)
        print(f"{name:5} {outcome:18} {proofs[name]['top']}  {proofs[name]['parameters']}", flush=True)
        failed += outcome != "proved"
    print(f"prove: {len(wanted) - failed} of {len(wanted)} rows proved")
    return 1 if failed else 0


def timed(function, *arguments):
    start = time.monotonic()
    outcome = function(*arguments)
    return outcome, time.monotonic() - start


def run(arguments):
    rows = read_table()
    if not rows:
        sys.exit(f"ERROR: {TABLE.relative_to(ROOT)} is missing or empty; draw it first")
    enabled = {entry[0] for entry in read_list(ENABLED, 1)}
    waivers = {entry[0]: entry[1].strip() if len(entry) > 1 else "" for entry in read_list(WAIVERS, 2)}
    proofs = read_proofs()
    if set(proofs) & set(waivers):
        sys.exit(f"ERROR: rows both proved and waived: {' '.join(sorted(set(proofs) & set(waivers)))}")
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"ERROR: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    for name, reason in waivers.items():
        if not reason:
            sys.exit(f"ERROR: waiver {name} gives no reason")
    unknown = sorted(enabled - UNIT_TESTS.keys())
    if unknown:
        sys.exit(f"ERROR: enabled units without a mapped test: {' '.join(unknown)}")

    # Keep the rows of the chosen set
    # CI runs every row of an enabled unit that is not listed for the regression only.
    regression_only = {entry[0] for entry in read_list(REGRESSION_ROWS, 1)}
    unknown = sorted(regression_only - {row["id"] for row in rows})
    if unknown:
        sys.exit(f"ERROR: {REGRESSION_ROWS.relative_to(ROOT)} names rows not in the table: {' '.join(unknown)}")
    selected = [row for row in rows if row["unit"] in enabled]
    if arguments.set == "ci":
        selected = [row for row in selected if row["id"] not in regression_only]
    elif arguments.set == "regression":
        selected = [row for row in selected if row["id"] in regression_only]
    if arguments.rows:
        wanted = arguments.rows.replace(",", " ").split()
        unknown = sorted(set(wanted) - {row["id"] for row in selected})
        if unknown:
            sys.exit(f"ERROR: rows not in the table or not of an enabled unit: {' '.join(unknown)}")
        selected = [row for row in selected if row["id"] in wanted]
    unregistered = sorted({test for row in selected for test in row["test"].split()} - registered_tests())
    if unregistered:
        sys.exit(f"ERROR: enabled rows name tests that are not registered: {' '.join(unregistered)}")
    print(f"mutants: {len(selected)} of {len(rows)} rows selected, set {arguments.set}, "
          f"of {len(enabled)} enabled units")
    WORK.mkdir(parents=True, exist_ok=True)
    outcomes = {}

    # Check the tests on the tree without a mutant first
    tests = {test for row in selected if row["id"] not in proofs for test in row["test"].split()}
    print(f"mutants: checking {len(tests)} tests without a mutant", flush=True)
    results_dir = Path(arguments.reference) if arguments.reference else None
    failing = run_reference(tests, arguments.jobs, arguments.timeout, results_dir)
    if failing:
        print(f"mutants: these tests fail without a mutant, see {WORK / 'reference.log'}: {' '.join(sorted(failing))}")
    for row in selected:
        if row["id"] not in proofs and set(row["test"].split()) & failing:
            outcomes[row["id"]] = "test fails"
            print(f"{row['id']:5} {'test fails':18} {row['unit']:16} {row['file']}:{row['line']}  {row['test']}")
    runnable = [row for row in selected if row["id"] not in outcomes]

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(timed, prove_one, row, proofs[row["id"]], arguments.timeout or 600)
                   if row["id"] in proofs else pool.submit(timed, run_one, row, arguments.timeout): row
                   for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, seconds = future.result()
            if outcome in ("survived", "time-out") and row["id"] in waivers:
                outcome += ", waived"
            outcomes[row["id"]] = outcome
            print(f"{row['id']:5} {outcome:18} {seconds:5.0f} s  {row['unit']:16} {row['file']}:{row['line']}  "
                  + ("proof" if row["id"] in proofs else row["test"]), flush=True)

    # Summarize
    counts = {}
    for outcome in outcomes.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print("mutants: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    bad = sorted(name for name, outcome in outcomes.items()
                 if outcome not in ("killed", "proved") and "waived" not in outcome)
    for name in bad:
        log = WORK / f"{name}.log"
        print(f"mutants: {name} {outcomes[name]}" + (f", log {log}" if log.exists() else ""))
    if any(outcomes[name] in ("line gone", "no build") for name in bad):
        print("mutants: rows whose line is gone or that do not build leave the table: make mutants-prune")
    print("mutants: a row killed, proved or waived counts as passed")
    print(f"{len(outcomes) - len(bad)} passed, {len(bad)} failed")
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
    draw_parser.add_argument("--spread", action="store_true",
                             help="give every named unit an equal share, half of it control lines")
    run_parser = commands.add_parser("run", help="run the mutants of the enabled units")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=0, help="seconds per test run")
    run_parser.add_argument("--rows", default="", help="run only these rows of the set, by id")
    run_parser.add_argument("--set", default="ci", choices=ROW_SETS,
                            help="rows run in CI, rows run in the regression only, or both")
    run_parser.add_argument("--reference", default="",
                            help="result folder of a test step on this tree, used instead of a reference run")
    prove_parser = commands.add_parser("prove", help="run the equivalence proofs of rows")
    prove_parser.add_argument("--rows", default="", help="prove only these rows, by id")
    prove_parser.add_argument("--timeout", type=int, default=0, help="seconds per prover call")
    commands.add_parser("prune", help="remove rows whose line is gone or that do not build")
    arguments = parser.parse_args()
    global WORK
    if arguments.work:
        WORK = Path(arguments.work).resolve()
    WORK.mkdir(parents=True, exist_ok=True)
    sys.exit({"draw": draw, "run": run, "prove": prove, "prune": prune}[arguments.command](arguments))


if __name__ == "__main__":
    main()
