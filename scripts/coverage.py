#!/usr/bin/env python3
"""Run every test suite with coverage and report line and branch coverage of rtl/."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
EXCLUSIONS = REPO / "dv" / "coverage_exclusions.txt"
TEST_PLAN = REPO / "doc" / "verification.rst"
PACKAGE = REPO / "rtl" / "pkg" / "akm_pkg.sv"
TARGET = 90.0

RESULT_LINE = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+) seed (\d+)")
BUILD_FAIL_LINE = re.compile(r"^BUILD FAIL\s+(\S+)")
PROBLEM_LINE = re.compile(r"^ERROR (.*)")
TOTAL_LINE = re.compile(r"^test: (\d+) passed, (\d+) failed")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)\s*$")
COVER_LINE = re.compile(r"^cover (\S+) (\d+)\s*$")
SUMMARY_LINE = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+% \((\d+)/(\d+)\)")


class Point:
    def __init__(self, fields, count):
        self.fields = fields
        self.count = count

    @property
    def file(self):
        return self.fields.get("f", "")

    @property
    def line(self):
        return int(self.fields.get("l", "0"))

    @property
    def kind(self):
        return self.fields.get("t", "")

    @property
    def comment(self):
        return self.fields.get("o", "")

    def key(self):
        return (self.file, self.line, self.fields.get("n", ""), self.kind, self.comment)


def read_points(path):
    points = []
    for text in path.read_text(errors="replace").splitlines():
        if not text.startswith("C "):
            continue
        match = POINT_LINE.match(text)
        if not match:
            raise ValueError(f"{path}: unparsed line: {text[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            name, _, value = item.partition("\x02")
            fields[name] = value
        points.append(Point(fields, int(match.group(2))))
    return points


def write_points(path, points):
    order = ["f", "l", "n", "t", "page", "o", "S", "h"]
    with open(path, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for point in points:
            names = [n for n in order if n in point.fields]
            names += sorted(n for n in point.fields if n not in order)
            key = "".join(f"\x01{n}\x02{point.fields[n]}" for n in names)
            handle.write(f"C '{key}' {point.count}\n")


def merge_instances(points):
    """Sums the points of one source location over every instance and testbench."""
    merged = {}
    for point in points:
        key = point.key()
        if key in merged:
            merged[key].count += point.count
            continue
        fields = dict(point.fields)
        fields["h"] = fields.get("page", "").split("/")[-1]
        merged[key] = Point(fields, point.count)
    return list(merged.values())


def read_exclusions():
    """Returns (rules, problems); a rule is (number, glob, where, reason)."""
    rules = []
    problems = []
    if not EXCLUSIONS.is_file():
        return rules, [f"{EXCLUSIONS.relative_to(REPO)} is missing"]
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or not fields[2].strip():
            problems.append(f"coverage_exclusions.txt line {number} has no reason: {text}")
            continue
        glob, where, reason = fields
        if where.startswith("/"):
            if len(where) < 3 or not where.endswith("/"):
                problems.append(f"coverage_exclusions.txt line {number}: pattern must be /regex/")
                continue
            try:
                where = re.compile(where[1:-1])
            except re.error as error:
                problems.append(f"coverage_exclusions.txt line {number}: {error}")
                continue
        elif where != "*":
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", where)
            if not match:
                problems.append(f"coverage_exclusions.txt line {number}: '{where}' is not "
                                "*, a line, a range or /regex/")
                continue
            first = int(match.group(1))
            where = (first, int(match.group(2) or first))
        rules.append((number, glob, where, reason.strip()))
    return rules, problems


def excluded_by(point, rules, sources):
    for rule in rules:
        number, glob, where, _ = rule
        if not fnmatch.fnmatchcase(point.file, glob):
            continue
        if where == "*":
            return rule
        if isinstance(where, tuple):
            if where[0] <= point.line <= where[1]:
                return rule
            continue
        lines = sources.get(point.file)
        if lines is None:
            path = REPO / point.file
            lines = path.read_text(errors="replace").splitlines() if path.is_file() else []
            sources[point.file] = lines
        if 0 < point.line <= len(lines) and where.search(lines[point.line - 1]):
            return rule
    return None


def read_info(path):
    """Source lines and their counts per file from the tool's lcov export."""
    lines = defaultdict(dict)
    current = None
    for text in path.read_text(errors="replace").splitlines():
        if text.startswith("SF:"):
            current = text[3:]
        elif text.startswith("DA:") and current is not None:
            number, _, count = text[3:].partition(",")
            lines[current][int(number)] = int(count.split(",")[0])
    return lines


def plan_cover_points():
    """Names in the first column of the test plan's cover point table."""
    if not TEST_PLAN.is_file():
        return None
    lines = TEST_PLAN.read_text().splitlines()
    try:
        start = lines.index("Cover points")
    except ValueError:
        return None
    names = []
    in_first_cell = False
    for text in lines[start + 2:]:
        if re.match(r"^[=\-#~]{3,}$", text):
            break
        stripped = text.strip()
        if stripped.startswith("* - "):
            in_first_cell = True
            stripped = stripped[4:]
        elif stripped.startswith("- "):
            in_first_cell = False
        if in_first_cell:
            names += re.findall(r"``([^`]+)``", stripped)
    return names


def expand_cover_name(name, seen):
    """Expands a name ending in an enum prefix and * over that enum's literals."""
    if "*" not in name:
        return [name], False
    match = re.match(r"^(.*?)([A-Z][A-Z0-9]*_)\*$", name)
    if match and PACKAGE.is_file():
        literals = re.findall(rf"^\s*({match.group(2)}\w+)\s*=", PACKAGE.read_text(), re.M)
        if literals:
            return [match.group(1) + literal for literal in literals], False
    return sorted(n for n in seen if fnmatch.fnmatchcase(n, name)), True


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def shown(hit, total):
    if not total:
        return "     -          "
    # Rounded down, so a figure just under the target never prints as 90.0
    value = int(percent(hit, total) * 10) / 10
    return f"{value:5.1f}% {f'({hit}/{total})':>10}"


def run_suites(args, build_root, log_path):
    command = [sys.executable, str(REPO / "scripts" / "run_tests.py"), "--coverage",
               "--build-dir", str(build_root), "--jobs", str(args.jobs),
               "--build-timeout", str(args.build_timeout),
               "--test-timeout", str(args.test_timeout),
               "--suite", args.suite, "--tests", args.tests]
    if args.fast_opt:
        command.append(f"--fast-opt={args.fast_opt}")
    with open(log_path, "w") as handle:
        process = subprocess.Popen(command, cwd=REPO, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True)
        for text in process.stdout:
            sys.stdout.write(text)
            sys.stdout.flush()
            handle.write(text)
            handle.flush()
        return process.wait()


def source_state():
    def git(*words):
        result = subprocess.run(["git", *words], cwd=REPO, capture_output=True, text=True)
        return result.stdout.strip() if result.returncode == 0 else None
    head = git("rev-parse", "HEAD")
    if head is None:
        return "sources: not a git checkout"
    changed = git("status", "--porcelain", "--", "rtl", "dv")
    return f"sources: {head}" + (" with uncommitted changes under rtl/ or dv/" if changed else "")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build/cov")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build-timeout", type=int, default=3600)
    parser.add_argument("--test-timeout", type=int, default=3600)
    parser.add_argument("--suite", default="", help="passed on to run_tests.py")
    parser.add_argument("--tests", default="", help="passed on to run_tests.py")
    parser.add_argument("--fast-opt", default="", help="passed on to run_tests.py")
    mode = parser.add_mutually_exclusive_group()
    mode.add_argument("--report-only", action="store_true",
                      help="report on the data of the last run in --build-dir")
    mode.add_argument("--run-only", action="store_true",
                      help="run the tests with coverage and exit with the test runner's "
                           "verdict, leaving the report to a later --report-only")
    args = parser.parse_args()

    build_root = (REPO / args.build_dir).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    run_log = build_root / "run.log"
    problems = []
    notes = []

    # Simulation, with the sources it ran on kept beside its log
    state_file = build_root / "sources.txt"
    if not args.report_only:
        state = source_state()
        state_file.write_text(state + "\n")
        print(state, flush=True)
        status = run_suites(args, build_root, run_log)
        if args.run_only:
            return status
    state = state_file.read_text().strip() if state_file.is_file() else "sources: not recorded"
    if not run_log.is_file():
        print(f"ERROR {run_log} is missing, nothing was run")
        print("coverage: FAIL (no run)")
        return 1

    # Runs and their data files
    runs = []
    finished = False
    for text in run_log.read_text(errors="replace").splitlines():
        if match := RESULT_LINE.match(text):
            status, label, seed = match.groups()
            suite, _, test = label.rpartition("/")
            runs.append((status, suite, test, seed))
        elif match := BUILD_FAIL_LINE.match(text):
            problems.append(f"suite {match.group(1)} did not build, so its tests gave no coverage")
        elif match := PROBLEM_LINE.match(text):
            problems.append(f"test runner: {match.group(1)}")
        elif TOTAL_LINE.match(text):
            finished = True
    if not finished:
        problems.append("the test runner did not finish (no closing 'test:' line in run.log)")

    data_files = []
    cover_counts = defaultdict(int)
    for status, suite, test, seed in runs:
        data = build_root / suite / f"{test}_{seed}.dat"
        log = build_root / suite / f"{test}_{seed}.log"
        label = f"{suite}/{test} seed {seed}"
        if status == "FAIL":
            notes.append(f"test failed, its coverage is included: {label}")
        elif status == "KNOWN":
            notes.append(f"test failed as a listed known issue, its coverage is included: {label}")
        if data.is_file():
            data_files.append(data)
        else:
            problems.append(f"no coverage data from {label} (the run ended without writing it)")
        if log.is_file():
            for text in log.read_text(errors="replace").splitlines():
                if match := COVER_LINE.match(text):
                    cover_counts[match.group(1)] += int(match.group(2))

    if not data_files:
        for problem in problems:
            print(f"ERROR {problem}")
        print("coverage: FAIL (no coverage data)")
        return 1

    # Merge with the tool, then fold instances together per source location
    merged_path = build_root / "merged.dat"
    merge = subprocess.run(["verilator_coverage", "--write", str(merged_path),
                            *map(str, data_files)], cwd=REPO, capture_output=True, text=True)
    if merge.returncode != 0 or not merged_path.is_file():
        print(merge.stdout + merge.stderr)
        print("ERROR verilator_coverage could not merge the data files")
        print("coverage: FAIL (merge)")
        return 1
    try:
        points = read_points(merged_path)
    except ValueError as error:
        print(f"ERROR {error}")
        print("coverage: FAIL (unreadable data)")
        return 1

    user_points = merge_instances([p for p in points if p.kind == "user"])
    design = merge_instances([p for p in points if p.file.startswith("rtl/")
                              and p.kind in ("line", "branch")])

    # Exclusions
    rules, rule_problems = read_exclusions()
    problems += rule_problems
    sources = {}
    kept = []
    excluded = defaultdict(int)
    used = defaultdict(int)
    for point in design:
        rule = excluded_by(point, rules, sources)
        if rule is None:
            kept.append(point)
        else:
            excluded[point.file] += 1
            used[rule[0]] += 1
    for number, glob, where, _ in rules:
        if not used[number]:
            problems.append(f"coverage_exclusions.txt line {number} ({glob}) matches no point")

    design_path = build_root / "design.dat"
    write_points(design_path, sorted(kept, key=lambda p: p.key()))

    # The tool's own totals over the kept points
    summary = subprocess.run(["verilator_coverage", "--report", "summary", str(design_path)],
                             cwd=REPO, capture_output=True, text=True)
    tool = {}
    for text in summary.stdout.splitlines():
        if match := SUMMARY_LINE.match(text):
            tool[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    if summary.returncode != 0 or set(tool) != {"line", "branch"}:
        problems.append("verilator_coverage --report summary gave no line and branch figures")

    info_path = build_root / "design.info"
    info = subprocess.run(["verilator_coverage", "--write-info", str(info_path), str(design_path)],
                          cwd=REPO, capture_output=True, text=True)
    if info.returncode != 0 or not info_path.is_file():
        problems.append("verilator_coverage --write-info failed, so there are no line figures")
        source_lines = {}
    else:
        source_lines = read_info(info_path)

    annotate_dir = build_root / "annotate"
    annotate = subprocess.run(["verilator_coverage", "--annotate", str(annotate_dir),
                               "--annotate-min", "1", "--annotate-points", str(design_path)],
                              cwd=REPO, capture_output=True, text=True)
    if annotate.returncode != 0:
        problems.append("verilator_coverage --annotate failed")

    # Per file, lines from the source lines of the lcov export and branches from the points
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    misses = defaultdict(list)
    for name, counts in source_lines.items():
        figures = per_file[name]["line"]
        figures[1] += len(counts)
        figures[0] += sum(1 for count in counts.values() if count > 0)
        misses[name] += [(number, "line", "") for number, count in counts.items() if count == 0]
    for point in kept:
        if point.kind != "branch":
            continue
        figures = per_file[point.file]["branch"]
        figures[1] += 1
        if point.count > 0:
            figures[0] += 1
        else:
            misses[point.file].append((point.line, "branch", point.comment))

    report = [state]
    report.append(f"{'file':<44} {'lines':>17}  {'branches':>17}  excluded")
    totals = {"line": [0, 0], "branch": [0, 0]}
    units = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for name in sorted(per_file):
        figures = per_file[name]
        unit = name.split("/")[1] if name.count("/") > 1 else "rtl"
        for kind in totals:
            for index in (0, 1):
                totals[kind][index] += figures[kind][index]
                units[unit][kind][index] += figures[kind][index]
        report.append(f"{name:<44} {shown(*figures['line'])}  {shown(*figures['branch'])}"
                      f"  {excluded.get(name, 0):>8}")
    whole = sorted(set(excluded) - set(per_file))
    if whole:
        report.append(f"files excluded whole: {len(whole)} "
                      f"({sum(excluded[n] for n in whole)} points)")
    report.append("")
    for unit in sorted(units):
        report.append(f"unit {unit:<39} {shown(*units[unit]['line'])}  "
                      f"{shown(*units[unit]['branch'])}")

    if "branch" in tool and tool["branch"] != tuple(totals["branch"]):
        problems.append(f"branch totals disagree: {tuple(totals['branch'])} here, "
                        f"{tool['branch']} from verilator_coverage")

    with open(build_root / "misses.txt", "w") as handle:
        for name in sorted(n for n in misses if misses[n]):
            handle.write(f"{name}\n")
            lines = sources.get(name)
            if lines is None:
                path = REPO / name
                lines = path.read_text(errors="replace").splitlines() if path.is_file() else []
            for number, kind, comment in sorted(misses[name]):
                text = lines[number - 1].strip() if 0 < number <= len(lines) else ""
                handle.write(f"  {number:5d} {kind:<6} {comment:<10} {text}\n")

    # Cover points of the test plan and of cover properties and covergroups
    report.append("")
    plan = plan_cover_points()
    if not plan:
        problems.append("no cover point table found in doc/verification.rst")
    else:
        for name in plan:
            names, is_glob = expand_cover_name(name, cover_counts)
            if is_glob and not names:
                problems.append(f"test plan cover point {name} matched no cover line")
            for item in names:
                count = cover_counts.get(item, 0)
                report.append(f"cover {item:<38} {count:>10}")
                if count == 0:
                    problems.append(f"test plan cover point {item} never reached")
    for point in sorted(user_points, key=lambda p: p.key()):
        label = f"{point.file}:{point.line} {point.comment}"
        report.append(f"cover {label:<38} {point.count:>10}")
        if point.count == 0:
            problems.append(f"cover property {label} never reached")

    line_figure = percent(*totals["line"])
    branch_figure = percent(*totals["branch"])
    if line_figure < TARGET:
        problems.append(f"line coverage {line_figure:.2f}% is below {TARGET:.0f}%")
    if branch_figure < TARGET:
        problems.append(f"branch coverage {branch_figure:.2f}% is below {TARGET:.0f}%")

    report += [""] + [f"NOTE {note}" for note in notes]
    report += [f"ERROR {problem}" for problem in problems]
    report.append(f"data: {len(data_files)} runs merged into {merged_path}, misses in "
                  f"{build_root / 'misses.txt'}, annotated sources in {annotate_dir}")
    report.append(f"coverage: lines {int(line_figure * 10) / 10:.1f}%, "
                  f"branches {int(branch_figure * 10) / 10:.1f}% (target {TARGET:.0f}%)")
    text = "\n".join(report) + "\n"
    (build_root / "report.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
