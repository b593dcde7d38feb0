#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table and append them to mutants.tsv.

Lines are drawn with shuf from a fixed random source, per unit, half from
control logic and half from datapath logic. Each drawn line gets the first
operator of OPERATORS that applies to it. Existing rows are never changed;
a later draw only adds rows.
"""

import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttests\n"

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=(?!=)", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![<=])<(?![<=])", "<="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    (r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])&(?![&|])", "|"),
    (r"(?<![&|])\|(?![&|])", "&"),
    (r"\^", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|else|case|state\w*|\w*valid\w*|\w*ready\w*|\w*busy\w*|\w*done\w*|\w*start\w*|"
    r"\w*pending\w*|\w*full\w*|\w*empty\w*|\w*count\w*|\w*_en\w*|\w*enable\w*|\w*ack\w*|\w*req\w*)\b"
)


def candidate_lines(unit):
    lines = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_assert = True
            if in_assert:
                if stripped.startswith("`endif"):
                    in_assert = False
                continue
            if not stripped or stripped.startswith("//") or stripped.startswith("`"):
                continue
            if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|endmodule|"
                        r"genvar|function|endfunction|assert|cover|assume)\b", stripped):
                continue
            if mutate(stripped) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(stripped) else "data"
            lines.append((path.relative_to(ROOT), number, text, kind))
    return lines


def mutate(text):
    code = text.split("//", 1)[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def draw(items, count, seed):
    if not items:
        return []
    index_file = ROOT / "build" / "mutants" / f"draw-{seed}.txt"
    index_file.parent.mkdir(parents=True, exist_ok=True)
    index_file.write_text("\n".join(str(i) for i in range(len(items))) + "\n")
    random_file = index_file.with_suffix(".rand")
    random_file.write_bytes((f"gnl-mutants-{seed}-" * 65536).encode())
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={random_file}", str(index_file)],
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("units", nargs="+")
    parser.add_argument("--per-unit", type=int, default=3)
    parser.add_argument("--control", type=int, default=None,
                        help="control rows per unit, the rest are datapath rows")
    parser.add_argument("--tests", action="append", default=[],
                        help="unit=test1,test2 names the tests each unit's mutants run against")
    args = parser.parse_args()
    tests = dict(item.split("=", 1) for item in args.tests)

    rows = []
    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    next_id = max((int(r.split("\t")[0][1:]) for r in existing), default=0) + 1
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in existing}
    for unit in args.units:
        lines = [l for l in candidate_lines(unit) if (str(l[0]), str(l[1])) not in taken]
        control = [l for l in lines if l[3] == "control"]
        data = [l for l in lines if l[3] == "data"]
        n_control = (args.per_unit + 1) // 2 if args.control is None else args.control
        picked = draw(control, n_control, f"{unit}-control") + \
            draw(data, args.per_unit - n_control, f"{unit}-data")
        for path, number, text, kind in picked:
            new = mutate(text.strip())
            rows.append(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{text.strip()}\t{new}\t"
                        f"{tests.get(unit, '')}\n")
            next_id += 1
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    with TABLE.open("a") as table:
        table.writelines(rows)
    print(f"{len(rows)} rows added to {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
