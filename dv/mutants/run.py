#!/usr/bin/env python3
"""Apply each row of mutants.tsv to a copy of the tree and run its tests against it.

A mutant is killed when one of its tests fails in simulation (an assertion,
a self-check or the testbench's cycle watchdog). A mutant whose copy does not
build, or whose run hits the wall-clock limit, is counted as not killed.
A row's tests run one at a time, cheapest first by the last make test, and
the first kill ends the row.
Rows of units listed in waived.tsv with a reason are reported but not counted.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ACTIVE = ROOT / "dv" / "mutants" / "active_units.txt"
WAIVED = ROOT / "dv" / "mutants" / "waived.tsv"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"


def load_rows():
    rows = []
    lines = TABLE.read_text().splitlines()
    keys = lines[0].split("\t")
    for line in lines[1:]:
        if line.strip():
            rows.append(dict(zip(keys, line.split("\t"))))
    return rows


def equivalent_ids():
    """Rows listed as proved equivalent, with the proof each one names."""
    proofs = {}
    if EQUIVALENT.exists():
        for line in EQUIVALENT.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                proofs[words[0]] = words[1] if len(words) > 1 else None
    return proofs


def locate(text, row):
    """Find the drawn line, following it if edits above it moved it."""
    number = int(row["line"]) - 1
    matches = [i for i, line in enumerate(text) if line.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i - number))


def mutated(source, row):
    """The text of source with the row's fault applied, or None if its line is gone."""
    text = source.read_text().splitlines(keepends=True)
    number = locate(text, row)
    if number is None:
        return None
    indent = text[number][: len(text[number]) - len(text[number].lstrip())]
    text[number] = indent + row["new"] + "\n"
    return "".join(text)


def test_costs(times):
    """Expected CPU seconds of each test, from a test run's record, else its cpu= field."""
    sys.path.insert(0, str(ROOT / "dv" / "bin"))
    import run_tests
    costs = {t["name"]: float(t["cpu"]) for t in run_tests.find_tests([]) if "cpu" in t}
    costs.update({name: cpu for (kind, name), cpu in run_tests.read_times(times).items() if kind == "test"})
    return costs


def in_cost_order(tests, costs):
    """The row's tests, cheapest first, in table order where the cost is not known."""
    known = [costs.get(t) for t in tests]
    default = max([c for c in known if c is not None], default=0.0)
    return sorted(tests, key=lambda t: costs.get(t, default))


def run_mutant(row, build, costs):
    """Run one row in its own copy, keep the runner's output as ID.log, and remove the copy."""
    work = build / row["id"]
    try:
        return check_mutant(row, work, build, costs)
    finally:
        shutil.rmtree(work, ignore_errors=True)


def check_mutant(row, work, build, costs):
    if work.exists():
        shutil.rmtree(work)
    shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", ".git"))
    target = work / row["file"]
    text = mutated(target, row)
    if text is None:
        return row["id"], "stale", "the line is gone from the file"
    target.write_text(text)
    tests = in_cost_order([t for t in row["tests"].split(",") if t], costs)
    if not tests:
        return row["id"], "no-test", "no test named"
    # Rows on the loop engine's table name its assembler source, so the
    # copy's table is assembled again before the build
    table = subprocess.run([sys.executable, "dv/bin/gen_ucode.py"], cwd=work, capture_output=True, text=True)
    if table.returncode != 0:
        return row["id"], "build-error", "the mutant's micro-operation table does not assemble"
    # Counters on, as in make test, so the copy's build differs from the
    # tree's only where the fault is and the compiler cache serves the rest.
    # The tests run cheapest first, and the first kill ends the row.
    proc = subprocess.run([sys.executable, "dv/bin/run_tests.py", "--jobs", "2", "--coverage",
                           "--until-fail", "--build", str(work / "build"), *tests],
                          cwd=work, capture_output=True, text=True)
    out = proc.stdout
    (build / f"{row['id']}.log").write_text(out + proc.stderr)
    if "build failed" in out or "generator failed" in out:
        return row["id"], "build-error", "the mutant does not build"
    failing = [l for l in out.splitlines() if l.startswith("FAIL")]
    # A test stopped at its wall-clock limit proves nothing
    caught = [l.split()[1] for l in failing if "timed out" not in l]
    if proc.returncode != 0 and caught:
        return row["id"], "killed", ",".join(caught)
    if failing:
        return row["id"], "timeout", "a named test hit its wall-clock limit"
    if row["id"] in equivalent_ids():
        proof = subprocess.run([sys.executable, "dv/mutants/equiv.py", row["id"],
                                "--build", str(build / "equiv")], cwd=ROOT, capture_output=True, text=True)
        if proof.returncode == 0:
            return row["id"], "equivalent", "survived, proved equivalent to the original"
        return row["id"], "survived", "survived, and the equivalence proof did not pass"
    return row["id"], "survived", "every named test passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--times", help="times.tsv of a test run, for the order of each row's tests "
                                        "(by default that of make test beside the build folder)")
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()

    active = set(ACTIVE.read_text().split()) if ACTIVE.exists() else set()
    waived = {}
    if WAIVED.exists():
        for line in WAIVED.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, reason = line.split("\t", 1)
                waived[ident] = reason
    rows = [r for r in load_rows() if r["unit"] in active]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    costs = test_costs(pathlib.Path(args.times) if args.times else build.parent / "tests" / "times.tsv")

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, verdict, detail in pool.map(lambda r: run_mutant(r, build, costs), rows):
            if verdict in ("killed", "equivalent"):
                passed += 1
            elif ident in waived:
                print(f"waived: {ident}: {waived[ident]}")
                passed += 1
            else:
                failed += 1
            print(f"{ident:5s} {verdict:12s} {detail}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
