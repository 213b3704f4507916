#!/usr/bin/env python3
"""Build every Verilator test suite under dv/ and run its tests."""

import argparse
import concurrent.futures
import fnmatch
import json
import os
import re
import shlex
import subprocess
import shutil
import signal
import sys
import tempfile
import threading
import time
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DV = REPO / "dv"
KNOWN_ISSUES = DV / "known_issues.txt"

VERILATOR_FLAGS = [
    "--binary",
    "--timing",
    "--assert",
    "-Wno-fatal",
    "--verilate-jobs", "2",
    "--x-assign", "unique",
    "--x-initial", "unique",
]

# A suite can add Verilator options in its own build.opts, one option and its
# value per line. These options would weaken the checks, so they are refused.
BUILD_OPTS = "build.opts"

# Options of a suite without its own build.opts. The test classes generate
# many small files, and each pays gcc start-up and the precompiled header load,
# so Verilator joins them into six compile units.
DEFAULT_BUILD_OPTS = ["--output-groups", "6"]
REFUSED_OPTS = ("--no-assert", "--x-assign", "--x-initial", "--no-timing")

# Generated files this large compile at -O0. Coroutines are never split, and the
# migration engine's test sequence is one coroutine of about 19 MB with
# coverage, which takes gcc far longer at -O1 than all other files together.
LARGE_FILES = REPO / "scripts" / "large_files.mk"

# Line and branch points, plus the testbenches' cover properties and covergroups
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# A failing assertion calls $stop, which ends the run before it writes its
# coverage. Coverage runs raise the error limit so that the test still runs to
# its end and exits with status 0, so only its error lines can fail it.
COVERAGE_RUN_ARGS = ["+verilator+error+limit+100000"]

# Build and run times of the last run in a build folder, so that the next run
# starts the longest builds and tests first
TIMES = "times.json"

# CPU seconds (user plus system) of every build and run of the last run
CPU_TIMES = "cpu.json"

# Times of one earlier run, for a build folder that has no record of its own
SEED_TIMES = DV / "test_times.txt"
SEED_HEADER = """\
# Build and run times in seconds of one coverage run, written from its
# times.json by scripts/run_tests.py --write-seed-times. A fresh build folder
# takes the order of its builds and runs from here, so that the longest
# start first. Nothing else depends on these figures.
"""

# Builds run in their own process groups, which a signal to the runner's group
# does not reach, so the runner stops them itself
ACTIVE_BUILDS = set()
JOB_SERVER_FOLDERS = []

PASS_LINE = re.compile(r"^\s*TEST PASSED\s*$")

# Verilator puts the simulation time in front of an assertion's message, and
# under the raised error limit a $stop leaves only an -Info line
ERROR_LINE = re.compile(r"^(\[[^\]]*\]\s*)?(%Error|%Fatal|ERROR)"
                        r"|^-Info: .*Verilog \$stop, ignored")
NOT_STARTED = "not started"

# <suite>/<test> <seeds, comma separated, or *> /<message pattern>/ <reason>
KNOWN_LINE = re.compile(r"^(\S+)\s+(\*|\d+(?:,\d+)*)\s+/(.+?)/\s+(\S.*)$")


def suite_id(path):
    return path.relative_to(DV).as_posix()


def find_suites():
    suites = []
    for tb_list in sorted(DV.rglob("tb.f")):
        folder = tb_list.parent
        if (folder / "tests.txt").is_file():
            suites.append(folder)
    return suites


def select_suites(suites, wanted):
    if not wanted:
        return suites, []
    chosen = []
    unmatched = []
    for item in wanted:
        target = (REPO / item).resolve()
        hits = [s for s in suites if s == target or target in s.parents]
        if not hits:
            unmatched.append(item)
        chosen.extend(h for h in hits if h not in chosen)
    return chosen, unmatched


def read_tests(folder):
    """Returns (tests, problems) where tests are (name, seed, plusargs)."""
    tests = []
    problems = []
    lines = (folder / "tests.txt").read_text().splitlines()
    for number, line in enumerate(lines, 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) < 2 or not fields[1].isdigit():
            problems.append(f"tests.txt line {number} is not '<test> <seed> [plusargs]': {line}")
            continue
        tests.append((fields[0], fields[1], fields[2:]))
    return tests, problems


def read_build_opts(folder):
    """Returns (options, problems) from the suite's build.opts, if it has one."""
    path = folder / BUILD_OPTS
    if not path.is_file():
        return list(DEFAULT_BUILD_OPTS), []
    options = []
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        try:
            words = shlex.split(text)
        except ValueError as error:
            problems.append(f"{BUILD_OPTS} line {number} does not parse ({error}): {line}")
            continue
        refused = [w for w in words if w.split("=", 1)[0] in REFUSED_OPTS]
        if refused:
            problems.append(f"{BUILD_OPTS} line {number} may not set {refused[0]}: {line}")
            continue
        options += words
    return options, problems


def read_known_issues():
    """Returns (known, problems), known mapping suite/test to a list of
    (seeds or None for every seed, message pattern, reason)."""
    known = {}
    problems = []
    if not KNOWN_ISSUES.is_file():
        problems.append(f"{KNOWN_ISSUES.relative_to(REPO)} is missing")
        return known, problems
    for number, line in enumerate(KNOWN_ISSUES.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = KNOWN_LINE.match(text)
        if not match:
            problems.append(f"known_issues.txt line {number} is not "
                            f"'<suite>/<test> <seeds> /<message>/ <reason>': {line}")
            continue
        key, seeds, pattern, reason = match.groups()
        try:
            pattern = re.compile(pattern)
        except re.error as error:
            problems.append(f"known_issues.txt line {number}: {error}")
            continue
        if key.startswith("dv/"):
            key = key[3:]
        seeds = None if seeds == "*" else set(seeds.split(","))
        known.setdefault(key, []).append((seeds, pattern, reason))
    return known, problems


def judge(entries, seed, outcome):
    """Returns the verdict word of one run, what to print after it and the
    reason of the known issue that excuses it or that it no longer shows.

    A listed run is excused only when it ended by itself and every error line
    it printed is the failure that its line names.
    """
    reason, problem, errors = outcome
    listed = [entry for entry in entries if entry[0] is None or seed in entry[0]]
    if reason is None:
        return "PASS", "", listed[0][2] if listed else ""
    if not listed:
        return "FAIL", reason, ""
    what = None
    for _, pattern, text in listed:
        matched = [line for line in errors if pattern.search(line)]
        other = [line for line in errors if not pattern.search(line)]
        if problem is None and matched and not other:
            return "KNOWN", matched[0][:160], text
        if what is None:
            parts = ([problem] if problem else []) + [line[:160] for line in other[:1]]
            what = ", ".join(parts or [reason])
            what += ", beside the listed failure" if matched else ", not the listed failure"
    return "FAIL", what, ""


def build_environment():
    """Compiles through ccache when it is installed, with one cache for all copies.

    The mutant runner sets CCACHE_DIR for the copies it builds in, so the
    baseline and every mutant of a suite share their unchanged objects.
    """
    environment = dict(os.environ)
    if shutil.which("ccache") is None:
        return environment, "ccache not found, every build compiles in full"
    environment["OBJCACHE"] = "ccache"
    environment.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    environment["CCACHE_BASEDIR"] = str(REPO)
    environment["CCACHE_NOHASHDIR"] = "1"
    environment.setdefault("CCACHE_MAXSIZE", "20G")
    return environment, f"ccache in {environment['CCACHE_DIR']}"


def available_cores():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


class CompileSlots:
    """A GNU make job server that every build of the run shares.

    Each worker of the pool keeps one core for itself, a build's make uses it
    for its first compile, and the remaining cores go to the job server. The
    longest build, which usually ends alone, can then take the cores that the
    finished suites leave.

    Verilator is never given --build-jobs, because that also groups the
    generated files into as many large ones of each kind, and with two the
    top-level testbench compiled on two cores at most.
    """

    def __init__(self, cores, jobs):
        self.folder = None
        self.tokens = max(0, cores - jobs)
        if self.tokens == 0:
            return
        self.folder = tempfile.mkdtemp(prefix="akm_jobs_")
        JOB_SERVER_FOLDERS.append(self.folder)
        self.fifo = os.path.join(self.folder, "fifo")
        os.mkfifo(self.fifo)
        # Held open for reading and writing, so no make ever sees the end
        self.handle = os.open(self.fifo, os.O_RDWR)
        os.write(self.handle, b"+" * self.tokens)

    def environment(self, environment):
        environment = dict(environment)
        # Variables of the calling make would reach the generated makefile
        environment.pop("MAKEFLAGS", None)
        environment.pop("MFLAGS", None)
        if self.folder:
            environment["MAKEFLAGS"] = f"-j{self.tokens + 1} --jobserver-auth=fifo:{self.fifo}"
        return environment

    def note(self):
        return f"{self.tokens} compile jobs shared beyond one per worker"

    def close(self):
        if self.folder:
            os.close(self.handle)
            shutil.rmtree(self.folder, ignore_errors=True)


def read_times(build_root):
    try:
        return json.loads((build_root / TIMES).read_text())
    except (OSError, ValueError):
        pass
    times = {}
    if SEED_TIMES.is_file():
        for line in SEED_TIMES.read_text().splitlines():
            fields = line.split(None, 1)
            if len(fields) == 2 and not line.startswith("#"):
                try:
                    times[fields[1]] = float(fields[0])
                except ValueError:
                    pass
    return times


def write_seed_times(build_root):
    path = build_root / TIMES
    try:
        times = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        print(f"ERROR no times to write from {path}: {error}")
        return 1
    lines = [f"{seconds:.1f} {key}" for key, seconds in sorted(times.items())]
    SEED_TIMES.write_text(SEED_HEADER + "\n".join(lines) + "\n")
    print(f"wrote {len(lines)} times from {path} to {SEED_TIMES.relative_to(REPO)}")
    return 0


def write_times(build_root, times):
    build_root.mkdir(parents=True, exist_ok=True)
    (build_root / TIMES).write_text(json.dumps(times, indent=1, sort_keys=True) + "\n")


def wait_for(process, timeout):
    """Returns (exit status, CPU seconds) of the process and the children it waited
    for, or (None, None) once the time-out has passed."""
    deadline = time.monotonic() + timeout
    pause = 0.05
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, usage.ru_utime + usage.ru_stime
        if time.monotonic() > deadline:
            return None, None
        time.sleep(pause)
        pause = min(1.0, pause * 2)


def reap(process):
    """Waits for a killed process and returns its CPU seconds."""
    _, status, usage = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    return usage.ru_utime + usage.ru_stime


def build_order(folders, times):
    """Longest build first. Without a record, suites with their own build options
    (the large testbenches) go first."""
    def weight(folder):
        recorded = times.get(f"build {suite_id(folder)}")
        if recorded is not None:
            return recorded
        return 1e6 if (folder / BUILD_OPTS).is_file() else 0.0
    return sorted(folders, key=weight, reverse=True)


def prebuilt_suite(folder, binary_root):
    """Takes a suite's testbench from an earlier build instead of building it."""
    out = binary_root / suite_id(folder)
    binary = out / "obj" / f"tb_{folder.name}"
    status = 0 if binary.is_file() else -3
    return folder, status, binary, out / "build.log", 0.0, 0.0


def build_suite(folder, build_root, timeout, coverage=False, options=(), environment=None,
                extra_flags=(), extra_sources=(), fast_opt=""):
    name = folder.name
    out = build_root / suite_id(folder)
    out.mkdir(parents=True, exist_ok=True)
    log = out / "build.log"
    binary = out / "obj" / f"tb_{name}"
    command = ["verilator", *VERILATOR_FLAGS,
               *(COVERAGE_FLAGS if coverage else []),
               *extra_flags,
               "-MAKEFLAGS", f"-f {LARGE_FILES}",
               *(["-MAKEFLAGS", f"OPT_FAST={fast_opt}"] if fast_opt else []),
               *options,
               "rtl/lint/verilator.vlt",
               *extra_sources,
               "-f", str((folder / "tb.f").relative_to(REPO)),
               "--top-module", f"tb_{name}",
               "-Mdir", str(out / "obj"),
               "-o", f"tb_{name}"]
    start = time.monotonic()
    cpu = 0.0
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        # Own process group, so that a time-out also stops make and the compilers
        try:
            process = subprocess.Popen(command, cwd=REPO, stdout=handle, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, env=environment,
                                       start_new_session=True)
        except FileNotFoundError:
            handle.write("verilator not found on PATH\n")
            status = -1
        else:
            ACTIVE_BUILDS.add(process.pid)
            try:
                status, cpu = wait_for(process, timeout)
                if status is None:
                    os.killpg(process.pid, signal.SIGKILL)
                    cpu = reap(process)
                    handle.write(f"build timed out after {timeout} s\n")
                    status = -2
            finally:
                ACTIVE_BUILDS.discard(process.pid)
    elapsed = time.monotonic() - start
    if status == 0 and not binary.is_file():
        status = -3
    return folder, status, binary, log, elapsed, cpu


def stop_builds(number, frame):
    for pid in list(ACTIVE_BUILDS):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    for folder in JOB_SERVER_FOLDERS:
        shutil.rmtree(folder, ignore_errors=True)
    signal.signal(number, signal.SIG_DFL)
    os.kill(os.getpid(), number)


def coverage_file(build_root, folder, test):
    return build_root / suite_id(folder) / f"{test[0]}_{test[1]}.dat"


def run_test(folder, binary, test, build_root, timeout, coverage=False, extra_plusargs=()):
    name, seed, plusargs = test
    out = build_root / suite_id(folder)
    out.mkdir(parents=True, exist_ok=True)
    log = out / f"{name}_{seed}.log"
    command = [str(binary), f"+TEST={name}", f"+verilator+seed+{seed}",
               "+verilator+rand+reset+2", *plusargs, *extra_plusargs]
    if coverage:
        data = coverage_file(build_root, folder, test)
        data.unlink(missing_ok=True)
        command += [f"+verilator+coverage+file+{data}", *COVERAGE_RUN_ARGS]
    start = time.monotonic()
    problem = None
    cpu = 0.0
    with open(log, "w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            process = subprocess.Popen(command, cwd=REPO, stdout=handle,
                                       stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
        except FileNotFoundError:
            problem = "binary missing"
        else:
            status, cpu = wait_for(process, timeout)
            if status is None:
                process.kill()
                cpu = reap(process)
                problem = f"timed out after {timeout} s"
            elif status != 0:
                problem = f"exit status {status}"
    elapsed = time.monotonic() - start
    passed_line = False
    errors = []
    for line in log.read_text(errors="replace").splitlines()[1:]:
        if PASS_LINE.match(line):
            passed_line = True
        if ERROR_LINE.match(line):
            errors.append(line.strip())
    reason = problem
    if reason is None and errors:
        reason = errors[0][:160]
    if reason is None and not passed_line:
        reason = "no TEST PASSED line"
    return (reason, problem, errors), log, elapsed, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--suite", default="", help="suite folders, comma or space separated")
    parser.add_argument("--tests", default="", help="test names or patterns, comma separated")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--test-timeout", type=int, default=1200)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and user coverage and write "
                             "<build-dir>/<suite>/<test>_<seed>.dat per run")
    parser.add_argument("--threads", type=int, default=0,
                        help="build with Verilator --threads N")
    parser.add_argument("--mutant-build", action="store_true",
                        help="build with Verilator -fno-inline -fno-dfg, so that a change "
                             "to one module changes only that module's generated files "
                             "(for mutant runs)")
    parser.add_argument("--fast-opt", default="",
                        help="gcc optimization of the generated fast files, for suites "
                             "whose build.opts do not set OPT_FAST (Verilator's default -Os)")
    parser.add_argument("--extra-source", action="append", default=[],
                        help="a further source file, read before each suite's tb.f "
                             "(the selector package of a guarded mutant build)")
    parser.add_argument("--binary-from", default="",
                        help="take each suite's testbench from this earlier build folder "
                             "instead of building it")
    parser.add_argument("--plusargs", default="",
                        help="plusargs added to every test's command line")
    parser.add_argument("--cores", type=int,
                        default=int(os.environ.get("TEST_CORES") or 0),
                        help="cores that the builds and tests of this run share "
                             "(default TEST_CORES from the environment, else all)")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="start no further test once one has failed, other than by a "
                             "time-out or as a listed known issue, and start the shortest "
                             "tests of the last run first (for mutant runs)")
    parser.add_argument("--write-seed-times", action="store_true",
                        help=f"write the times of the last run in --build-dir to "
                             f"{SEED_TIMES.relative_to(REPO)} and exit")
    args = parser.parse_args()
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, stop_builds)

    build_root = (REPO / args.build_dir).resolve()
    if args.write_seed_times:
        return write_seed_times(build_root)
    wanted_suites = [s for s in re.split(r"[,\s]+", args.suite) if s]
    wanted_tests = [t for t in re.split(r"[,\s]+", args.tests) if t]

    problems = []
    suites, unmatched = select_suites(find_suites(), wanted_suites)
    problems += [f"no suite under {item}" for item in unmatched]
    known, known_problems = read_known_issues()
    problems += known_problems

    # Tests per suite, after the name filter
    plan = {}
    options = {}
    for folder in suites:
        tests, suite_problems = read_tests(folder)
        problems += [f"{suite_id(folder)}: {p}" for p in suite_problems]
        options[folder], opts_problems = read_build_opts(folder)
        problems += [f"{suite_id(folder)}: {p}" for p in opts_problems]
        if wanted_tests:
            tests = [t for t in tests if any(fnmatch.fnmatchcase(t[0], w) for w in wanted_tests)]
        if tests:
            plan[folder] = tests

    if not plan:
        problems.append("no test selected")
    if args.threads < 0:
        problems.append(f"--threads {args.threads} is not a thread count")

    environment, cache_note = build_environment()
    slots = CompileSlots(args.cores if args.cores > 0 else available_cores(), max(1, args.jobs))
    environment = slots.environment(environment)
    extra_flags = []
    if args.threads > 0:
        extra_flags += ["--threads", str(args.threads)]
    # Inlined modules land in the shared split files, and the DFG temporaries are
    # numbered across modules, so one changed line would move the code of every
    # later file and defeat the compiler cache
    if args.mutant_build:
        extra_flags += ["-fno-inline", "-fno-dfg"]
    print(f"builds: {cache_note}, {slots.note()}"
          f"{f', --threads {args.threads}' if args.threads > 0 else ''}", flush=True)
    times = read_times(build_root)
    cpu_times = {}
    stop = threading.Event()

    def run_unless_stopped(folder, binary, test):
        if stop.is_set():
            return (NOT_STARTED, "", ""), None, 0.0
        outcome, log, elapsed, cpu = run_test(folder, binary, test, build_root,
                                              args.test_timeout, args.coverage,
                                              extra_plusargs)
        times[f"run {suite_id(folder)}/{test[0]} {test[1]}"] = round(elapsed, 1)
        cpu_times[f"run {suite_id(folder)}/{test[0]} {test[1]}"] = round(cpu, 1)
        entries = known.get(f"{suite_id(folder)}/{test[0]}", [])
        verdict = judge(entries, test[1], outcome)
        if args.stop_on_fail and verdict[0] == "FAIL" and not verdict[1].startswith("timed out"):
            stop.set()
        return verdict, log, elapsed

    def run_weight(folder, test):
        return times.get(f"run {suite_id(folder)}/{test[0]} {test[1]}", 0.0)

    extra_plusargs = shlex.split(args.plusargs)
    extra_sources = list(args.extra_source)
    binary_root = (REPO / args.binary_from).resolve() if args.binary_from else None

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        if binary_root:
            builds = [pool.submit(prebuilt_suite, f, binary_root) for f in plan]
        else:
            builds = [pool.submit(build_suite, f, build_root, args.build_timeout, args.coverage,
                                  options[f], environment, extra_flags, extra_sources,
                                  "" if any(o.startswith("OPT_FAST=") for o in options[f])
                                  else args.fast_opt)
                      for f in build_order(plan, times)]
        runs = []
        for future in concurrent.futures.as_completed(builds):
            folder, status, binary, log, elapsed, cpu = future.result()
            rel_log = os.path.relpath(log, REPO)
            if not binary_root:
                cpu_times[f"build {suite_id(folder)}"] = round(cpu, 1)
            if status != 0:
                print(f"BUILD FAIL  {suite_id(folder)} (status {status}, log {rel_log})", flush=True)
                for test in plan[folder]:
                    results.append((folder, test, ("FAIL", f"build failed, see {rel_log}", ""),
                                    None, 0.0))
                continue
            if binary_root:
                print(f"PREBUILT    {suite_id(folder)} ({os.path.relpath(binary, REPO)})",
                      flush=True)
            else:
                times[f"build {suite_id(folder)}"] = round(elapsed, 1)
                print(f"BUILD OK    {suite_id(folder)} ({elapsed:.0f} s, {cpu:.0f} CPU s)",
                      flush=True)
            # Longest tests of the last run first, so that the jobs end together. A
            # mutant run stops at its first failure, which the short tests reach soonest.
            for test in sorted(plan[folder], key=lambda t: run_weight(folder, t),
                               reverse=not args.stop_on_fail):
                runs.append((folder, test, pool.submit(run_unless_stopped, folder, binary, test)))
        for folder, test, future in runs:
            verdict, log, elapsed = future.result()
            results.append((folder, test, verdict, log, elapsed))
    slots.close()
    write_times(build_root, times)
    (build_root / CPU_TIMES).write_text(json.dumps(cpu_times, indent=1, sort_keys=True) + "\n")

    passed = failed = known_failed = known_passing = not_started = 0
    for folder, test, (word, text, listed), log, elapsed in sorted(
            results, key=lambda r: (suite_id(r[0]), r[1])):
        label = f"{suite_id(folder)}/{test[0]} seed {test[1]}"
        where = f", log {os.path.relpath(log, REPO)}" if log else ""
        if word is NOT_STARTED:
            not_started += 1
            print(f"SKIP  {label}: not started, an earlier test failed (--stop-on-fail)")
        elif word == "PASS" and listed:
            known_passing += 1
            print(f"PASS  {label} ({elapsed:.1f} s), known issue now passes")
        elif word == "PASS":
            passed += 1
            print(f"PASS  {label} ({elapsed:.1f} s)")
        elif word == "KNOWN":
            known_failed += 1
            print(f"KNOWN {label}: {text}{where} (listed: {listed})")
        else:
            failed += 1
            print(f"FAIL  {label}: {text}{where}")

    # CPU seconds per suite, the figure that scales to a machine with fewer cores
    for folder in sorted(plan, key=suite_id):
        name = suite_id(folder)
        build_cpu = cpu_times.get(f"build {name}", 0.0)
        # Nested suites share the prefix, so the test name must follow it directly
        run_cpu = [v for k, v in cpu_times.items()
                   if k.startswith(f"run {name}/") and "/" not in k[len(f"run {name}/"):]]
        print(f"cpu   {name}: build {build_cpu:.0f} s, {len(run_cpu)} runs {sum(run_cpu):.0f} s")
    print(f"cpu   total {sum(cpu_times.values()):.0f} s")

    for problem in problems:
        print(f"ERROR {problem}")
    failed += len(problems)

    print(f"known issues: {known_failed} failed as listed, {known_passing} now pass")
    skipped = f", {not_started} skipped" if args.stop_on_fail else ""
    print(f"test: {passed} passed, {failed} failed{skipped}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
