#!/usr/bin/env python3
"""Build one testbench in Verilator, optionally with hierarchical blocks."""

import argparse
import fcntl
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TAP_SOURCES = [ROOT / "scripts/verilator_tap.sv", ROOT / "scripts/verilator_tap.cpp"]

# Testbench accesses into the tile, and what replaces each
# A hierarchical block hides its inside, so reads of the local ports and the
# router, and forced link deaths, go through the taps bound into the router
# (scripts/verilator_tap.sv), and the link ports are taken from the mesh.
TILE_PATH = r"dut\.g_row\[(?P<y>\w+)\]\.g_column\[(?P<x>\w+)\]\.u_tile\.(?P<port>inject|eject)"
ROUTER_PATH = r"dut\.g_row\[(?P<y>\w+)\]\.g_column\[(?P<x>\w+)\]\.u_tile\.u_core\.u_router\."
MESH_PORT = r"\[(?P<index>[^\[\]]+)\]"
HEAD_KINDS = r"\s+inside\s*\{\s*lnc_pkg::FLIT_HEAD\s*,\s*lnc_pkg::FLIT_SINGLE\s*\}"


def port_tap(function):
    side = lambda match: "0" if match.group("port") == "inject" else "1"
    return lambda match: f"lnc_vl_tap_pkg::{function}({match.group('x')}, {match.group('y')}, {side(match)})"


def watch_tap(kind, index="{}"):
    return lambda match: (f"lnc_vl_tap_pkg::lnc_vl_tap_watch({match.group('x')}, {match.group('y')}, "
                          f"lnc_vl_tap_pkg::{kind}, {index.format(match.group('index'))})")


TAP_READS = [
    (re.compile(TILE_PATH + r"\.valid\b"), port_tap("lnc_vl_tap_valid")),
    (re.compile(TILE_PATH + r"\.sb\.kind" + HEAD_KINDS), port_tap("lnc_vl_tap_head")),
    (re.compile(TILE_PATH + r"\.data\[63:0\]"), port_tap("lnc_vl_tap_data")),
    # The tap latches each death the testbench decides and forces it itself,
    # so the testbench's own force and release of it are dropped
    (re.compile(r"\brouter_watch::decide\("), lambda match: "lnc_vl_tap_pkg::lnc_vl_tap_decide_death("),
    (re.compile(r"\brouter_watch::decided\("), lambda match: "lnc_vl_tap_pkg::lnc_vl_tap_decided_death("),
    (re.compile(r"\bforce\s+" + ROUTER_PATH + r"link_ctl" + MESH_PORT + r"\.force_dead\s*=\s*1'b1\s*;"),
     lambda match: ";"),
    (re.compile(r"\brelease\s+" + ROUTER_PATH + r"link_ctl" + MESH_PORT + r"\.force_dead\s*;"), lambda match: ";"),
    # The mesh holds the nets of the tile's link ports, by tile index
    (re.compile(r"dut\.g_row\[(?P<y>\w+)\]\.g_column\[(?P<x>\w+)\]\.u_tile\.(?P<net>link_(?:rx|tx)_(?:valid|word))\b"),
     lambda match: f"dut.{match.group('net')}[({match.group('y')}) * MESH_X + ({match.group('x')})]"),
    # The output VC interfaces count the local port as 0
    (re.compile(ROUTER_PATH + r"ovc" + MESH_PORT + r"\.va_valid\b"), watch_tap("WATCH_GRANT", "({}) - 1")),
    (re.compile(ROUTER_PATH + r"faults\.map\.own_dead" + MESH_PORT), watch_tap("WATCH_MAP_DEAD")),
    (re.compile(ROUTER_PATH + r"link_ctl" + MESH_PORT + r"\.dead\b"), watch_tap("WATCH_LINK_DEAD")),
]
TILE_READ = re.compile(r"\bu_tile\.\w")

# Checkers that span two tiles, and the macro through which each reaches them
# No tap can stand in for them, so the hierarchical build leaves them out and
# says so; a flat build (VERILATOR_HIER_<top> empty) keeps them.
CROSS_TILE_CHECKERS = {"lnc_credit_links.svh": "LNC_CREDIT_ROUTER"}
INCLUDE = re.compile(r'^\s*`include\s+"([^"]+)"', re.M)


def log(text):
    print(f"verilator-build: {text}", flush=True)


def fail(text):
    sys.exit(f"ERROR: {text}")


# File list
# Returns the entries of a file list with the nested lists expanded, in order.
def expand_list(path, seen=()):
    if not path.exists():
        fail(f"file list {path} is missing")
    if path in seen:
        fail(f"file list {path} includes itself")
    entries = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("//", 1)[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("-f ") or line.startswith("-F "):
            nested = Path(line[3:].strip())
            if line.startswith("-F "):
                nested = path.parent / nested
            entries += expand_list(ROOT / nested if not nested.is_absolute() else nested, seen + (path,))
        elif line.startswith(("+", "-")) or len(line.split()) == 1:
            entries.append(line)
        else:
            fail(f"{path}:{number}: cannot read '{raw}'")
    return entries


# Replace the reads into the tile with tap calls, and refuse any other read
def rewrite_source(source, target):
    text = source.read_text()
    count = 0
    for checker, macro in CROSS_TILE_CHECKERS.items():
        text, dropped = re.subn(rf'^\s*`include\s+"{re.escape(checker)}"[^\n]*$', "", text, flags=re.M)
        text = re.sub(rf"^\s*`define\s+{macro}\b[^\n]*$", "", text, flags=re.M)
        if dropped:
            log(f"{source.relative_to(ROOT)}: {checker} checks across two tiles and is left out "
                f"of the hierarchical build")
    for pattern, replacement in TAP_READS:
        text, replaced = pattern.subn(replacement, text)
        count += replaced
    for number, line in enumerate(text.splitlines(), 1):
        if TILE_READ.search(line):
            fail(f"{source.relative_to(ROOT)}:{number} reads inside the tile, which the hierarchical "
                 f"build hides: {line.strip()}")
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text(text)
    return count


# Rewrite the files a testbench file includes, and theirs in turn
# Returns the number of tap calls, or None when no included file reads the tile.
def rewrite_includes(source, include_dirs, source_dir, seen):
    total = None
    for name in INCLUDE.findall(source.read_text()):
        found = next((folder / name for folder in [source.parent] + include_dirs if (folder / name).exists()), None)
        if found is None or found in seen:
            continue
        seen.add(found)
        if TILE_READ.search(found.read_text()):
            count = rewrite_source(found, source_dir / name)
            log(f"{found.relative_to(ROOT)}: {count} accesses into the tile rewritten")
            total = (total or 0) + count
        nested = rewrite_includes(found, include_dirs, source_dir, seen)
        if nested is not None:
            total = (total or 0) + nested
    return total


def prepare_sources(arguments, out):
    entries = expand_list(ROOT / arguments.flist)
    for block in arguments.hier:
        check_block_ports(entries, block)
    include_dirs = [ROOT / entry[len("+incdir+"):] for entry in entries if entry.startswith("+incdir+")]
    lines = []
    testbench = []
    rewritten = 0
    source_dir = out / "src"
    source_dir.mkdir(parents=True, exist_ok=True)
    seen = set()
    for entry in entries:
        path = ROOT / entry
        if arguments.hier and not entry.startswith(("+", "-")) and not entry.startswith("rtl/") \
                and path.suffix in (".sv", ".v", ".svh") and path.exists():
            included = rewrite_includes(path, include_dirs, source_dir, seen)
            if included is not None or TILE_READ.search(path.read_text()):
                target = source_dir / path.name
                count = rewrite_source(path, target)
                log(f"{entry}: {count} accesses into the tile rewritten")
                rewritten += count + (included or 0)
                entry = str(target)
        if not entry.startswith(("+", "-", "rtl/")):
            testbench.append(entry)
        lines.append(entry)

    # Plan from each block's header alone, and give its own verilation the real file back
    stubs = {}
    for block in arguments.hier:
        index = next(index for index, line in enumerate(lines) if Path(line).name == f"{block}.sv")
        stub = block_stub(block, ROOT / lines[index], out / "stub")
        stubs[str(stub)] = lines[index]
        lines[index] = str(stub)

    # Find the rewritten included files ahead of the originals
    if arguments.hier:
        lines.insert(0, f"+incdir+{source_dir}")
    file_list = out / "files.f"
    file_list.write_text("\n".join(lines) + "\n")
    return file_list, testbench, stubs


# Write a block that has its header and nothing inside
# Verilator links the inside of every instance before it cuts out the blocks,
# which takes about 85 MB per tile of the memory build, so the verilation that
# makes the plan sees each block bodiless.
def block_stub(block, source, folder):
    header = re.search(rf"^module\s+{block}\b.*?^\);", source.read_text(), re.M | re.S)
    folder.mkdir(parents=True, exist_ok=True)
    stub = folder / f"{block}.sv"
    stub.write_text(f"// Header of {block} for the hierarchical plan\n\n{header.group()}\nendmodule\n")
    return stub


# Refuse a block with interface ports, which Verilator cannot put at a block boundary
def check_block_ports(entries, block):
    sources = [ROOT / entry for entry in entries if Path(entry).name == f"{block}.sv"]
    if len(sources) != 1:
        fail(f"expected one file {block}.sv in the file list, found {len(sources)}")
    text = sources[0].read_text()
    header = re.search(rf"^module\s+{block}\b.*?^\);", text, re.M | re.S)
    if not header:
        fail(f"{sources[0]}: the port list of {block} does not end with a line ');'")
    interfaces = re.findall(r"^\s*\w+\.\w+\s+(\w+)", header.group(), re.M)
    if interfaces:
        fail(f"{block} has interface ports ({' '.join(interfaces)}), which a hierarchical block cannot have; "
             f"build without VERILATOR_HIER or give the block plain ports")


def write_control(out, blocks):
    control = out / "hier.vlt"
    body = ["`verilator_config", ""]
    body += [f'hier_block -module "{block}"' for block in blocks]
    control.write_text("\n".join(body) + "\n")
    return control


# Stand-in for a block in the top's verilation
# It keeps the block's parameters and ports and holds the block's model, and it
# refuses parameter values other than those the model was built with.
def block_shim(block, source, out):
    name, model, *pairs = block.split(",")
    values = dict(zip(pairs[0::2], (value.replace("\\'", "'") for value in pairs[1::2])))
    lines = source.read_text().splitlines()
    start = next((index for index, line in enumerate(lines) if re.match(rf"^module\s+{name}\b", line)), None)
    if start is None:
        fail(f"{source} does not define module {name}")
    end = next((index for index in range(start, len(lines)) if lines[index].strip() == ");"), None)
    if end is None:
        fail(f"{source}: the port list of {name} does not end with a line ');'")
    header = lines[start:end + 1]
    parameters = re.findall(r"^\s*parameter\s+(?:\w+\s+)*?(\w+)\s*=\s*(.+?),?\s*$", "\n".join(header), re.M)
    if not parameters:
        fail(f"{source}: no parameters found in the header of {name}")
    unknown = sorted(set(values) - {parameter for parameter, _ in parameters})
    if unknown:
        fail(f"{source}: the model of {name} sets parameters the header lacks: {' '.join(unknown)}")
    checks = [f"({parameter} != ({values.get(parameter, default)}))" for parameter, default in parameters]
    body = [f"// Stand-in for {name} in the hierarchical Verilator build", ""] + header + [
        "",
        f"  if ({' || '.join(checks)}) begin : g_model_mismatch",
        f'    $error("{name} is built with other parameter values than its model {model}");',
        "  end",
        "",
        f"  {model} u_model (.*);",
        "endmodule",
    ]
    shim = out / f"{name}_shim.sv"
    shim.write_text("\n".join(body) + "\n")
    return shim


# Launch one verilation of the hierarchical flow
# Verilator hands a block's verilation every file of the top, and it refuses to
# make a block library when the testbench's packages bring timing controls in,
# so the block's verilation gets the design files alone. The top's verilation
# gets a stand-in for each block, because a block that holds interface
# instances is otherwise elaborated again in the top.
def launch(argument_file):
    verilator = os.environ["LNC_VL_VERILATOR"]
    out = Path(os.environ["LNC_VL_OUT"])
    lines = Path(argument_file).read_text().splitlines()
    if "--hierarchical-child" in " ".join(lines).split():
        dropped = set(os.environ.get("LNC_VL_TESTBENCH", "").split("\n")) - {""}
        kept = [line for line in lines if line.strip() not in dropped]
        if len(kept) == len(lines) and dropped:
            fail(f"{argument_file} names none of the testbench files, so the block would see them")
        stubs = dict(line.split("=", 1) for line in os.environ.get("LNC_VL_STUBS", "").split("\n") if line)
        kept = [stubs.get(line.strip(), line) for line in kept]
    else:
        blocks = [lines[index + 1].strip() for index, line in enumerate(lines)
                  if line.strip() == "--hierarchical-block"]
        blocks += [line.split(None, 1)[1].strip() for line in lines if line.startswith("--hierarchical-block ")]
        kept = list(lines)
        for block in blocks:
            name = block.split(",")[0]
            sources = [index for index, line in enumerate(kept) if line.strip().endswith((".sv", ".v"))
                       and Path(line.strip()).name == f"{name}.sv"]
            if len(sources) != 1:
                fail(f"{argument_file}: expected one file {name}.sv, found {len(sources)}")
            source = Path(kept[sources[0]].strip())
            source = source if source.is_absolute() else Path.cwd() / source
            kept[sources[0]] = str(block_shim(block, source, out / "src"))
    design_file = Path(argument_file + ".launch")
    design_file.write_text("\n".join(kept) + "\n")

    # Verilate once when make starts the same verilation for two targets
    with open(argument_file + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = Path(argument_file + ".done")
        if stamp.exists() and stamp.stat().st_mtime >= Path(argument_file).stat().st_mtime:
            sys.exit(0)
        status = subprocess.run([verilator, "-f", str(design_file)]).returncode
        if status == 0:
            stamp.touch()
    sys.exit(status)


def main():
    if os.environ.get("LNC_VL_LAUNCH") and len(sys.argv) == 3 and sys.argv[1] == "-f":
        launch(sys.argv[2])
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--hier", action="append", default=[], help="module built once as a hierarchical block")
    parser.add_argument("--verilator", default="verilator")
    parser.add_argument("flags", nargs="*", help="further Verilator options, after --")
    arguments = parser.parse_args()

    out = Path(arguments.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if shutil.which(arguments.verilator) is None:
        fail(f"Verilator '{arguments.verilator}' is not on PATH")
    for source in TAP_SOURCES:
        if arguments.hier and not source.exists():
            fail(f"tap source {source} is missing")

    # Assemble the command
    file_list, testbench, stubs = prepare_sources(arguments, out)
    command = [arguments.verilator, "--binary", "--timing", "--assert", "-Wno-fatal", "-j", str(arguments.jobs)]
    if arguments.hier:
        command += ["--hierarchical", str(write_control(out, arguments.hier))] + [str(path) for path in TAP_SOURCES]
    command += arguments.flags
    command += ["-f", str(file_list), "--top-module", arguments.top, "-Mdir", str(out / "obj"), "-o", "sim"]
    (out / "command.txt").write_text(" ".join(command) + "\n")

    # Build, and report the time and the largest process
    mode = f"hierarchical blocks {' '.join(arguments.hier)}" if arguments.hier else "flat"
    log(f"building {arguments.top} from {arguments.flist}, {mode}, {arguments.jobs} jobs, log {out / 'build.log'}")

    # Forget the verilations of an earlier build, so that every block is verilated again
    for stamp in (out / "obj").glob("*.done"):
        stamp.unlink()

    # Compile the code that runs once (construction, initial blocks) without
    # optimization, which saves compile time and costs no simulation speed
    environment = dict(os.environ)
    make_variables = ["OPT_SLOW=-O0"]
    if arguments.hier:
        launcher = out / "launch.sh"
        launcher.write_text(f'#!/bin/sh\nexec {sys.executable} {Path(__file__).resolve()} "$@"\n')
        launcher.chmod(0o755)
        environment.update({
            "MAKEFLAGS": " ".join(make_variables + [f"VM_HIER_VERILATOR={launcher}"]),
            "LNC_VL_LAUNCH": "1",
            "LNC_VL_VERILATOR": shutil.which(arguments.verilator),
            "LNC_VL_TESTBENCH": "\n".join(testbench),
            "LNC_VL_STUBS": "\n".join(f"{stub}={source}" for stub, source in stubs.items()),
            "LNC_VL_OUT": str(out),
        })
    else:
        environment["MAKEFLAGS"] = " ".join(make_variables)
    start = time.monotonic()
    with open(out / "build.log", "w") as handle:
        status = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL, env=environment).returncode
    seconds = time.monotonic() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    peak = usage.ru_maxrss / 1024 / 1024
    processor = usage.ru_utime + usage.ru_stime
    if status != 0 or not (out / "obj/sim").exists():
        print("".join((out / "build.log").read_text().splitlines(keepends=True)[-40:]), end="")
        fail(f"Verilator build of {arguments.top} failed after {seconds:.0f} s, log {out / 'build.log'}")
    log(f"built {arguments.top} in {seconds:.0f} s ({processor:.0f} s of processor time), "
        f"largest process {peak:.1f} GB")


if __name__ == "__main__":
    main()
