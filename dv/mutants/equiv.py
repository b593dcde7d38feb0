#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original module, with eqy or with a miter under formal/."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

import run

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Each miter task must finish inside this, or the proof counts as not passed
MITER_TIMEOUT = 900


def eqy_proof(work, source, mutant, module):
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
    return ok, work / "eqy.log"


def miter_proof(work, proof, text, module):
    """Run the miter's prove and cover tasks against the mutant, renamed to <module>_mutant.

    The cover task shows that the miter's assumptions still let the mutated
    logic be reached, so a passing proof is not an empty one.
    """
    folder = ROOT / "formal" / proof
    mutant = work / f"{module}_mutant.sv"
    mutant.write_text(re.sub(rf"^module\s+{module}\b", f"module {module}_mutant", text, count=1, flags=re.M))

    # The template's files are relative to its folder
    lines = []
    section = None
    for line in (folder / f"{proof}.sby").read_text().splitlines():
        if line.startswith("["):
            section = line.strip()
        elif section == "[files]" and line.strip():
            line = str((folder / line.strip()).resolve())
        lines.append(line)
    lines.append(str(mutant))
    sby_file = work / f"{proof}.sby"
    sby_file.write_text("\n".join(lines) + "\n")

    ok = True
    log_path = work / "sby.log"
    with log_path.open("w") as log:
        for task in ("prove", "cover"):
            try:
                proc = subprocess.run(["sby", "-f", str(sby_file), task, "-d", str(work / task)],
                                      cwd=work, capture_output=True, text=True, timeout=MITER_TIMEOUT)
                out = proc.stdout + proc.stderr
                passed = proc.returncode == 0 and "DONE (PASS, rc=0)" in out
            except subprocess.TimeoutExpired:
                out = f"{task}: no answer within {MITER_TIMEOUT} s\n"
                passed = False
            log.write(out)
            ok = ok and passed
    return ok, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("id")
    parser.add_argument("--build", default=str(ROOT / "build" / "equiv"))
    args = parser.parse_args()

    row = next(r for r in run.load_rows() if r["id"] == args.id)
    proof = run.equivalent_ids().get(args.id)

    source = ROOT / row["file"]
    module = re.search(r"^module\s+(\w+)", source.read_text(), re.M).group(1)
    work = pathlib.Path(args.build).resolve() / args.id
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    text = run.mutated(source, row)
    assert text is not None, "the line is gone from the file"

    if proof:
        ok, log = miter_proof(work, proof, text, module)
    else:
        mutant = work / source.name
        mutant.write_text(text)
        ok, log = eqy_proof(work, source, mutant, module)
    print(f"{args.id}: {'equivalent' if ok else 'not proved'} ({log})")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
