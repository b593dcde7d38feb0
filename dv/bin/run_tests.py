#!/usr/bin/env python3
"""Build and run the testbenches listed in dv/**/tests.txt and print a summary."""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

VERILATOR = [
    "verilator", "--binary", "--assert", "--timing", "-j", "2",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
    "--x-initial", "unique", "-O2",
]


def parse_manifest(path):
    tests = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = {}
        for token in shlex.split(line):
            if "=" not in token:
                sys.exit(f"{path}:{number}: expected key=value, got {token!r}")
            key, value = token.split("=", 1)
            fields[key] = value
        for key in ("name", "top", "filelist"):
            if key not in fields:
                sys.exit(f"{path}:{number}: missing {key}=")
        fields["manifest"] = str(path)
        fields["folder"] = str(path.parent.relative_to(ROOT))
        tests.append(fields)
    return tests


def known_failures(path=ROOT / "dv" / "known_failures.txt"):
    """Names listed in the known-failures file, one per line before its reason."""
    known = set()
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                known.add(line.split()[0])
    return known


def find_tests(selection, skip=(), only=()):
    tests = []
    for manifest in sorted(ROOT.glob("dv/**/tests.txt")):
        tests.extend(t for t in parse_manifest(manifest)
                     if t["folder"] not in skip and (not only or t["folder"] in only))
    names = [t["name"] for t in tests]
    dupes = {n for n in names if names.count(n) > 1}
    if dupes:
        sys.exit(f"duplicate test names: {sorted(dupes)}")
    if selection:
        wanted = set(selection)
        unknown = wanted - set(names)
        if unknown:
            sys.exit(f"unknown tests: {sorted(unknown)}")
        tests = [t for t in tests if t["name"] in wanted]
    return tests


def run(cmd, cwd, log, timeout):
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout)
        except subprocess.TimeoutExpired:
            out.write(f"timeout after {timeout} s\n")
            return 124
    return proc.returncode


def portable_flags(flags):
    """Keep the parameter and define options that every simulator takes."""
    return [f for f in shlex.split(flags) if f.startswith(("-G", "+define+", "-D"))]


def run_other(test, work, log, timeout, template):
    cmd = shlex.split(template.format(filelist=str(ROOT / test["filelist"]), top=test["top"]))
    cmd += portable_flags(test.get("vflags", "")) + shlex.split(test.get("plusargs", ""))
    return run(cmd, work, log, timeout)


def build_key(test, extra_defines, coverage):
    return (test["top"], test["filelist"], test.get("vflags", ""), tuple(extra_defines), coverage)


def build_dir(build_root, key):
    digest = hashlib.sha1(repr(key).encode()).hexdigest()[:12]
    return build_root / "_builds" / f"{key[0]}-{digest}"


def build_one(key, build_root, timeout):
    """Build one testbench binary, shared by every test with the same sources and flags."""
    top, filelist, vflags, defines, coverage = key
    work = build_dir(build_root, key)
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    log.write_text("")
    cmd = VERILATOR + ["--top-module", top, "-Mdir", str(work / "obj"), "-o", "sim",
                       "-F", str(ROOT / filelist)]
    cmd += shlex.split(vflags)
    cmd += [f"+define+{d}" for d in defines]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    return key, run(cmd, work, log, timeout) == 0


def script(text):
    """A gen= or check= command, with python3 and repository paths made absolute."""
    words = [sys.executable if w == "python3" else w for w in shlex.split(text)]
    return [str(ROOT / w) if w.startswith(("dv/", "tests/")) else w for w in words]


def verdict(test, work, log, rc, timeout):
    """A test passes on exit 0 with TEST PASSED and no TEST FAILED, and then its check."""
    text = log.read_text()
    ok = rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    if "check" in test and ok:
        ok = run(script(test["check"]), work, log, timeout) == 0
    return ok


def run_one(test, build_root, extra_defines, coverage, sim_cmd=None, builds=None):
    name = test["name"]
    work = build_root / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    log.write_text("")
    start = time.time()
    env_timeout = int(test.get("timeout", "1200"))

    if "gen" in test:
        if run(script(test["gen"]), work, log, env_timeout) != 0:
            return name, False, "generator failed", time.time() - start

    if sim_cmd:
        rc = run_other(test, work, log, env_timeout, sim_cmd)
        ok = verdict(test, work, log, rc, env_timeout)
        return name, ok, "" if ok else f"exit {rc}, see {log}", time.time() - start

    key = build_key(test, extra_defines, coverage)
    if not builds.get(key):
        return name, False, "build failed", time.time() - start
    shared = build_dir(build_root, key) / "obj"
    binary = shared / "sim"

    # Check scripts that start more runs of the binary find it at obj/sim
    link = work / "obj"
    if link.is_symlink():
        link.unlink()
    elif link.exists():
        shutil.rmtree(link)
    link.symlink_to(shared)

    sim = [str(binary)] + shlex.split(test.get("plusargs", ""))
    if coverage:
        sim += [f"+verilator+coverage+file+{work / 'coverage.dat'}"]
    rc = run(sim, work, log, env_timeout)
    ok = verdict(test, work, log, rc, env_timeout)
    reason = "" if ok else f"exit {rc}, see {log.relative_to(ROOT) if log.is_relative_to(ROOT) else log}"
    return name, ok, reason, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*")
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--plain-dir", action="append", default=[],
                        help="with --coverage, build the tests of DIR/tests.txt without counters")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--skip-dir", action="append", default=[],
                        help="leave out the tests listed in DIR/tests.txt, e.g. dv/stats")
    parser.add_argument("--only-dir", action="append", default=[],
                        help="run only the tests listed in DIR/tests.txt")
    parser.add_argument("--sim-cmd", default=os.environ.get("GNL_SIM_CMD"),
                        help="command template for another simulator, with {filelist} and {top}")
    parser.add_argument("--known-fail", default=str(ROOT / "dv" / "known_failures.txt"))
    args = parser.parse_args()

    tests = find_tests(args.tests, set(d.rstrip("/") for d in args.skip_dir),
                       set(d.rstrip("/") for d in args.only_dir))
    if args.list:
        for t in tests:
            print(t["name"])
        return 0
    if not tests:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    kf = pathlib.Path(args.known_fail)
    known = known_failures(kf)

    plain = {d.rstrip("/") for d in args.plain_dir}

    def counted(test):
        return args.coverage and test["folder"] not in plain

    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    results = []
    builds = {}
    if not args.sim_cmd:
        keys = sorted({build_key(t, args.define, counted(t)) for t in tests})
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
            for key, ok in pool.map(lambda k: build_one(k, build_root, 3600), keys):
                builds[key] = ok
                if not ok:
                    print(f"build failed: {key[0]} {key[2]}, see {build_dir(build_root, key) / 'build.log'}",
                          flush=True)
    # A build compiles with two jobs, but a simulation runs on one core
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, t, build_root, args.define, counted(t), args.sim_cmd, builds)
                   for t in tests]
        for fut in concurrent.futures.as_completed(futures):
            name, ok, reason, secs = fut.result()
            tag = "PASS" if ok else ("KNOWN-FAIL" if name in known else "FAIL")
            print(f"{tag:10s} {name:40s} {secs:7.1f} s {reason}", flush=True)
            results.append((name, ok))

    passed = sum(1 for _, ok in results if ok)
    failed = sum(1 for n, ok in results if not ok and n not in known)
    known_failed = sum(1 for n, ok in results if not ok and n in known)
    if known_failed:
        print(f"{known_failed} known failures listed in {kf.relative_to(ROOT)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
