#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL under Verilator."""

import argparse
import concurrent.futures
import os
import re
import shutil
import shlex
import subprocess
import sys
import threading
import time

TOP_DIR = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MEMORY = None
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
            # A line that must miss a target is judged by dv/run_tests.sh alone, because the
            # coverage build stops at its first error, before the testbench counts its errors
            if any(word.startswith("expect_miss=") for word in words[4:]):
                sys.exit(f"{path}:{number}: a line marked expect_miss is no coverage run")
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


def run_logged(command, log, timeout, cwd, append=False):
    """Run a command into a log, return its status (124 on a time-out)."""
    # Keep the compiler's own make out of make's job server, because the coverage runs beside it
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS")}
    with open(log, "a" if append else "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        handle.flush()
        try:
            return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd,
                                  env=env, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            handle.write(f"time-out after {timeout} s\n")
            return 124


def memory_gb():
    """Total memory of the machine in GB."""
    with open("/proc/meminfo") as handle:
        for line in handle:
            if line.startswith("MemTotal:"):
                return int(line.split()[1]) / (1024 * 1024)
    raise RuntimeError("no MemTotal in /proc/meminfo")


class MemoryPool:
    """Memory in GB that the builds and runs share.

    Requests are served by rank and then in the order they came, so that a compile or a run
    that waits goes ahead of a translation that came later.
    """

    def __init__(self, total):
        self.free = total
        self.queue = []
        self.count = 0
        self.condition = threading.Condition()

    def take(self, least, most, step, rank=0):
        """Wait until least GB are free, then take up to most GB in steps of step GB."""
        with self.condition:
            self.count += 1
            ticket = (rank, self.count)
            self.queue.append(ticket)
            self.condition.wait_for(lambda: min(self.queue) == ticket and self.free >= least)
            self.queue.remove(ticket)
            taken = least + step * int(min(most - least, self.free - least) // step)
            self.free -= taken
            self.condition.notify_all()
            return taken

    def give(self, amount):
        with self.condition:
            self.free += amount
            self.condition.notify_all()


def verilate(name, test, args):
    """Translate one testbench to C++ with coverage."""
    folder = os.path.join(args.build, "obj", name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    command = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert",
               "--coverage-line", "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", test["top"], "-Mdir", folder, "-o", "sim",
               "--output-split", "20000", "--output-groups", str(args.groups),
               "-CFLAGS", "-O0", "-CFLAGS", "-w",
               os.path.join(TOP_DIR, "dv/coverage/coverage.vlt"),
               "-f", os.path.join(TOP_DIR, test["filelist"])]
    command += test["defines"]
    asked = time.time()
    memory = MEMORY.take(args.verilate_memory, args.verilate_memory, 1, rank=1)
    start = time.time()
    try:
        status = run_logged(command, os.path.join(args.build, "logs", f"build-{name}.log"),
                            args.build_timeout, TOP_DIR)
    finally:
        MEMORY.give(memory)
    return status, time.time() - start, start - asked


def compile_build(name, test, args):
    """Compile the C++ of one testbench with as many jobs as memory allows when it starts."""
    folder = os.path.join(args.build, "obj", name)
    asked = time.time()
    memory = MEMORY.take(args.compile_memory, args.build_jobs * args.compile_memory,
                         args.compile_memory)
    start = time.time()
    jobs = round(memory / args.compile_memory)
    log = os.path.join(args.build, "logs", f"build-{name}.log")
    try:
        with open(log, "a") as handle:
            handle.write(f"coverage: compiling with {jobs} jobs\n")
        status = run_logged(["make", "-C", folder, "-f", f"V{test['top']}.mk", "-j", str(jobs)],
                            log, args.build_timeout, TOP_DIR, append=True)
    finally:
        MEMORY.give(memory)
    return status, time.time() - start, start - asked


def run(test, args):
    """Run one test from its build and keep its coverage data."""
    name = test["name"]
    binary = os.path.join(args.build, "obj", build_name(test), "sim")
    data = os.path.join(args.build, "data", f"{name}.dat")
    log = os.path.join(args.build, "logs", f"{name}.log")
    command = [binary, f"+verilator+seed+{test['seed']}", f"+verilator+coverage+file+{data}"]
    command += test["plusargs"]
    memory = MEMORY.take(args.run_memory, args.run_memory, 1)
    start = time.time()
    try:
        status = run_logged(command, log, args.run_timeout, TOP_DIR)
    finally:
        MEMORY.give(memory)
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
    parser.add_argument("--build-jobs", type=int, default=4,
                        help="most compile jobs of one build")
    parser.add_argument("--groups", type=int, default=8,
                        help="compile units of each kind (fast and slow) that the C++ is grouped into")
    parser.add_argument("--verilate-memory", type=float, default=4.0,
                        help="memory in GB that the translation of one testbench may need")
    parser.add_argument("--compile-memory", type=float, default=3.5,
                        help="memory in GB that one compile job may need")
    parser.add_argument("--run-memory", type=float, default=1.0,
                        help="memory in GB that one run may need")
    parser.add_argument("--slot-memory", type=float, default=1.25,
                        help="memory in GB kept for each job slot of make, beside the coverage")
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--run-timeout", type=int, default=1800)
    parser.add_argument("--target", type=float, default=90.0,
                        help="line and branch percentage under which the run fails (0 for a partial list)")
    parser.add_argument("--keep", action="store_true",
                        help="add to the coverage data of earlier runs instead of starting afresh")
    args = parser.parse_args()
    os.chdir(TOP_DIR)

    for folder in ("logs", "data", "obj"):
        os.makedirs(os.path.join(args.build, folder), exist_ok=True)
    if not args.keep:
        for old in os.listdir(os.path.join(args.build, "data")):
            os.remove(os.path.join(args.build, "data", old))
    tests = read_list(args.list)
    builds = {}
    for test in tests:
        builds.setdefault(build_name(test), test)
    report = ["Builds", f"  {'build':40} {'result':10} {'translate':>8} {'compile':>8} "
              f"{'waiting':>8}"]
    failed = []
    built = set()

    # Translate in list order, so the list names the largest testbenches first. The builds and
    # runs take no slot of make's job server and share the memory that the jobs in the slots
    # leave, with at most --jobs runs at once.
    global MEMORY
    budget = memory_gb() - args.jobs * args.slot_memory
    if budget < max(args.verilate_memory, args.compile_memory, args.run_memory):
        print(f"coverage: FAIL, {budget:.1f} GB left for the builds, too little for one step")
        return 1
    MEMORY = MemoryPool(budget)
    translations = max(1, int(budget // args.verilate_memory))
    print(f"coverage: {len(builds)} builds and {len(tests)} runs, builds in {budget:.1f} GB, "
          f"C++ in {args.groups} units of each kind", flush=True)

    def record_build(name, status, times, waited):
        verdict = "built" if status == 0 else f"FAILED (status {status})"
        print(f"coverage: build {name} {verdict}, translated in {times[0]:.0f} s, "
              f"compiled in {times[1]:.0f} s, {waited:.0f} s waiting for memory", flush=True)
        report.append(f"  {name:40} {verdict:10} {times[0]:6.0f} s {times[1]:6.0f} s "
                      f"{waited:6.0f} s")
        if status == 0:
            built.add(name)
        else:
            failed.append(f"build {name}")

    def record_run(result):
        name, passed, status, seconds = result
        verdict = "PASS" if passed else f"FAIL (status {status})"
        print(f"coverage: {verdict} {name} ({seconds:.0f} s)", flush=True)
        runs.append(f"  {name:40} {verdict:10} {seconds:6.0f} s")
        if not passed:
            failed.append(f"run {name}")

    # Translate, compile and run each build as soon as the step before it has finished
    runs = []
    translate_pool = concurrent.futures.ThreadPoolExecutor(translations)
    compile_pool = concurrent.futures.ThreadPoolExecutor(max(1, len(builds)))
    run_pool = concurrent.futures.ThreadPoolExecutor(args.jobs)
    pending = {}
    times = {}
    waits = {}
    for name, test in builds.items():
        pending[translate_pool.submit(verilate, name, test, args)] = ("translate", name)
    while pending:
        done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for future in done:
            step, name = pending.pop(future)
            if step == "run":
                record_run(future.result())
                continue
            status, seconds, waited = future.result()
            times.setdefault(name, []).append(seconds)
            waits[name] = waits.get(name, 0.0) + waited
            if step == "translate" and status == 0:
                pending[compile_pool.submit(compile_build, name, builds[name], args)] = \
                    ("compile", name)
                continue
            if status == 0 and not os.path.exists(os.path.join(args.build, "obj", name, "sim")):
                status = 1
            record_build(name, status, times[name] + [0.0] * (2 - len(times[name])), waits[name])
            if status == 0:
                for test in tests:
                    if build_name(test) == name:
                        pending[run_pool.submit(run, test, args)] = ("run", test["name"])
    for pool in (translate_pool, compile_pool, run_pool):
        pool.shutdown()
    report.append("Runs")
    report += runs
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
