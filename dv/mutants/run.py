#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from job_slots import JobSlots  # noqa: E402
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"


def load_tests(lists):
    """Each test's filelist, top, seed and arguments, and the target it must miss or None."""
    tests = {}
    lines = [line for path in lists for line in pathlib.Path(path).read_text().splitlines()]
    for line in lines:
        words = line.split()
        if words and not words[0].startswith("#"):
            marks = [word for word in words[1:] if word.startswith("expect_miss=")]
            rest = [word for word in words[1:] if not word.startswith("expect_miss=")]
            tests[words[0]] = (rest, marks[-1][len("expect_miss="):] if marks else None)
    return tests


def missed_alone(text, status, target):
    """The rule of dv/run_tests.sh for a line that must fail on one missed target."""
    lines = text.splitlines()
    misses = sum(1 for line in lines if f"target {target} missed:" in line)
    counted = [match.group(1) for match in
               (re.match(r"FAIL .*: (\d+) errors$", line) for line in lines) if match]
    reported = [match.group(1) for match in
                (re.match(r"simulator errors: (\d+)$", line) for line in lines) if match]
    return (status not in (0, 124) and not any(line.startswith("PASS") for line in lines)
            and misses > 0 and counted[-1:] == [str(misses)] and reported[-1:] == [str(misses)])


def run_mutant(row, tests, files, build, sim, slots):
    token = slots.take()
    try:
        return apply_and_run(row, tests, files, build, sim)
    finally:
        slots.give(token)


def apply_and_run(row, tests, files, build, sim):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    for name in files:
        target = work / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)

    # Replace the drawn line, which must still hold the old text
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row, "line gone"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    if row["test"] not in tests:
        return row, "test missing"
    words, target = tests[row["test"]]
    filelist, top, seed, *extra = words
    log = work / "mutant.log"
    env = dict(os.environ, SIM_BUILD_ONLY="1")
    built = subprocess.run([sim, str(log), str(work / filelist), top, seed, *extra],
                           cwd=work, env=env).returncode == 0
    if not built:
        return row, "does not build"
    try:
        status = subprocess.run([sim, str(log), str(work / filelist), top, seed, *extra],
                                cwd=work, timeout=900).returncode
    except subprocess.TimeoutExpired:
        return row, "time-out"
    text = log.read_text(errors="replace")
    if target is not None:
        passed = missed_alone(text, status, target)
    else:
        passed = status == 0 and "\nPASS" in "\n" + text and "\nFAIL" not in "\n" + text
    return row, "survived" if passed else "killed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--lists", nargs="+", required=True, help="test lists naming each row's test")
    args = parser.parse_args()
    sim = os.environ["SIM"]

    header, *body = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    keys = header.split("\t")
    rows = [dict(zip(keys, line.split("\t"))) for line in body if line.strip()]
    tests = load_tests(args.lists)
    files = subprocess.run(["git", "ls-files", "--cached", "--others", "--exclude-standard"],
                           cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    print(f"mutants: {len(rows)} rows, each a deliberate test bug applied to a copy")
    results = []
    slots = JobSlots()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_mutant, row, tests, files, build, sim, slots)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome = future.result()
            results.append((row, outcome))
            print(f"{row['id']} {row['file']}:{row['line']} {outcome}", flush=True)

    killed = sum(1 for _, o in results if o == "killed")
    waived = sum(1 for r, o in results if o == "survived" and r["waiver"] != "-")
    bad = [(r, o) for r, o in results if o != "killed" and not (o == "survived" and r["waiver"] != "-")]
    for row, outcome in sorted(bad, key=lambda item: item[0]["id"]):
        print(f"not killed: {row['id']} {outcome}: {row['old']} -> {row['new']}")
    print(f"{killed} killed, {waived} waived, {len(bad)} not killed")
    print(f"{killed + waived} passed, {len(bad)} failed")
    return 0 if not bad and waived <= 2 else 1


if __name__ == "__main__":
    sys.exit(main())
