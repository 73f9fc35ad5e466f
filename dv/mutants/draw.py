#!/usr/bin/env python3
"""Draws mutant lines with shuf and appends them to the mutant table; rows already drawn stay."""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TABLE = ROOT / "dv/mutants/mutants.tsv"

# fixed operator list, tried in this order on the drawn line; the first that applies is used
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("plus-to-minus", r"(?<=\w|\)) \+ (?=\S)", " - "),
    ("minus-to-plus", r"(?<=\w|\)) - (?=\S)", " + "),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-invert", r"~(?=[\w(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("negate-if", r"if \((.*)\)\s*(begin)?\s*$", r"if (!(\1)) \2"),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|_req|_ack|busy|done|==|!=")


def candidates(path):
    lines = path.read_text().splitlines()
    in_assertions = False
    in_header = True
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if stripped.startswith("`endif"):
                in_assertions = False
            continue
        if in_header:
            if stripped.endswith(");") and not stripped.startswith("."):
                in_header = False
            continue
        if not stripped or stripped.startswith("//") or re.match(
                r"(logic|input|output|localparam|parameter|typedef|import|module|endmodule|end|begin|"
                r"always|else|default:|endcase|assign\s*$|function|endfunction|generate|endgenerate|"
                r"genvar|for \(|\)|\.|`)", stripped):
            continue
        for name, pattern, replacement in OPERATORS:
            if re.search(pattern, stripped):
                kind = "control" if CONTROL.search(stripped) else "data"
                yield number, text, name, pattern, replacement, kind
                break


def shuf(items, count, seed):
    if not items:
        return []
    keyed = "\n".join(f"{index}" for index in range(len(items)))
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1000000"], capture_output=True).stdout
    randfile = ROOT / "build/mutants/random"
    randfile.parent.mkdir(parents=True, exist_ok=True)
    randfile.write_bytes(source)
    chosen = subprocess.run(["shuf", "-n", str(count), f"--random-source={randfile}"], input=keyed,
                            capture_output=True, text=True, check=True).stdout.split()
    return [items[int(index)] for index in chosen]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--test-map", required=True, help="file with lines 'rtl/file.sv test-name'")
    parser.add_argument("files", nargs="+")
    options = parser.parse_args()

    tests = dict(line.split() for line in (ROOT / options.test_map).read_text().splitlines()
                 if line.strip() and not line.startswith("#"))
    rows = TABLE.read_text().splitlines() if TABLE.exists() else [
        "# deliberate test bugs: dv/mutants/run.py applies each row to a copy of rtl/, never to the design",
        "id\tfile\tline\toperator\told\tnew\ttest"]
    data = [row for row in rows if not row.startswith("#")][1:]
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in data}
    next_id = max((int(row.split("\t")[0][1:]) for row in data), default=0) + 1

    pools = {"control": [], "data": []}
    for file in options.files:
        for number, text, name, pattern, replacement, kind in candidates(ROOT / file):
            if (file, str(number)) not in taken:
                pools[kind].append((file, number, text, name, pattern, replacement))
    half = options.count // 2
    drawn = shuf(pools["control"], half, options.seed + "c") + shuf(pools["data"], options.count - half,
                                                                    options.seed + "d")
    for file, number, text, name, pattern, replacement in drawn:
        new = re.sub(pattern, replacement, text.strip(), count=1)
        rows.append("\t".join([f"M{next_id:02d}", file, str(number), name, text.strip(), new, tests[file]]))
        next_id += 1
    TABLE.write_text("\n".join(rows) + "\n")
    print(f"{len(drawn)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
