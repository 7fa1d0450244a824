#!/usr/bin/env python3
"""Synthesis summary table."""

import argparse
import re
import sys
from pathlib import Path

NOTE_RESULT = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with|missed by) (-?[\d.]+) ps"
)
MACRO_CELL = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(fakeram\S+)")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)")
NOTE_LOOSE = re.compile(r"\[FLOW-041\] .*a build for speed would have some (\d+) ps to spare")
ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)")
NOTE_GATING = re.compile(
    r"\[SEQ-011\] module (\S+): (\d+) clock gates for (\d+) bits, of which (\d+) keep a multiplexer"
)
GATE_CELL = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(ICG\S+)")
GATED_PREFIX = "behind the clock gate "
NOTE_SDC_SKIPPED = re.compile(r"^.*\[SDC-002\].*$", re.MULTILINE)
BIT_INDEX = re.compile(r"\[\d+\](?=(\$|/|$))")


CLOCK_PERIOD = 2604


class ParseError(Exception):
    pass


def field(pattern, text, what, unit):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ParseError(f"{unit}: no {what}")
    return match.group(1)


def read_unit(unit_dir):
    unit = unit_dir.name
    log = (unit_dir / "synth.log").read_text()
    results = (unit_dir / "results.txt").read_text()
    cells = (unit_dir / "cells.txt").read_text()
    endpoints = (unit_dir / "endpoints.txt").read_text()
    estimate_paths = (unit_dir / "estimate.txt").read_text()

    # Refuse a run that skipped a constraint line, which gatesyn only warns about
    skipped = NOTE_SDC_SKIPPED.search(log)
    if skipped:
        raise ParseError(f"{unit}: a constraint line was not applied: {skipped.group(0).strip()}")

    # Take the layout estimate from the closing note
    note = NOTE_RESULT.search(log)
    if not note:
        raise ParseError(f"{unit}: no result note in synth.log")
    if int(note.group(4)) != CLOCK_PERIOD:
        raise ParseError(f"{unit}: result note times a {note.group(4)} ps clock, not {CLOCK_PERIOD} ps")
    estimate = float(note.group(6))
    if note.group(5) == "missed by":
        estimate = -abs(estimate)

    # Take the spare time of a build for speed, which is noted only where the clock is loose
    headroom = "tight"
    if "[FLOW-041]" in log:
        loose = NOTE_LOOSE.search(log)
        if not loose:
            raise ParseError(f"{unit}: loose-clock note not understood")
        headroom = loose.group(1)

    # Read the gating notes, one per module
    gating_lines = [line for line in log.splitlines() if "[SEQ-011]" in line]
    if not gating_lines:
        raise ParseError(f"{unit}: no clock gating note in synth.log")
    noted_gates = 0
    noted_gated = 0
    for line in gating_lines:
        match = NOTE_GATING.search(line)
        if not match:
            raise ParseError(f"{unit}: clock gating note not understood: {line.strip()}")
        noted_gates += int(match.group(2))
        noted_gated += int(match.group(3))

    # Count the gated flops and their gates from the register record. The notes are written
    # before duplicate registers merge, so a gate whose registers all merged into others is
    # noted but never built. Require the kept gates to be the clock gates of the cell report.
    gate_of = {}
    for line in (unit_dir / "registers.tsv").read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        columns = line.split("\t")
        if len(columns) != 6:
            raise ParseError(f"{unit}: register record line not understood: {line.strip()}")
        if columns[1] == "kept" and columns[5].startswith(GATED_PREFIX):
            gate_of[columns[0]] = columns[5][len(GATED_PREFIX):]
    gates = len(set(gate_of.values()))
    gated = len(gate_of)
    if gates > noted_gates or gated > noted_gated:
        raise ParseError(f"{unit}: {gates} clock gates kept but {noted_gates} noted")
    gate_cells = sum(int(match.group(1)) for match in map(GATE_CELL.match, cells.splitlines()) if match)
    if gate_cells != gates:
        raise ParseError(f"{unit}: {gates} clock gates kept but {gate_cells} in cells.txt")

    # Take the timing and size from the ideal-clock report
    row = {
        "unit": unit,
        "slack": float(field(r"^worst slack (-?[\d.]+)", results, "worst slack", unit)),
        "tns": float(field(r"^total negative slack (-?[\d.]+)", results, "total negative slack", unit)),
        "estimate": estimate,
        "headroom": headroom,
        "cells": int(field(r"^cells (\d+)", results, "cell count", unit)),
        "flops": int(field(r"^registers (\d+)", results, "register count", unit)),
        "area": float(field(r"^area ([\d.]+)", results, "area", unit)),
        "gates": gates,
        "gated": gated,
        "cpu": float(field(r"^cpu ([\d.]+) s", results, "CPU time", unit)),
    }

    # Count the macros by cell
    macros = {}
    for line in cells.splitlines():
        match = MACRO_CELL.match(line)
        if match:
            macros[match.group(2)] = macros.get(match.group(2), 0) + int(match.group(1))
    row["macros"] = ", ".join(f"{count} x {name}" for name, count in sorted(macros.items())) or "none"

    # Keep the worst paths of the layout estimate, one per pair of registers
    if not any(ENDPOINT.match(line) for line in endpoints.splitlines()):
        raise ParseError(f"{unit}: no endpoint in endpoints.txt")
    paths = []
    for line in estimate_paths.splitlines():
        match = ESTIMATE_PATH.match(line)
        if match:
            paths.append((float(match.group(3)), match.group(1), match.group(2)))
    if not paths:
        raise ParseError(f"{unit}: no path in estimate.txt")
    seen = set()
    row["paths"] = []
    for slack, start, end in sorted(paths):
        key = (BIT_INDEX.sub("[*]", start), BIT_INDEX.sub("[*]", end))
        if key not in seen:
            seen.add(key)
            row["paths"].append((slack, start, end))
    return row


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--paths", type=int, default=5)
    parser.add_argument("unit_dirs", nargs="+", type=Path)
    args = parser.parse_args()

    rows = []
    failed = []
    late = []
    for unit_dir in args.unit_dirs:
        try:
            row = read_unit(unit_dir)
        except (OSError, ParseError) as error:
            failed.append(f"{unit_dir.name}: {error}")
            print(f"synth summary: FAILED {unit_dir.name}: {error}")
            continue
        rows.append(row)
        print(f"synth summary: read {unit_dir.name}, slack {row['estimate']:.0f} ps")

        # Fail a unit whose layout estimate misses the clock
        if row["estimate"] < 0:
            late.append(f"{row['unit']}: misses the clock by {-row['estimate']:.0f} ps")
            print(f"synth summary: FAILED {row['unit']}: slack {row['estimate']:.0f} ps")

    header = ["unit", "slack ps", "speed headroom ps", "ideal slack ps", "ideal TNS ps", "cells", "flops", "gated flops", "clock gates", "area um2", "macros", "CPU s"]
    lines = [
        f"Synthesis at the slow corner, {CLOCK_PERIOD} ps clock",
        "slack: layout estimate (wires, port buffers), after area recovery, so a met unit sits near 0",
        "speed headroom: spare time of a build for speed (tight: none is noted)",
        "ideal: ideal clock, wires by fan-out",
        "gated flops: register bits behind a clock gate",
        "",
    ]
    table = [header]
    for row in rows:
        table.append([
            row["unit"],
            f"{row['estimate']:.0f}",
            row["headroom"],
            f"{row['slack']:.0f}",
            f"{row['tns']:.0f}",
            str(row["cells"]),
            str(row["flops"]),
            str(row["gated"]),
            str(row["gates"]),
            f"{row['area']:.1f}",
            row["macros"],
            f"{row['cpu']:.0f}",
        ])
    widths = [max(len(line[column]) for line in table) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    lines.append(rule)
    for index, line in enumerate(table):
        lines.append("  ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip())
        if index == 0:
            lines.append(rule)
    lines.append(rule)

    # List the worst endpoints of each unit
    for row in rows:
        lines += ["", f"{row['unit']} worst paths by the layout estimate (slack ps)", ""]
        for slack, start, end in row["paths"][: args.paths]:
            lines.append(f"  {slack:7.0f}  {start} -> {end}")

    if late:
        lines += ["", "Units with negative slack", ""] + [f"  {text}" for text in late]
    if failed:
        lines += ["", "Units without figures", ""] + [f"  {text}" for text in failed]
    args.out.write_text("\n".join(lines) + "\n")
    print(f"synth summary: {len(rows)} units in {args.out}, {len(late)} with negative slack, "
          f"{len(failed)} without figures")
    return 1 if failed or late else 0


if __name__ == "__main__":
    sys.exit(main())
