#!/usr/bin/env python3
"""Build and run the testbenches listed in dv/**/tests.txt and print a summary."""

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

# A build runs make with two jobs, and the scheduler counts it as two cores
BUILD_CORES = 2
BUILD_TIMEOUT = 3600
DEFAULT_BUILD_CPU = 60.0
DEFAULT_TEST_CPU = 10.0

# The fast-path C++ is compiled at -O1 instead of Verilator's -Os. The
# default top-level testbench then compiled in half the CPU time and ran
# top_acq_search no slower. The slow path (construction and initial blocks)
# keeps Verilator's unoptimized default, because gcc at -O1 spent over ten
# minutes on one such file of the full-size testbench.
VERILATOR = [
    "verilator", "--binary", "--assert", "--timing", "-j", str(BUILD_CORES),
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
    "--x-initial", "unique", "-O2",
]
FAST_PATH = ["-MAKEFLAGS", "OPT_FAST=-O1"]

# A manifest line with opt=lto builds its testbench at -O2 with link-time
# optimization, for the trial harnesses and the default top-level testbench,
# whose runs take many times their build. Every assertion asks the runtime
# library's assertion control on every clock, and only across the link can gcc
# inline that call. One interference trial of tb_stats_fe then ran in half the
# CPU time, and top_track_one simulated in 108 CPU s against 128, for a top-level
# build of 224 CPU s against 105. The runtime library is compiled the same way,
# so these builds do not share its objects with the others.
LINK_TIME = ["-MAKEFLAGS", "OPT_FAST='-O2 -flto' OPT_GLOBAL='-O2 -flto'",
             "-LDFLAGS", f"-O2 -flto={BUILD_CORES}"]
OPTIMIZE = {"": FAST_PATH, "lto": LINK_TIME}


def verilator_cmd(opt=""):
    """The simulator's build command for a manifest's opt= value."""
    if opt not in OPTIMIZE:
        sys.exit(f"unknown opt={opt}, expected one of {sorted(OPTIMIZE)}")
    return VERILATOR + OPTIMIZE[opt]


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
        if fields.get("counters", "yes") not in ("yes", "no"):
            sys.exit(f"{path}:{number}: counters= takes yes or no")
        if fields.get("sim", "second") != "second":
            sys.exit(f"{path}:{number}: sim= takes only second")
        if fields.get("sim") and fields.get("counters") != "no":
            sys.exit(f"{path}:{number}: sim=second counts no coverage, so it needs counters=no")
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


class Usage:
    """Wall and CPU seconds spent by the commands of one build or test."""

    def __init__(self):
        self.wall = 0.0
        self.cpu = 0.0
        self.timed_out = False


def run(cmd, cwd, log, timeout, usage=None, env=None):
    """Run cmd into log and return its exit code, or 124 on a time-out.

    The command gets a process group of its own, so that a time-out also stops
    the simulations a check script started. Its CPU time, children included,
    is added to usage.
    """
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        start = time.time()
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                env=env, start_new_session=True)
        expired = threading.Event()

        def stop():
            expired.set()
            try:
                os.killpg(proc.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

        timer = threading.Timer(timeout, stop)
        timer.start()
        _, status, rusage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        if usage is not None:
            usage.wall += time.time() - start
            usage.cpu += rusage.ru_utime + rusage.ru_stime
        if expired.is_set():
            out.write(f"timeout after {timeout} s\n")
            if usage is not None:
                usage.timed_out = True
            return 124
    return proc.returncode


def portable_flags(flags):
    """Keep the parameter and define options that every simulator takes."""
    return [f for f in shlex.split(flags) if f.startswith(("-G", "+define+", "-D"))]


def run_other(test, work, log, timeout, template, usage, env=None):
    cmd = shlex.split(template.format(filelist=str(ROOT / test["filelist"]), top=test["top"]))
    cmd += portable_flags(test.get("vflags", "")) + shlex.split(test.get("plusargs", ""))
    return run(cmd, work, log, timeout, usage, env)


def build_key(test, extra_defines, coverage):
    return (test["top"], test["filelist"], test.get("vflags", ""), tuple(extra_defines), coverage,
            test.get("opt", ""))


def build_dir(build_root, key):
    digest = hashlib.sha1(repr(key).encode()).hexdigest()[:12]
    return build_root / "_builds" / f"{key[0]}-{digest}"


def build_env(build_root):
    """Compile through ccache where it is installed.

    The simulator's runtime library is then compiled once for all builds, and a
    mutant's build compiles only the files its fault changed. CCACHE_DIR, when
    set, lets several build folders share one cache.
    """
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(build_root / "ccache"))
        env["CCACHE_SLOPPINESS"] = "pch_defines,time_macros"
    return env


def build_one(key, build_root, timeout, usage):
    """Build one testbench binary, shared by every test with the same sources and flags."""
    top, filelist, vflags, defines, coverage, opt = key
    work = build_dir(build_root, key)
    work.mkdir(parents=True, exist_ok=True)
    log = work / "build.log"
    log.write_text("")
    # Sources are named from the repository root, so a mutant's copy generates
    # the same C++ as the tree itself and compiles only what its fault changed
    cmd = verilator_cmd(opt) + ["--top-module", top, "-Mdir", str(work / "obj"), "-o", "sim", "-F", filelist]
    cmd += shlex.split(vflags)
    cmd += [f"+define+{d}" for d in defines]
    if coverage:
        cmd += ["--coverage-line", "--coverage-user"]
    if run(cmd, ROOT, log, timeout, usage, build_env(build_root)) != 0:
        return False

    # Once sim is linked, the precompiled headers and objects (about 200 MB for
    # a top-level testbench) serve only a rebuild, which the compiler cache
    # serves as well, so they are removed to keep a whole run's disk small
    for pattern in ("*.gch", "*.o", "*.a"):
        for path in (work / "obj").glob(pattern):
            path.unlink()
    return True


def script(text):
    """A gen= or check= command, with python3 and repository paths made absolute."""
    words = [sys.executable if w == "python3" else w for w in shlex.split(text)]
    return [str(ROOT / w) if w.startswith(("dv/", "tests/")) else w for w in words]


def verdict(test, work, log, rc, timeout, usage, checked=True, env=None):
    """A test passes on exit 0 with TEST PASSED and no TEST FAILED, and then its check."""
    text = log.read_text()
    ok = rc == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    if "check" in test and ok and checked:
        ok = run(script(test["check"]), work, log, timeout, usage, env) == 0
    return ok


# Stands for the command of the second simulator where none is set
MISSING_SIM = "missing"

# Outputs kept by --tidy in the folder of a test that passed
TIDY_KEEP = ("coverage.dat",)
TIDY_LIMIT = 1 << 20


def tidy(work):
    """Remove a passed test's bulky outputs (sample files and traces), keeping its logs and counters."""
    for path in work.iterdir():
        if (path.is_file() and not path.is_symlink() and path.name not in TIDY_KEEP
                and path.suffix != ".log" and path.stat().st_size > TIDY_LIMIT):
            path.unlink()


def run_one(test, build_root, extra_defines, coverage, usage, sim_cmd=None, built=False, checked=True,
            timeout=None, cores=1, harness=None):
    name = test["name"]
    work = build_root / name
    work.mkdir(parents=True, exist_ok=True)
    log = work / "run.log"
    log.write_text("")
    if sim_cmd == MISSING_SIM:
        return False, "sim=second, and no command for the second simulator (GNL_SIM2_CMD) is set"
    env_timeout = timeout or int(test.get("timeout", "1200"))

    # Trial scripts run as many simulations at once as the test holds cores
    env = dict(os.environ, STATS_JOBS=str(cores), TRACK_JOBS=str(cores))
    if harness is not None:
        env["HARNESS_SIM"] = str(harness)

    if "gen" in test:
        if run(script(test["gen"]), work, log, env_timeout, usage, env) != 0:
            return False, "generator failed"

    if sim_cmd:
        rc = run_other(test, work, log, env_timeout, sim_cmd, usage, env)
        ok = verdict(test, work, log, rc, env_timeout, usage, checked, env)
        return ok, "" if ok else f"exit {rc}, see {log}"

    if not built:
        return False, "build failed"
    key = build_key(test, extra_defines, coverage)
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
    rc = run(sim, work, log, env_timeout, usage, env)
    ok = verdict(test, work, log, rc, env_timeout, usage, checked, env)
    reason = "" if ok else f"exit {rc}, see {log.relative_to(ROOT) if log.is_relative_to(ROOT) else log}"
    return ok, reason


class Task:
    """One build or one test, with the cores it holds and its expected wall time."""

    def __init__(self, kind, name, cores, seconds, action):
        self.kind = kind
        self.name = name
        self.cores = cores
        self.seconds = seconds
        self.action = action
        self.priority = seconds
        self.needs = []
        self.usage = Usage()


def time_rows(path):
    """The rows of an earlier run's record, by kind and name, if one was left."""
    rows = {}
    if path.exists():
        for line in path.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) == 5:
                rows[(fields[0], fields[1])] = line
    return rows


def read_times(path):
    """CPU seconds of each build and test from an earlier run."""
    return {key: float(line.split("\t")[3]) for key, line in time_rows(path).items()}


def write_times(path, tasks):
    """Add this run's figures to the record, keeping those of tasks it did not run."""
    rows = time_rows(path)
    for task in tasks:
        rows[(task.kind, task.name)] = (f"{task.kind}\t{task.name}\t{task.usage.wall:.1f}\t"
                                        f"{task.usage.cpu:.1f}\t{task.cores}")
    lines = ["kind\tname\twall_s\tcpu_s\tcores"] + [rows[k] for k in sorted(rows)]
    path.write_text("\n".join(lines) + "\n")


def schedule(tasks, jobs, report):
    """Run tasks on jobs cores, longest remaining chain first.

    A test waits for its builds. Whenever a core is free, the ready task whose
    own time plus the longest test behind it is largest starts next, so the
    long builds and the long trials begin early and the short tests fill the
    gaps. A task that needs more cores than are free still starts when at
    least one is free, rather than leaving cores idle until enough are.

    A trial that holds several cores keeps them busy only while its
    simulations run, and its scripts generate and analyse on one core between
    them. So one one-core test may run beside such a trial even when no core
    is free.
    """
    ready = [t for t in tasks if not t.needs]
    blocked = {}
    pending = {id(t): len(t.needs) for t in tasks}
    for task in tasks:
        for build in task.needs:
            blocked.setdefault(id(build), []).append(task)
    free = jobs
    running = {}

    def startable(task):
        if free > 0:
            return True
        return (free == 0 and task.kind == "test" and task.cores == 1
                and any(r.kind == "test" and r.cores > 1 for r in running.values()))

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs) + 1) as pool:
        while ready or running:
            ready.sort(key=lambda t: t.priority, reverse=True)
            while True:
                task = next((t for t in ready if startable(t)), None)
                if task is None:
                    break
                ready.remove(task)
                free -= task.cores
                running[pool.submit(task.action, task)] = task
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                task = running.pop(future)
                free += task.cores
                try:
                    result = future.result()
                except Exception as error:  # a harness fault fails its own task only
                    result = False if task.kind == "build" else (False, f"runner error: {error}")
                report(task, result)
                for waiting in blocked.pop(id(task), []):
                    pending[id(waiting)] -= 1
                    if pending[id(waiting)] == 0:
                        ready.append(waiting)


def in_turn(tasks, order, builds, report):
    """Run the tests one at a time in the given order and return the tasks that ran.

    A testbench is built when the first test that needs it comes up, so the
    tests after a failure cost nothing. A build that fails stops the run like
    a failing test. A test stopped by its wall-clock limit does not.
    """
    rank = {name: i for i, name in enumerate(order)}
    ran = []
    for task in sorted((t for t in tasks if t.kind == "test"), key=lambda t: rank.get(t.name, len(rank))):
        for build in task.needs:
            if build.key not in builds:
                ran.append(build)
                report(build, build.action(build))
        ran.append(task)
        result = task.action(task)
        report(task, result)
        if not result[0] and not task.usage.timed_out:
            break
    return ran


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("tests", nargs="*")
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--plain-dir", action="append", default=[],
                        help="with --coverage, build the tests of DIR/tests.txt without counters, "
                             "as those of any line with counters=no")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--skip-dir", action="append", default=[],
                        help="leave out the tests listed in DIR/tests.txt, e.g. dv/stats")
    parser.add_argument("--only-dir", action="append", default=[],
                        help="run only the tests listed in DIR/tests.txt")
    parser.add_argument("--sim-cmd", default=os.environ.get("GNL_SIM_CMD"),
                        help="command template for another simulator, with {filelist} and {top}")
    parser.add_argument("--second-sim-cmd", default=os.environ.get("GNL_SIM2_CMD"),
                        help="command template of the simulator that runs the lines with sim=second")
    parser.add_argument("--known-fail", default=str(ROOT / "dv" / "known_failures.txt"))
    parser.add_argument("--no-check", action="store_true",
                        help="stop after the simulation, for runs whose check needs another run's traces")
    parser.add_argument("--timeout", type=int, help="wall-clock limit of every test, in seconds")
    parser.add_argument("--tidy", action="store_true",
                        help="remove the outputs over 1 MiB of every test that passes, other than logs and counters")
    parser.add_argument("--until-fail", action="store_true",
                        help="run the named tests one at a time in the order given, building each testbench "
                             "when a test first needs it, and stop after the first test that fails other than "
                             "by its wall-clock limit")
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
        return args.coverage and test["folder"] not in plain and test.get("counters", "yes") == "yes"

    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    times_file = build_root / "times.tsv"
    earlier = read_times(times_file)
    results = []
    builds = {}
    tasks = []

    def report_build(task, ok):
        builds[task.key] = ok
        if not ok:
            print(f"build failed: {task.key[0]} {task.key[2]}, see {build_dir(build_root, task.key) / 'build.log'}",
                  flush=True)

    def report_test(task, result):
        ok, reason = result
        name = task.name
        if ok and args.tidy:
            tidy(build_root / name)
        if not ok and task.usage.timed_out:
            reason = f"timed out, {reason}"
        tag = "PASS" if ok else ("KNOWN-FAIL" if name in known else "FAIL")
        print(f"{tag:10s} {name:40s} {task.usage.wall:7.1f} s {task.usage.cpu:7.1f} cpu s {reason}", flush=True)
        results.append((name, ok))

    def report(task, result):
        (report_build if task.kind == "build" else report_test)(task, result)

    # A test line with harness=NAME also runs the testbench built for test NAME,
    # whose binary it finds in HARNESS_SIM
    every_test = {t["name"]: t for t in find_tests([])}
    for test in tests:
        if "harness" in test and test["harness"] not in every_test:
            sys.exit(f"{test['name']}: harness={test['harness']} names no test")

    def harness_key(test):
        return build_key(every_test[test["harness"]], args.define, counted(every_test[test["harness"]]))

    # Lines with sim=second run on the second simulator, which builds as it
    # runs, so they need no testbench build. Without its command they fail.
    def simulator(test):
        if args.sim_cmd:
            return args.sim_cmd
        if test.get("sim") == "second":
            return args.second_sim_cmd or MISSING_SIM
        return None

    # Expected CPU seconds come from the last run's record in this build folder,
    # else from the test's cpu= field, else a small default
    build_tasks = {}
    if not args.sim_cmd:
        keys = {build_key(t, args.define, counted(t)) for t in tests if not simulator(t)}
        keys |= {harness_key(t) for t in tests if "harness" in t}
        for key in sorted(keys):
            name = build_dir(build_root, key).name
            cpu = earlier.get(("build", name), DEFAULT_BUILD_CPU)
            task = Task("build", name, min(BUILD_CORES, args.jobs), cpu / BUILD_CORES,
                        lambda task: build_one(task.key, build_root, BUILD_TIMEOUT, task.usage))
            task.key = key
            build_tasks[key] = task
            tasks.append(task)

    for test in tests:
        cores = max(1, min(int(test.get("cores", "1")), args.jobs))
        cpu = earlier.get(("test", test["name"]), float(test.get("cpu", DEFAULT_TEST_CPU)))
        task = Task("test", test["name"], cores, cpu / cores,
                    lambda task, test=test: run_one(test, build_root, args.define, counted(test), task.usage,
                                                    simulator(test), all(builds.get(b.key) for b in task.needs)
                                                    if task.needs else False,
                                                    not args.no_check, args.timeout, task.cores,
                                                    build_dir(build_root, harness_key(test)) / "obj" / "sim"
                                                    if "harness" in test and not simulator(test) else None))
        if not simulator(test):
            task.needs = [build_tasks[build_key(test, args.define, counted(test))]]
            if "harness" in test:
                task.needs.append(build_tasks[harness_key(test)])
            for build in set(task.needs):
                build.priority = max(build.priority, build.seconds + task.seconds)
        tasks.append(task)

    if args.until_fail:
        tasks = in_turn(tasks, args.tests, builds, report)
    else:
        schedule(tasks, args.jobs, report)
    write_times(times_file, tasks)
    for kind in ("build", "test"):
        done = [t for t in tasks if t.kind == kind]
        if done:
            print(f"{len(done)} {kind}s, {sum(t.usage.cpu for t in done):.0f} CPU s in all")

    passed = sum(1 for _, ok in results if ok)
    failed = sum(1 for n, ok in results if not ok and n not in known)
    known_failed = sum(1 for n, ok in results if not ok and n in known)
    if known_failed:
        print(f"{known_failed} known failures listed in {kf.relative_to(ROOT)}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
