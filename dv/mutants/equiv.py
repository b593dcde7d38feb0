#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original module with eqy."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

import run

ROOT = pathlib.Path(__file__).resolve().parents[2]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--build", default=str(ROOT / "build" / "equiv"))
    args = parser.parse_args()

    row = next(r for r in run.load_rows() if r["id"] == args.id)

    source = ROOT / row["file"]
    module = re.search(r"^module\s+(\w+)", source.read_text(), re.M).group(1)
    work = pathlib.Path(args.build) / args.id
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    text = run.mutated(source, row)
    assert text is not None, "the line is gone from the file"
    mutant = work / source.name
    mutant.write_text(text)

    support = [ROOT / "rtl/pkg/gnl_pkg.sv"] + sorted((ROOT / "rtl/lib").glob("*.sv"))
    unit = [p for p in sorted(source.parent.glob("*.sv")) if p != source]
    gold = " ".join(str(p) for p in support + unit + [source])
    gate = " ".join(str(p) for p in support + unit + [mutant])
    (work / "equiv.eqy").write_text(f"""[gold]
read_slang -D SYNTHESIS --top {module} {gold}
prep -top {module}
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS --top {module} {gate}
prep -top {module}
memory_map
opt_clean

[strategy sat]
use sat
depth 10

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
""")
    proc = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, capture_output=True, text=True)
    log = proc.stdout + proc.stderr
    (work / "eqy.log").write_text(log)
    ok = proc.returncode == 0 and "Successfully proved designs equivalent" in log
    print(f"{args.id}: {'equivalent' if ok else 'not proved'} ({work / 'eqy.log'})")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
