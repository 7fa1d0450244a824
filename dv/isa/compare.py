#!/usr/bin/env python3
"""Compare the ISA simulator's result table with the reference model's."""
import argparse
import sys

PTE_A = 0x40


def read_table(path):
    results = {}
    watches = {}
    with open(path, encoding="utf-8") as table:
        for line in table:
            words = line.split()
            if not words or not words[0].isdigit():
                continue
            index = int(words[0])
            if words[1] == "pte":
                watches.setdefault(index, []).append((int(words[2], 16), int(words[3], 16)))
            elif words[1] == "ok":
                results[index] = ("ok", int(words[2], 16))
            elif words[1] == "trap":
                results[index] = ("trap", int(words[2]), int(words[3], 16), int(words[4], 16))
            else:
                raise ValueError(f"{path}: unparsed line: {line.strip()}")
    return results, watches


def text(result):
    if result is None:
        return "no result"
    if result[0] == "ok":
        return f"landed at {result[1]:x}"
    return f"trap cause {result[1]} tval {result[2]:x} htval {result[3]:x}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("expected")
    parser.add_argument("actual")
    parser.add_argument("accesses")
    parser.add_argument("--show", type=int, default=40)
    args = parser.parse_args()

    expected, expected_watches = read_table(args.expected)
    actual, actual_watches = read_table(args.actual)
    with open(args.accesses, encoding="utf-8") as listing:
        described = {int(line.split()[0]): line.strip() for line in listing if line.strip()}

    # Compare every access the model predicted, none skipped
    differences = []
    speculative = 0
    for index in sorted(expected):
        reasons = []
        if actual.get(index) != expected[index]:
            reasons.append(f"model {text(expected[index])}, simulator {text(actual.get(index))}")
        want = expected_watches.get(index, [])
        got = dict(actual_watches.get(index, []))
        trapped = expected[index][0] == "trap" and actual.get(index) == expected[index]
        for addr, value in want:
            # Accept an A bit set speculatively by an access that traps, which Svadu allows
            if trapped and got.get(addr) == value | PTE_A and value & PTE_A == 0:
                speculative += 1
                continue
            if got.get(addr) != value:
                seen = "missing" if got.get(addr) is None else f"{got[addr]:x}"
                reasons.append(f"PTE {addr:x} model {value:x}, simulator {seen}")
        if reasons:
            differences.append((index, reasons))
    extra = sorted(set(actual) - set(expected))

    for index, reasons in differences[: args.show]:
        print(f"  differs: {described.get(index, index)}")
        for reason in reasons:
            print(f"      {reason}")
    if len(differences) > args.show:
        print(f"  ... and {len(differences) - args.show} more")
    if extra:
        print(f"  results for accesses the model did not predict: {extra[:10]}")
    print(f"  {len(expected)} accesses, {len(expected) - len(differences)} agree, "
          f"{len(differences)} differ, {speculative} speculative A updates accepted")
    return 1 if differences or extra or not expected else 0


if __name__ == "__main__":
    sys.exit(main())
