#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to the mutant table."""
import argparse
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
HEADER = ("# Deliberate test bugs: each row is applied to a copy of the tree, never to the design.\n"
          "id\tunit\tfile\tline\tclass\told\tnew\ttest\twaiver\n")

# Fixed operator list, tried in this order of preference after the draw
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" + ", " - "),
    (" - ", " + "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("!", ""),
    ("~", ""),
]

SKIP = re.compile(
    r"^\s*(//|input|output|parameter|localparam|typedef|logic|import|module|"
    r"endmodule|function|endfunction|`|assert|assume|cover|\w+\s*:\s*assert)"
)
CONTROL = re.compile(r"\b(if|else|case|valid|ready|pop|push|state|credit|ack|stall|grant|busy|free)\b|_valid|_ready|_pop|_ack")


def candidate_lines(path):
    lines = path.read_text().splitlines()
    in_checks = False
    for number, text in enumerate(lines, start=1):
        if "ifndef SYNTHESIS" in text:
            in_checks = True
        if in_checks:
            if text.strip().startswith("`endif"):
                in_checks = False
            continue
        code = text.split("//")[0]
        # Leave out the reset condition, whose inversion every test sees at once
        if not code.strip() or SKIP.match(code) or "rst_ni" in code:
            continue
        ops = [(old, new) for old, new in OPERATORS if old in code and not (old == "!" and "!=" in code)]
        # Keep the non-blocking assignment out of the comparison operators
        ops = [(o, n) for o, n in ops if not (o == " < " and "<=" in code)]
        if ops:
            kind = "control" if CONTROL.search(code) else "data"
            yield number, text, kind, ops


def shuf_pick(items, count, seed):
    """Pick count items with shuf, seeded for a repeatable draw."""
    seed_file = pathlib.Path("/tmp") / f"alp_mutant_seed_{seed}"
    seed_file.write_bytes((str(seed) * 4096).encode())
    data = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input=data, capture_output=True, text=True, check=True,
    ).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw from one pool only, to keep the table's control share")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    root = pathlib.Path(__file__).resolve().parents[2]
    pools = {"control": [], "data": []}
    for name in args.files:
        path = root / name
        for number, text, kind, ops in candidate_lines(path):
            pools[kind].append((name, number, text, ops))

    control_count = (args.count + 1) // 2
    if args.kind:
        control_count = args.count if args.kind == "control" else 0
    picks = shuf_pick(pools["control"], min(control_count, len(pools["control"])), args.seed)
    picks = [("control",) + p for p in picks]
    data_picks = shuf_pick(pools["data"], min(args.count - len(picks), len(pools["data"])), args.seed + 1)
    picks += [("data",) + p for p in data_picks]

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = [line for line in TABLE.read_text().splitlines()
            if line and not line.startswith(("#", "id\t"))]
    # Number after the highest id, so a row that left the table never lends its id
    next_id = max((int(row.split("\t")[0][1:]) for row in rows), default=0) + 1
    with TABLE.open("a") as table:
        for kind, name, number, text, ops in picks:
            old, new = shuf_pick(ops, 1, args.seed + number)[0]
            mutated = text.replace(old, new, 1)
            table.write(f"M{next_id:02d}\t{args.unit}\t{name}\t{number}\t{kind}\t"
                        f"{text.strip()}\t{mutated.strip()}\t{args.test}\t-\n")
            print(f"drew M{next_id:02d} {name}:{number} ({kind}) {old!r} -> {new!r}")
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
