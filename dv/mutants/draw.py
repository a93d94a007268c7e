#!/usr/bin/env python3
"""Draw one-line RTL faults for mutation testing and append them to mutants.tsv.

Lines are drawn with shuf from the unit bodies listed on the command line, half
from control logic and half from datapath logic. Each drawn line gets the first
operator of a fixed list that applies to it. Rows already in the table are kept;
a later draw only adds rows.

usage: draw.py --seed N --count N UNIT:TEST [UNIT:TEST ...]
"""

import argparse
import os
import re
import subprocess
import sys

TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
HEADER = "id\tunit\tfile\tline\told\tnew\ttest\tstatus\n"

# Fixed operator list, tried in order; each is (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-one-to-minus-one", r"\+ 1'b1", "- 1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("plus-to-minus", r"(?<=[\w\)\]]) \+ (?=[\w\(])", " - "),
    ("minus-to-plus", r"(?<=[\w\)\]]) - (?=[\w\(])", " + "),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|req|gnt|last|busy|done|start)\b|_state|_valid|_ready|_req|_gnt|_last|_busy|_done")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|logic|localparam|parameter|typedef|input|output|import|module|endmodule|function|end|begin|\)|\(|`)")


def candidate_lines(path):
    out = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            body = text.split("//")[0].rstrip("\n")
            if not body.strip() or SKIP.match(body):
                continue
            for name, pattern, repl in OPERATORS:
                if re.search(pattern, body):
                    new = re.sub(pattern, repl, body, count=1)
                    if new != body:
                        out.append((number, body, new, bool(CONTROL.search(body))))
                        break
    return out


def shuf(items, seed, count):
    data = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = "/tmp/csd_mutant_seed_%d" % seed
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    picked = subprocess.run(["shuf", "-n", str(count), "--random-source=" + source],
                            input=data, capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in picked]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    existing = set()
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle.readlines()[1:]:
                fields = line.rstrip("\n").split("\t")
                rows.append(fields)
                existing.add((fields[2], fields[3]))

    control, data = [], []
    for spec in args.units:
        unit, test = spec.split(":")
        files = sorted(f for f in os.listdir("rtl")
                       if re.fullmatch(r"%s(_\w+)?\.sv" % unit, f) and not f.endswith("_chk.sv")
                       and not f.endswith("_pkg.sv"))
        for name in files:
            path = os.path.join("rtl", name)
            for number, old, new, is_control in candidate_lines(path):
                if (path, str(number)) in existing:
                    continue
                entry = (unit, path, number, old.strip(), new.strip(), test)
                (control if is_control else data).append(entry)

    half = args.count // 2
    picked = shuf(control, args.seed, half) + shuf(data, args.seed + 1, args.count - half)
    next_id = len(rows) + 1
    for unit, path, number, old, new, test in picked:
        rows.append(["M%02d" % next_id, unit, path, str(number), old, new, test, "drawn"])
        next_id += 1

    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print("%d rows in %s" % (len(rows), TABLE))


if __name__ == "__main__":
    sys.exit(main())
