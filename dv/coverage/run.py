#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL under Verilator."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time

TOP_DIR = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(TOP_DIR, "dv"))
from job_slots import JobSlots  # noqa: E402

SLOTS = JobSlots()
SECTIONS = ["Builds", "Runs", "Lines and branches", "Total", "Cover points", "Exclusions"]


def read_list(path):
    """Test lines of a list: name filelist top seed [+define+X=Y ...] [+plusarg ...]."""
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = shlex.split(line, comments=True)
            if not words:
                continue
            if len(words) < 4:
                sys.exit(f"{path}:{number}: expected name, file list, top and seed")
            name, filelist, top, seed = words[:4]
            defines = [word for word in words[4:] if word.startswith("+define+")]
            plusargs = [word for word in words[4:] if not word.startswith("+define+")]
            tests.append(dict(name=name, filelist=filelist, top=top, seed=seed,
                              defines=defines, plusargs=plusargs))
    return tests


def build_name(test):
    """One build per file list, top and defines."""
    stem = os.path.splitext(os.path.basename(test["filelist"]))[0]
    parts = [stem] + [re.sub(r"[^A-Za-z0-9]+", "_", word[len("+define+"):])
                      for word in test["defines"]]
    return "-".join(parts)


def run_logged(command, log, timeout, cwd, slots=1):
    """Run a command into a log in that many job slots, return its status (124 on a time-out)."""
    # Keep the compiler's own make out of the job server, because the slots are taken here
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}
    tokens = [SLOTS.take() for _ in range(slots)]
    try:
        with open(log, "w") as handle:
            handle.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
            handle.flush()
            try:
                return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                      env=env, timeout=timeout).returncode
            except subprocess.TimeoutExpired:
                handle.write(f"time-out after {timeout} s\n")
                return 124
    finally:
        for token in tokens:
            SLOTS.give(token)


def memory_gb():
    """Total memory of the machine in GB."""
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemTotal:"):
                return int(line.split()[1]) / (1024 * 1024)
    raise RuntimeError("no MemTotal in /proc/meminfo")


def build(name, test, args):
    """Verilate and compile one testbench with coverage."""
    folder = os.path.join(args.build, "obj", name)
    os.makedirs(folder, exist_ok=True)
    command = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
               "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", test["top"], "-Mdir", folder, "-o", "sim",
               "--output-split", "20000", "-j", str(args.build_jobs),
               "-CFLAGS", "-O0", "-CFLAGS", "-w",
               os.path.join(TOP_DIR, "dv/coverage/coverage.vlt"),
               "-f", os.path.join(TOP_DIR, test["filelist"])]
    command += test["defines"]
    start = time.time()
    status = run_logged(command, os.path.join(args.build, "logs", f"build-{name}.log"),
                        args.build_timeout, TOP_DIR, args.build_jobs)
    return name, status, time.time() - start


def run(test, args):
    """Run one test from its build and keep its coverage data."""
    name = test["name"]
    binary = os.path.join(args.build, "obj", build_name(test), "sim")
    data = os.path.join(args.build, "data", f"{name}.dat")
    log = os.path.join(args.build, "logs", f"{name}.log")
    command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}"]
    command += test["plusargs"]
    start = time.time()
    status = run_logged(command, log, args.run_timeout, TOP_DIR)
    with open(log) as handle:
        lines = handle.read().splitlines()
    passed = (status == 0 and any(line.startswith("PASS") for line in lines)
              and not any(line.startswith("FAIL") for line in lines)
              and os.path.exists(data))
    return name, passed, status, time.time() - start


def parse_info(path):
    """Per-file line and branch counts from an lcov file."""
    files = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = files.setdefault(os.path.relpath(line[3:], TOP_DIR),
                                           dict(lines={}, branches={}))
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                current["lines"][int(number)] = max(current["lines"].get(int(number), 0),
                                                    int(count))
            elif line.startswith("BRDA:") and current is not None:
                number, block, branch, count = line[5:].split(",")
                # Plain blocks are lines, not decisions
                if branch == "block":
                    continue
                key = (int(number), block, branch)
                hits = 0 if count == "-" else int(count)
                current["branches"][key] = current["branches"].get(key, 0) + hits
    return files


def parse_cover_points(path):
    """Cover properties and their counts, summed over every instance of their module."""
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = pattern.match(line.strip())
            if not match:
                continue
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:]
                          if "\x02" in item)
            if not fields.get("page", "").startswith("v_user"):
                continue
            module = fields["page"][len("v_user/"):].split("__")[0]
            name = f"{module}.{fields.get('o', '')}"
            points[name] = points.get(name, 0) + int(match.group(2))
    return points


def read_exclusions(path):
    """Each exclusion of the configuration file with the reason written above it."""
    exclusions = []
    reason = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("//"):
                reason.append(line[2:].strip())
            elif line.startswith("coverage_off"):
                exclusions.append((line, " ".join(reason)))
            elif not line:
                reason = []
    return exclusions


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default=os.path.join(TOP_DIR, "dv/coverage/coverage.list"))
    parser.add_argument("--build", default=os.path.join(TOP_DIR, "build/coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="compile jobs of one build, by default a quarter of --jobs")
    parser.add_argument("--build-memory", type=float, default=10.0,
                        help="memory in GB that one build may need at its peak")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--run-timeout", type=int, default=1800)
    parser.add_argument("--target", type=float, default=90.0,
                        help="line and branch percentage under which the run fails (0 for a partial list)")
    parser.add_argument("--keep", action="store_true",
                        help="add to the coverage data of earlier runs instead of starting afresh")
    args = parser.parse_args()
    os.chdir(TOP_DIR)
    if args.build_jobs <= 0:
        args.build_jobs = max(1, args.jobs // 4)

    for folder in ("logs", "data", "obj"):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)
    if not args.keep:
        for old in os.listdir(os.path.join(args.build, "data")):
            os.remove(os.path.join(args.build, "data", old))
    tests = read_list(args.list)
    builds = {}
    for test in tests:
        builds.setdefault(build_name(test), test)
    report = []
    failed = []

    # Build every testbench in list order, so the list names the largest first
    print(f"coverage: {len(builds)} builds, {len(tests)} runs", flush=True)
    workers = max(1, args.jobs // args.build_jobs)
    # Hold the builds to what memory allows. A large testbench peaks near 10 GB in the
    # Verilator process and its compile jobs together, and three at once thrash 23 GB.
    workers = min(workers, max(1, int(memory_gb() // args.build_memory)))
    print(f"coverage: up to {workers} builds at once", flush=True)
    report.append("Builds")
    built = set()
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        futures = [pool.submit(build, name, test, args) for name, test in builds.items()]
        for future in concurrent.futures.as_completed(futures):
            name, status, seconds = future.result()
            verdict = "built" if status == 0 else f"FAILED (status {status})"
            print(f"coverage: build {name} {verdict} in {seconds:.0f} s", flush=True)
            report.append(f"  {name:40} {verdict:10} {seconds:6.0f} s")
            if status == 0:
                built.add(name)
            else:
                failed.append(f"build {name}")

    # Run every test of a finished build
    report.append("Runs")
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run, test, args) for test in tests if build_name(test) in built]
        for future in concurrent.futures.as_completed(futures):
            name, passed, status, seconds = future.result()
            verdict = "PASS" if passed else f"FAIL (status {status})"
            print(f"coverage: {verdict} {name} ({seconds:.0f} s)", flush=True)
            report.append(f"  {name:40} {verdict:10} {seconds:6.0f} s")
            if not passed:
                failed.append(f"run {name}")
    for test in tests:
        if build_name(test) not in built:
            failed.append(f"run {test['name']} (no build)")

    # Merge the data and write it as lcov
    merged = os.path.join(args.build, "merged.dat")
    info = os.path.join(args.build, "merged.info")
    data = sorted(os.path.join(args.build, "data", name)
                  for name in os.listdir(os.path.join(args.build, "data")))
    if not data:
        print("coverage: FAIL, no coverage data was written")
        return 1
    for command in (["verilator_coverage", "-write", merged] + data,
                    ["verilator_coverage", "-write-info", info, merged]):
        if subprocess.run(command, cwd=TOP_DIR).returncode != 0:
            print(f"coverage: FAIL, {command[0]} {command[1]} failed")
            return 1

    # Lines and branches of every RTL file
    files = {name: counts for name, counts in parse_info(info).items()
             if name.startswith("rtl/")}
    report.append("Lines and branches")
    report.append(f"  {'file':32} {'lines':>15} {'branches':>15}")
    line_hit = line_total = branch_hit = branch_total = 0
    for name in sorted(files):
        lines = files[name]["lines"]
        branches = files[name]["branches"]
        hits = sum(1 for count in lines.values() if count > 0)
        taken = sum(1 for count in branches.values() if count > 0)
        line_hit += hits
        line_total += len(lines)
        branch_hit += taken
        branch_total += len(branches)
        report.append(f"  {name:32} {hits:5}/{len(lines):5} {percent(hits, len(lines)):5.1f}%"
                      f" {taken:5}/{len(branches):5} {percent(taken, len(branches)):5.1f}%")
    if not files:
        failed.append("no RTL file in the coverage data")
    report.append("Total")
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    for label, value in (("lines", line_percent), ("branches", branch_percent)):
        verdict = "MET" if value >= args.target else "MISSED"
        report.append(f"  {label}: {value:.1f}% against {args.target:.0f}%, {verdict}")
        if value < args.target:
            failed.append(f"{label} {value:.1f}% under the {args.target:.0f}% target")
    report.append(f"  {line_hit} of {line_total} lines, {branch_hit} of {branch_total} branches,"
                  f" {len(files)} files")

    # Cover points of the test plan
    points = parse_cover_points(merged)
    report.append("Cover points")
    hit = sum(1 for count in points.values() if count > 0)
    for name in sorted(points):
        verdict = "hit" if points[name] > 0 else "MISSED"
        report.append(f"  {verdict:6} {points[name]:8} {name}")
    report.append(f"  {hit} of {len(points)} cover points hit")
    if not points:
        failed.append("no cover point in the coverage data")

    # Exclusions with their reasons
    report.append("Exclusions")
    for rule, reason in read_exclusions(os.path.join(TOP_DIR, "dv/coverage/coverage.vlt")):
        report.append(f"  {rule}\n      {reason}")

    # Write the report and check that every section is there
    text = "\n".join(report) + "\n"
    with open(os.path.join(args.build, "report.txt"), "w") as handle:
        handle.write(text)
    print(text)
    missing = [section for section in SECTIONS if section not in report]
    failed += [f"report section {section} missing" for section in missing]
    if failed:
        print("coverage: FAIL: " + ", ".join(failed))
        return 1
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"cover points {hit} of {len(points)} hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
