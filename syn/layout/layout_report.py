#!/usr/bin/env python3
# Unit layout results

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

CHECK_LINE = re.compile(r"^(setup_wns_ps|hold_wns_ps) (WC|BC) (-?[\d.]+|none)$")
COUNT_LINE = re.compile(r"^(signal_nets|unrouted_nets) (\d+)$")
AREA_LINE = re.compile(r"^core_area_um2 ([\d.]+)$")
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
ROUTE_DONE = "[INFO DRT-0198] Complete detail routing."
DESIGN_AREA = re.compile(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$")
WORST_SLACK = re.compile(r"^worst slack max (-?[\d.]+)$")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\.")
WALL_TIME = re.compile(r"^pnr: (\S+) ended after (\d+) s$")
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")
PORT_DELAY = re.compile(
    r"^set_(input|output)_delay\s+-?[\d.]+\s+-clock \[get_clocks \{clk\}\]\s+-(min|max)\s+-add_delay\s+"
    r"(?:-reference_pin \[get_pins \{([^}]*)\}\]\s+)?\[get_ports \{([^}]*)\}\]$"
)
LATENCY = re.compile(r"^\s*(-?[\d.]+)\s+(-?[\d.]+)\s+latency$")
BOUNDARY_SINK = re.compile(r"^(early|late)_sink (\S+) (-?[\d.]+)$")
HOLD_BUFFERS = re.compile(r"\[INFO RSZ-0032\] Inserted (\d+) hold buffers\.")
REPAIR_STAGES = ["4_1_cts.log", "5_1_grt.log"]
CORNERS = ["WC", "BC"]
SLACK_CHECKS = [("setup_wns_ps", "WC"), ("hold_wns_ps", "WC"), ("setup_wns_ps", "BC"), ("hold_wns_ps", "BC")]
CLOCK_PORT = "clk_i"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def read_checks(reports):
    # Read the figures that the final hook writes
    text = read(reports / "6_layout_checks.rpt")
    slack = {}
    counts = {}
    core_area = None
    for line in text.splitlines():
        line = line.strip()
        if not line:
            continue
        match = CHECK_LINE.match(line)
        if match:
            if match.group(3) == "none":
                raise ReportError(f"no constrained path for {match.group(1)} at {match.group(2)}")
            slack[(match.group(1), match.group(2))] = float(match.group(3))
            continue
        match = COUNT_LINE.match(line)
        if match:
            counts[match.group(1)] = int(match.group(2))
            continue
        match = AREA_LINE.match(line)
        if match:
            core_area = float(match.group(1))
            continue
        raise ReportError(f"6_layout_checks.rpt line not understood: {line}")
    for key in SLACK_CHECKS:
        if key not in slack:
            raise ReportError(f"6_layout_checks.rpt has no {key[0]} at {key[1]}")
    for key in ["signal_nets", "unrouted_nets"]:
        if key not in counts:
            raise ReportError(f"6_layout_checks.rpt has no {key}")
    if counts["signal_nets"] == 0:
        raise ReportError("6_layout_checks.rpt counts no signal nets")
    if core_area is None:
        raise ReportError("6_layout_checks.rpt has no core area")
    return slack, counts, core_area


def read_route(logs, reports):
    # Take the router's count after its last iteration
    log = read(logs / "5_2_route.log")
    if ROUTE_DONE not in log:
        raise ReportError("5_2_route.log does not say that detailed routing completed")
    tail = log[log.index(ROUTE_DONE):]
    before = ROUTE_VIOLATIONS.findall(log[: log.index(ROUTE_DONE)])
    if not before:
        raise ReportError("5_2_route.log has no violation count")
    violations = int(before[-1])

    # Require the violation report to agree with the count
    drc = read(reports / "5_route_drc.rpt")
    listed = sum(1 for line in drc.splitlines() if line.startswith("violation type:"))
    if violations == 0 and drc.strip():
        raise ReportError("5_route_drc.rpt lists violations but the router counted none")
    if violations > 0 and listed == 0:
        raise ReportError("router counted violations but 5_route_drc.rpt lists none")
    if "Design has unrouted nets" in tail:
        raise ReportError("5_2_route.log reports unrouted nets")
    return violations


def read_area(logs):
    # Take the last utilization figure of the final report
    log = read(logs / "6_report.log")
    figures = [DESIGN_AREA.match(line.strip()) for line in log.splitlines()]
    figures = [match for match in figures if match]
    if not figures:
        raise ReportError("6_report.log has no design area line")
    return float(figures[-1].group(1)), float(figures[-1].group(2))


def read_worst_setup(reports):
    # Read the flow's own worst setup slack over both corners
    text = read(reports / "6_finish.rpt")
    values = [WORST_SLACK.match(line.strip()) for line in text.splitlines()]
    values = [match for match in values if match]
    if len(values) != 1:
        raise ReportError(f"6_finish.rpt has {len(values)} worst slack lines, expected 1")
    return float(values[0].group(1))


def read_run_time(logs):
    # Add up the elapsed time of every stage
    total = 0.0
    stages = 0
    for log in sorted(logs.glob("*.log")):
        for line in log.read_text(errors="replace").splitlines():
            if not line.startswith("Elapsed time:"):
                continue
            match = ELAPSED.match(line)
            if not match:
                raise ReportError(f"{log.name}: elapsed time not understood: {line.strip()}")
            hours = int(match.group(1) or 0)
            total += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
            stages += 1
    if stages == 0:
        raise ReportError("no stage log gives an elapsed time")
    if not (logs / "6_report.log").is_file():
        raise ReportError("the final report stage has no log")
    return total


def read_wall_time(unit_dir, unit):
    # Take the wall time that make pnr appends to the flow log
    log = read(unit_dir / "flow.log")
    times = [WALL_TIME.match(line.strip()) for line in log.splitlines()]
    times = [match for match in times if match and match.group(1) == unit]
    if len(times) != 1:
        raise ReportError(f"flow.log has {len(times)} wall time lines for {unit}, expected 1")
    return int(times[0].group(2))


def port_bits(netlist, unit):
    # List every port bit of the unit from the routed netlist
    text = read(netlist)
    start = re.search(rf"^module {re.escape(unit)}\b", text, re.MULTILINE)
    if not start:
        raise ReportError(f"{netlist.name} has no module {unit}")
    body = text[start.end():]
    body = body[: body.index("endmodule")]
    bits = {}
    for line in body.splitlines():
        match = PORT_DECL.match(line)
        if not match:
            continue
        direction, high, low, name = match.groups()
        if high is None:
            bits[name] = direction
            continue
        step = 1 if int(high) >= int(low) else -1
        for index in range(int(low), int(high) + step, step):
            bits[f"{name}[{index}]"] = direction
    if not bits:
        raise ReportError(f"{netlist.name} declares no ports for {unit}")
    return bits


def read_boundary(reports):
    # Read the flop clock pins that the port budgets count from
    text = read(reports / "4_boundary.rpt")
    sinks = {}
    for line in text.splitlines():
        match = BOUNDARY_SINK.match(line.strip())
        if not match:
            raise ReportError(f"4_boundary.rpt line not understood: {line.strip()}")
        sinks[match.group(1)] = match.group(2)
    if set(sinks) != {"early", "late"}:
        raise ReportError("4_boundary.rpt does not name both flop clock pins")
    return sinks


def read_insertion(reports, stage):
    # Take the clock latency range of the rising edge at each corner
    insertion = {}
    for corner in CORNERS:
        name = f"{stage}_clock_latency_{corner}.rpt"
        ranges = [LATENCY.match(line.strip()) for line in read(reports / name).splitlines()]
        ranges = [match for match in ranges if match]
        if not ranges:
            raise ReportError(f"{name} has no latency line")
        insertion[corner] = (float(ranges[0].group(1)), float(ranges[0].group(2)))
    return insertion


def read_hold_buffers(logs):
    # Add up the hold buffers of every repair after the clock tree
    total = 0
    for name in REPAIR_STAGES:
        log = read(logs / name)
        total += sum(int(count) for count in HOLD_BUFFERS.findall(log))
    return total


def check_port_delays(results, unit, sinks):
    # Require a minimum and a maximum delay on every port but the clock, each
    # counted from the flop clock pin that the post-CTS hook chose
    bits = port_bits(results / "6_final.v", unit)
    sdc = read(results / "6_final.sdc")
    expected = {
        ("input", "max"): sinks["late"],
        ("input", "min"): sinks["early"],
        ("output", "max"): sinks["early"],
        ("output", "min"): sinks["late"],
    }
    seen = {}
    for line in sdc.splitlines():
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = PORT_DELAY.match(line.strip())
        if not match:
            raise ReportError(f"6_final.sdc line not understood: {line.strip()}")
        kind, bound, reference, ports = match.groups()
        if reference != expected[(kind, bound)]:
            raise ReportError(f"6_final.sdc counts a {bound} {kind} delay from {reference or 'the ideal edge'}")
        for port in ports.split():
            seen.setdefault(port, set()).add((kind, bound))
    missing = []
    for port, direction in sorted(bits.items()):
        if port == CLOCK_PORT:
            continue
        kind = "input" if direction == "input" else "output"
        needed = {(kind, "min"), (kind, "max")}
        if not needed <= seen.get(port, set()):
            missing.append(port)
    if CLOCK_PORT not in bits:
        raise ReportError(f"{unit} has no {CLOCK_PORT} port")
    return len(bits) - 1, missing


def report_unit(unit_dir):
    unit = unit_dir.name
    logs = unit_dir / "logs" / PLATFORM / unit / VARIANT
    reports = unit_dir / "reports" / PLATFORM / unit / VARIANT
    results = unit_dir / "results" / PLATFORM / unit / VARIANT

    slack, counts, core_area = read_checks(reports)
    violations = read_route(logs, reports)
    cell_area, utilization = read_area(logs)
    worst_setup = read_worst_setup(reports)
    stage_time = read_run_time(logs)
    wall_time = read_wall_time(unit_dir, unit)
    sinks = read_boundary(reports)
    tree = read_insertion(reports, 4)
    routed_tree = read_insertion(reports, 6)
    hold_buffers = read_hold_buffers(logs)
    ports, missing = check_port_delays(results, unit, sinks)

    # Check the hook's figures against the flow's own
    lowest_setup = min(slack[("setup_wns_ps", "WC")], slack[("setup_wns_ps", "BC")])
    if abs(lowest_setup - worst_setup) > 0.1:
        raise ReportError(f"worst setup slack {worst_setup} of 6_finish.rpt differs from the corners' {lowest_setup}")

    failures = []
    if counts["unrouted_nets"]:
        failures.append(f"{counts['unrouted_nets']} unrouted nets")
    if violations:
        failures.append(f"{violations} router DRC violations")
    for kind, corner in SLACK_CHECKS:
        if slack[(kind, corner)] < 0:
            failures.append(f"negative {kind.split('_')[0]} slack at {corner}")
    if missing:
        failures.append(f"{len(missing)} of {ports} ports lack a min or max delay ({', '.join(missing[:4])})")

    return {
        "unit": unit,
        "slack": slack,
        "unrouted": counts["unrouted_nets"],
        "violations": violations,
        "core_area": core_area,
        "cell_area": cell_area,
        "utilization": utilization,
        "stage_time": stage_time,
        "wall_time": wall_time,
        "tree": tree,
        "routed_tree": routed_tree,
        "hold_buffers": hold_buffers,
        "failures": failures,
    }


def span(insertion):
    return f"{insertion[0]:.0f}-{insertion[1]:.0f}"


def main():
    parser = argparse.ArgumentParser(description="one line of layout results per unit")
    parser.add_argument("--out", type=Path, help="also write the table here")
    parser.add_argument("unit_dirs", nargs="+", type=Path)
    args = parser.parse_args()

    header = (
        f"{'unit':16} {'setup WC ps':>11} {'hold WC ps':>11} {'setup BC ps':>11} {'hold BC ps':>11} "
        f"{'unrouted':>8} {'DRC':>5} "
        f"{'core um2':>9} {'cells um2':>9} {'util %':>6} {'stages s':>8} {'wall s':>7} {'hold bufs':>9} "
        f"{'CTS BC ps':>11} {'CTS WC ps':>11} {'route BC ps':>11} {'route WC ps':>11}  verdict"
    )
    lines = [header]
    failed = 0
    for unit_dir in args.unit_dirs:
        print(f"layout report: read {unit_dir.name}", file=sys.stderr)
        try:
            row = report_unit(unit_dir)
        except (ReportError, OSError, ValueError) as error:
            failed += 1
            lines.append(f"{unit_dir.name:16} FAILED: {error}")
            continue
        verdict = "pass" if not row["failures"] else "FAILED: " + "; ".join(row["failures"])
        if row["failures"]:
            failed += 1
        slack = " ".join(f"{row['slack'][key]:11.1f}" for key in SLACK_CHECKS)
        lines.append(
            f"{row['unit']:16} {slack} {row['unrouted']:8d} "
            f"{row['violations']:5d} {row['core_area']:9.0f} {row['cell_area']:9.0f} "
            f"{row['utilization']:6.0f} {row['stage_time']:8.0f} {row['wall_time']:7d} {row['hold_buffers']:9d} "
            f"{span(row['tree']['BC']):>11} {span(row['tree']['WC']):>11} "
            f"{span(row['routed_tree']['BC']):>11} {span(row['routed_tree']['WC']):>11}  {verdict}"
        )

    table = "\n".join(lines)
    print(table)
    if args.out:
        args.out.write_text(table + "\n")
    print(f"layout report: {len(args.unit_dirs) - failed} of {len(args.unit_dirs)} units pass", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
