#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv and run them on copies.

Lines are drawn with shuf from the RTL of the named units, or with --modules
from each named module file on its own draw. A line counts as
control when it assigns a state, next-state, handshake or counter signal (by
the CONTROL_NAME pattern below), or is an if/case condition inside an
always_ff or always_comb block. Every other eligible line is data. Blank and
comment-only lines, declarations, port connections and files of the package,
library and checkers are never drawn.

A run builds each suite once, from a copy in which every row of that suite is
put in behind a run-time selector (+MUTANT=<row number>), and runs each row's
tests on that build with its selector. A row whose line cannot be guarded is
built on its own from the same copy with its plain change.
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import random
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
MUTANT_DIR = REPO / "dv" / "mutants"
TABLE = MUTANT_DIR / "mutants.tsv"
ENABLED = MUTANT_DIR / "enabled_units.txt"
WAIVED = MUTANT_DIR / "waived.txt"
PENDING = MUTANT_DIR / "pending.txt"
RETIRED = MUTANT_DIR / "retired.txt"
EQUIVALENT = MUTANT_DIR / "equivalent"
COLUMNS = ["id", "file", "line", "old", "new", "class", "unit", "test"]
NOT_UNITS = {"pkg", "lib", "lint"}
MAX_WAIVED = 2

TABLE_HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py
# applies to a copy of rtl/ and dv/ under build/mutants/, never to the
# repository itself. The test column names the suite (or suite/test) below
# dv/ that must fail on the copy. Rows are only added by later draws, and a
# row leaves only when its line is gone or it does not build.
"""

CONTROL_NAME = re.compile(
    r"(state|next|valid|ready|fire|grant|advance|pointer|ptr|count|credit|busy|"
    r"pending|full|empty|stall|hold|replay|req|ack|done|start|enable|_en|_q|_d)",
    re.IGNORECASE)

DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|byte|int|integer|longint|shortint|"
    r"parameter|localparam|typedef|module|endmodule|interface|endinterface|modport|"
    r"package|endpackage|import|export|genvar|function|endfunction|task|endtask|"
    r"struct|union|enum|automatic|`|\.|\)|\(|[a-z_][a-z0-9_]*\s*::)",
    re.IGNORECASE)
SKIP_ONLY = re.compile(r"^\s*(begin|end|endcase|endgenerate|generate|else|default\s*:)?"
                       r"\s*(begin)?\s*(:\s*\w+)?\s*;?\s*$")
BLOCK_START = re.compile(r"\balways_(ff|comb|latch)\b|\balways\b")
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?([A-Za-z_][\w.\[\]:+\-']*)\s*(<=|=)(?!=)")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|unique\s+case|priority\s+case)\b")


def negate_if(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for position in range(start, len(code)):
        if code[position] == "(":
            depth += 1
        elif code[position] == ")":
            depth -= 1
            if depth == 0:
                inner = code[start + 1:position]
                return code[:start + 1] + "!(" + inner + ")" + code[position:]
    return None


def substitute(pattern, replacement):
    compiled = re.compile(pattern)

    def apply(code):
        new, count = compiled.subn(replacement, code, count=1)
        return new if count else None
    return apply


# Fixed operator list, each a name and a function from code to mutated code
OPERATORS = [
    ("eq_to_ne", substitute(r"==", "!=")),
    ("ne_to_eq", substitute(r"!=", "==")),
    ("and_to_or", substitute(r"&&", "||")),
    ("or_to_and", substitute(r"\|\|", "&&")),
    ("plus1_to_plus2", substitute(r"\+ 1\b(?!')", "+ 2")),
    ("inc_to_dec", substitute(r"\+ 1'b1\b", "- 1'b1")),
    ("dec_to_inc", substitute(r"- 1'b1\b", "+ 1'b1")),
    ("lt_to_le", substitute(r"(?<![<\-=])<(?![<=])", "<=")),
    ("gt_to_ge", substitute(r"(?<![>\-=])>(?![>=])", ">=")),
    ("ge_to_gt", substitute(r">=", ">")),
    ("one_to_zero", substitute(r"1'b1\b", "1'b0")),
    ("zero_to_one", substitute(r"1'b0\b", "1'b1")),
    ("fill0_to_fill1", substitute(r"'0\b", "'1")),
    ("drop_not", substitute(r"!(?=[\w(])", "")),
    ("drop_invert", substitute(r"~(?=[\w(])", "")),
    ("bitand_to_bitor", substitute(r"(?<![&])&(?![&=])", "|")),
    ("negate_if", negate_if),
]


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def read_table():
    rows = []
    if not TABLE.is_file():
        return rows
    for number, line in enumerate(TABLE.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"ERROR {TABLE.relative_to(REPO)} line {number}: "
                             f"expected {len(COLUMNS)} columns, found {len(fields)}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_rows(new_rows):
    if not TABLE.is_file():
        TABLE.write_text(TABLE_HEADER + "\t".join(COLUMNS) + "\n")
    with open(TABLE, "a") as handle:
        for row in new_rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def read_list(path):
    if not path.is_file():
        raise SystemExit(f"ERROR {path.relative_to(REPO)} is missing")
    entries = []
    for line in path.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text:
            entries.append(text)
    return entries


def unit_files(unit):
    folder = REPO / "rtl" / unit
    if unit in NOT_UNITS or not folder.is_dir():
        raise SystemExit(f"ERROR {unit} is not a unit folder under rtl/")
    files = []
    for path in sorted(folder.glob("*.sv")):
        if path.name.endswith("_chk.sv") or re.search(r"^\s*bind\b", path.read_text(), re.M):
            continue
        files.append(path)
    return files


def candidates(path):
    """Yields (line number, text, class) for every line that has a fault to apply."""
    in_block = False
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        code, _ = split_comment(text)
        if BLOCK_START.search(code):
            in_block = True
            depth = 0
        if in_block:
            depth += len(re.findall(r"\bbegin\b|\bcase\b|\bcasez\b", code))
            depth -= len(re.findall(r"\bend\b|\bendcase\b", code))
        block_line = in_block
        if in_block and depth <= 0 and not BLOCK_START.search(code):
            in_block = False

        if "\t" in text or not code.strip() or DECLARATION.match(code) or SKIP_ONLY.match(code):
            continue
        if re.match(r"^\s*(always|assert|assume|cover|property|sequence|for)\b", code):
            continue
        if not any(op(code) not in (None, code) for _, op in OPERATORS):
            continue

        assignment = ASSIGNMENT.match(code)
        control = bool(assignment and CONTROL_NAME.search(assignment.group(2)))
        if block_line and CONDITION.match(code):
            control = True
        yield number, text, "control" if control else "data"


def random_source(seed, path):
    """Writes a deterministic byte stream for shuf --random-source."""
    path.parent.mkdir(parents=True, exist_ok=True)
    chunks = []
    for counter in range(1 << 15):
        chunks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    path.write_bytes(b"".join(chunks))


def shuf_pick(items, count, source):
    if count <= 0 or not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return [line for line in result.stdout.splitlines() if line]


def module_file(module):
    for unit in sorted(p.name for p in (REPO / "rtl").iterdir() if p.is_dir()):
        if unit in NOT_UNITS:
            continue
        for path in unit_files(unit):
            if path.stem == module:
                return unit, path
    raise SystemExit(f"ERROR {module} is not a module file of a unit under rtl/")


def draw_pool(sources, count, control_share, seed, taken):
    """Draws count lines from the (unit, path) sources, control_share of them control."""
    pools = {"control": [], "data": []}
    lines = {}
    for unit, path in sources:
        rel = path.relative_to(REPO).as_posix()
        for number, text, kind in candidates(path):
            if (rel, str(number)) in taken:
                continue
            key = f"{rel}:{number}"
            pools[kind].append(key)
            lines[key] = (unit, text, kind)

    source = REPO / "build" / "mutants" / "random_source.bin"
    random_source(seed, source)

    want_control = round(count * control_share)
    chosen = shuf_pick(pools["control"], want_control, source)
    want_data = count - len(chosen)
    chosen += shuf_pick(pools["data"], want_data, source)
    if len(chosen) < count:
        spare = [k for k in pools["control"] if k not in chosen]
        chosen += shuf_pick(spare, count - len(chosen), source)
    if len(chosen) < count:
        print(f"only {len(chosen)} eligible lines for {count} mutants")
    return [(key,) + lines[key] for key in chosen]


def draw(args):
    units = [u for u in re.split(r"[,\s]+", args.units) if u]
    modules = [m for m in re.split(r"[,\s]+", args.modules) if m]
    if bool(units) == bool(modules):
        raise SystemExit("ERROR draw needs either --units or --modules")
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    # Ids of rows that left the table are never given out again
    used = [int(r["id"].lstrip("M")) for r in rows]
    used += [int(entry.split()[0].lstrip("M")) for entry in read_list(RETIRED)]
    next_id = 1 + max(used, default=0)

    # With --modules, count rows come from each module on its own draw
    seed = f"{args.seed}:{len(rows)}"
    if units:
        sources = [(unit, path) for unit in units for path in unit_files(unit)]
        chosen = draw_pool(sources, args.count, args.control_share, seed, taken)
    else:
        chosen = []
        for module in modules:
            chosen += draw_pool([module_file(module)], args.count, args.control_share,
                                f"{seed}:{module}", taken)

    new_rows = []
    for key, unit, text, kind in chosen:
        rel, number = key.rsplit(":", 1)
        code, comment = split_comment(text)
        picker = random.Random(f"{seed}:{key}")
        operators = [op for op in OPERATORS if op[1](code) not in (None, code)]
        name, operator = operators[picker.randrange(len(operators))]
        new_text = operator(code) + comment
        new_rows.append({"id": f"M{next_id:03d}", "file": rel, "line": number, "old": text,
                         "new": new_text, "class": kind, "unit": unit,
                         "test": f"unit/{unit}"})
        print(f"M{next_id:03d} {kind:7} {rel}:{number} {name}")
        next_id += 1
    write_rows(new_rows)
    print(f"drew {len(new_rows)} mutants into {TABLE.relative_to(REPO)}")
    return 0



# Guarded mutant builds. Every row of a suite whose line can be guarded goes
# into one copy of the tree, each behind a test of the selector that the
# plusarg +MUTANT=<number> sets, so that the suite's testbench is built once
# for all its rows. Selector 0, the default, selects no row.
SELECT_PACKAGE = "akm_mutant_select_pkg"
SELECT = f"{SELECT_PACKAGE}::selected"
SELECT_FILE = f"rtl/{SELECT_PACKAGE}.sv"
SELECT_TEXT = f"""\
// Generated by scripts/mutants.py into the copies of a guarded mutant build
package {SELECT_PACKAGE};
  function automatic int unsigned read_selected();
    int unsigned value;
    if (!$value$plusargs("MUTANT=%d", value)) begin
      value = 0;
    end
    return value;
  endfunction
  int unsigned selected = read_selected();
endpackage
"""

SIMPLE_STATEMENT = re.compile(
    r"^(\s*(?:end\s+)?(?:else\s+)?(?:\w+\s*:\s*)?)"
    r"([A-Za-z_][\w.\[\]:+\-' ]*?(?<![<>=!])(?:<=|=)(?!=)[^;]*;)\s*$")
CONTINUOUS = re.compile(r"^(\s*assign\s+[A-Za-z_][\w.\[\]:+\-' ]*?=(?!=)\s*)([^;]*)(;\s*)$")
STATEMENT_WORD = re.compile(r"\b(if|else|case|casez|begin|end|for|assign|unique|priority)\b")
GROUP_KEYWORD = re.compile(r"\b(if|case|casez|casex|inside)\s*$")
PRIMARY = re.compile(r"[A-Za-z_][\w]*(\s*(\.[A-Za-z_]\w*|\[[^\[\]]*\]))*")


def selector_number(row):
    return int(row["id"].lstrip("M"))


def balanced(text):
    depth = 0
    for character in text:
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
            if depth < 0:
                return False
    return depth == 0


def top_level_comma(text):
    depth = 0
    for character in text:
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
        elif character == "," and depth == 0:
            return True
    return False


def difference(old, new):
    """Returns (prefix length, old middle, new middle, suffix length)."""
    start = 0
    while start < min(len(old), len(new)) and old[start] == new[start]:
        start += 1
    end = 0
    while (end < min(len(old), len(new)) - start
           and old[len(old) - 1 - end] == new[len(new) - 1 - end]):
        end += 1
    return start, old[start:len(old) - end], new[start:len(new) - end], end


def ternary(number, new, old):
    return f"(({SELECT} == {number}) ? ({new}) : ({old}))"


def guard_expression(code, new_code, number):
    """Guards the smallest part of an expression line that holds the change, as
    (prefix, new part, old part, suffix), or None."""
    start, old_middle, new_middle, end = difference(code, new_code)
    if not balanced(old_middle) or not balanced(new_middle):
        return None

    # Innermost parenthesized expression around the change, not a call or a cast
    opens = []
    pairs = []
    for position, character in enumerate(code):
        if character == "(":
            opens.append(position)
        elif character == ")" and opens:
            pairs.append((opens.pop(), position))
    stop = len(code) - end
    around = [(left, right) for left, right in pairs if left < start and right >= stop]
    for left, right in sorted(around, key=lambda pair: pair[1] - pair[0]):
        before = code[:left].rstrip()
        if before.endswith("'") or (re.search(r"[\w$]$", before)
                                    and not GROUP_KEYWORD.search(before)):
            continue
        # The width of a size cast must stay constant
        if code[right + 1:right + 2] == "'":
            continue
        inner = code[left + 1:right]
        if top_level_comma(inner):
            continue
        new_right = right + len(new_code) - len(code)
        return (code[:left + 1], new_code[left + 1:new_right], inner, code[right:])

    # Whole right-hand side of a continuous assignment
    old_match = CONTINUOUS.match(code)
    new_match = CONTINUOUS.match(new_code)
    if (old_match and new_match and old_match.group(1) == new_match.group(1)
            and old_match.group(3) == new_match.group(3) and start >= len(old_match.group(1))):
        return (old_match.group(1), new_match.group(2), old_match.group(2), old_match.group(3))

    # A dropped unary operator in front of a primary
    if new_middle == "" and old_middle in ("!", "~"):
        primary = PRIMARY.match(code, start + 1)
        if primary and primary.end() <= stop + len(primary.group(0)):
            operand_end = primary.end()
            return (code[:start], code[start + 1:operand_end], code[start:operand_end],
                    code[operand_end:])
    return None


def procedural_lines(path_text):
    """Line numbers inside always blocks, by the same scan as the draw."""
    inside = set()
    in_block = False
    depth = 0
    for number, text in enumerate(path_text.splitlines(), 1):
        code, _ = split_comment(text)
        if BLOCK_START.search(code):
            in_block = True
            depth = 0
        if in_block:
            depth += len(re.findall(r"\bbegin\b|\bcase\b|\bcasez\b", code))
            depth -= len(re.findall(r"\bend\b|\bendcase\b", code))
            inside.add(number)
        if in_block and depth <= 0 and not BLOCK_START.search(code):
            in_block = False
    return inside


def statement_start(path_text, line):
    """True when the code line before the given one ends a statement or a header."""
    lines = path_text.splitlines()
    for index in range(line - 2, -1, -1):
        code = split_comment(lines[index])[0].strip()
        if code:
            return bool(re.search(r"(;|\bbegin(\s*:\s*\w+)?|\bend|\belse|:|\))$", code))
    return False


def guarded_line(row, path_text):
    """Returns the row's line in guarded form, or None where it cannot be guarded.

    The form is built from the row's own old and new text, and it is checked
    that choosing either side gives back exactly that text. An if on the
    selector is only put inside an always block, because a generate if
    needs a constant."""
    in_always = int(row["line"]) in procedural_lines(path_text)
    code, comment = split_comment(row["old"])
    new_code, new_comment = split_comment(row["new"])
    if comment != new_comment:
        return None
    number = selector_number(row)

    # One whole procedural statement becomes an if on the selector
    old_match = SIMPLE_STATEMENT.match(code)
    new_match = SIMPLE_STATEMENT.match(new_code)
    if (in_always and old_match and new_match and old_match.group(1) == new_match.group(1)
            and statement_start(path_text, int(row["line"]))
            and not STATEMENT_WORD.search(old_match.group(2))
            and not STATEMENT_WORD.search(new_match.group(2))
            and old_match.group(2).count(";") == 1 and new_match.group(2).count(";") == 1):
        prefix = old_match.group(1)
        old_statement = old_match.group(2)
        new_statement = new_match.group(2)
        guarded = (f"{prefix}if ({SELECT} == {number}) begin {new_statement} end "
                   f"else begin {old_statement} end")
        if prefix + new_statement != new_code.rstrip() or prefix + old_statement != code.rstrip():
            return None
        return guarded + comment

    # Mixed signedness in a conditional would change the unmutated side
    if re.search(r"(?<!un)signed\b", path_text):
        return None
    parts = guard_expression(code, new_code, number)
    if parts is None:
        return None
    prefix, new_part, old_part, suffix = parts
    if not in_always and re.search(r"\b(if|case)\b", code):
        return None
    if prefix + new_part + suffix != new_code or prefix + old_part + suffix != code:
        return None
    return prefix + ternary(number, new_part, old_part) + suffix + comment


def parse_runner(output):
    """Returns (passed, failed, build_failed, timeouts) from run_tests.py output."""
    passed = failed = -1
    build_failed = "BUILD FAIL" in output
    failing = [line for line in output.splitlines() if line.startswith(("FAIL ", "ERROR "))]
    timeouts = bool(failing) and all("timed out" in line for line in failing)
    match = re.search(r"^test: (\d+) passed, (\d+) failed(, \d+ skipped)?$", output, re.M)
    if match:
        passed, failed = int(match.group(1)), int(match.group(2))
    return passed, failed, build_failed, timeouts


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for folder in ("rtl", "dv", "scripts"):
        shutil.copytree(REPO / folder, target / folder)


def split_test(test):
    """Returns (suite, test name) of a row's test column, the name empty for a whole suite."""
    if (REPO / "dv" / test / "tests.txt").is_file():
        return test, ""
    suite, _, name = test.rpartition("/")
    return suite, name


BUILD_TIMEOUT = 1800
FAST_OPT = ""


def run_target(copy, test, stop_on_fail=False, names=None, build_dir="build/test",
               extra=(), mutant_build=True, log_name="run.log"):
    suite, name = split_test(test)
    if names is not None:
        name = ",".join(sorted(names))
    command = [sys.executable, "scripts/run_tests.py", "--jobs", "1",
               "--build-dir", build_dir, "--suite", f"dv/{suite}",
               "--build-timeout", str(BUILD_TIMEOUT), *extra]
    if mutant_build:
        command.append("--mutant-build")
    if FAST_OPT:
        command.append(f"--fast-opt={FAST_OPT}")
    if name:
        command += ["--tests", name]
    if stop_on_fail:
        command.append("--stop-on-fail")
    # One compiler cache for the baselines and all copies, so that a mutant
    # recompiles only the generated files that its changed line reaches
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True,
                            stdin=subprocess.DEVNULL, env=environment)
    output = result.stdout + result.stderr
    (copy / log_name).write_text(output)
    return parse_runner(output)


def suite_weight(test):
    """Suites with their own build options are the large testbenches, so their
    baselines start first."""
    folder = REPO / "dv" / test
    while not (folder / "tests.txt").is_file() and folder != REPO / "dv":
        folder = folder.parent
    return (folder / "build.opts").is_file()


def suite_tag(suite):
    return suite.replace("/", "_")


def apply_row(copy, row, text=None):
    """Writes the row's new text, or the given text, over its line in the copy.
    Returns False when the line is gone."""
    path = copy / row["file"]
    if not path.is_file():
        return False
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return False
    lines[index] = row["new"] if text is None else text
    path.write_text("\n".join(lines))
    return True


def remove_objects(copy):
    """Drops a finished copy's compiled testbenches, which hold nearly all of
    its disk space (about 200 MB a build), and keeps its logs."""
    for folder in list((copy / "build").glob("**/obj")):
        shutil.rmtree(folder, ignore_errors=True)


class GuardedSuite:
    """One copy of the tree for a suite, with every row of that suite that can
    be guarded put in behind the selector, and one build of it.

    Rows that cannot be guarded are built one by one from this copy with their
    plain change, and those builds reuse its unchanged modules through the
    compiler cache."""

    def __init__(self, suite, rows, names, root, guard=True):
        self.suite = suite
        self.names = names
        self.copy = root / "guarded" / suite_tag(suite)
        self.root = root
        self.guarded = []
        self.single = []
        self.gone = []
        copy_tree(self.copy)
        (self.copy / SELECT_FILE).write_text(SELECT_TEXT)
        for row in rows:
            form = guarded_line(row, (REPO / row["file"]).read_text()) if guard else None
            if form is None:
                self.single.append(row)
            elif apply_row(self.copy, row, form):
                self.guarded.append(row)
            else:
                self.gone.append(row)
        # Module-level inlining would make every single-row build compile in full
        self.mutant_build = bool(self.single)
        self.extra = ["--extra-source", SELECT_FILE]

    def baseline(self):
        """Builds the guarded copy and runs every named test at selector 0,
        which selects no row, so this is the unmutated design."""
        passed, failed, build_failed, _ = run_target(
            self.copy, self.suite, names=self.names, extra=self.extra,
            mutant_build=self.mutant_build, log_name="baseline.log")
        if build_failed:
            return "build failed"
        if failed != 0 or passed <= 0:
            log = os.path.relpath(self.copy / "baseline.log", REPO)
            return f"baseline of {self.suite} does not pass (log {log})"
        return None

    def baseline_times(self):
        return self.copy / "build" / "test" / "times.json"

    def seconds(self):
        try:
            return sum(json.loads(self.baseline_times().read_text()).values())
        except (OSError, ValueError, TypeError):
            return 0.0

    def run_guarded(self, row):
        build_dir = f"build/rows/{row['id']}"
        (self.copy / build_dir).mkdir(parents=True, exist_ok=True)
        if self.baseline_times().is_file():
            shutil.copy(self.baseline_times(), self.copy / build_dir / "times.json")
        outcome = run_target(
            self.copy, row["test"], stop_on_fail=True, build_dir=build_dir,
            extra=["--binary-from", "build/test", "--plusargs",
                   f"+MUTANT={selector_number(row)}"],
            mutant_build=False, log_name=f"{row['id']}.log")
        return verdict(*outcome)

    def run_single(self, row):
        copy = self.root / row["id"]
        if copy.exists():
            shutil.rmtree(copy)
        copy.mkdir(parents=True)
        for folder in ("rtl", "dv", "scripts"):
            shutil.copytree(self.copy / folder, copy / folder)
        if not apply_row(copy, row):
            return "line gone"
        # The baseline's run times put the shortest tests first
        if self.baseline_times().is_file():
            (copy / "build" / "test").mkdir(parents=True, exist_ok=True)
            shutil.copy(self.baseline_times(), copy / "build" / "test" / "times.json")
        outcome = run_target(copy, row["test"], stop_on_fail=True, extra=self.extra,
                             mutant_build=self.mutant_build)
        remove_objects(copy)
        return verdict(*outcome)


def verdict(passed, failed, build_failed, timeouts):
    if build_failed:
        return "build error"
    if passed < 0:
        return "runner gave no result"
    if failed > 0:
        return "timeout (not a kill)" if timeouts else "killed"
    if passed == 0:
        return "no test ran"
    return "survived"


def plain_copy(row, root):
    """The row's change alone on a copy of the tree, for its eqy proof."""
    copy = root / "plain" / row["id"]
    copy_tree(copy)
    apply_row(copy, row)
    return copy


def prove_equivalent(row, root, gate):
    """Runs the row's eqy proof, with gold the repository and gate the mutated copy."""
    config = EQUIVALENT / f"{row['id']}.eqy"
    work = root / "plain" / f"{row['id']}_eqy"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    (work / "gold").symlink_to(REPO)
    (work / "gate").symlink_to(gate)
    shutil.copy(config, work / config.name)
    command = ["eqy", "-f", "-j", "1", config.name]
    try:
        result = subprocess.run(command, cwd=work, capture_output=True, text=True,
                                stdin=subprocess.DEVNULL)
    except FileNotFoundError:
        return "survived, eqy not found on PATH"
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "DONE (PASS" in result.stdout:
        return "equivalent (eqy)"
    return f"survived, eqy proof failed (log {os.path.relpath(work / 'eqy.log', REPO)})"


def run(args):
    global BUILD_TIMEOUT, FAST_OPT
    BUILD_TIMEOUT = args.build_timeout
    FAST_OPT = args.fast_opt
    rows = read_table()
    if not TABLE.is_file():
        raise SystemExit(f"ERROR {TABLE.relative_to(REPO)} is missing")
    enabled = set(read_list(ENABLED))
    waived = {}
    for entry in read_list(WAIVED):
        fields = entry.split(None, 1)
        if len(fields) < 2:
            raise SystemExit(f"ERROR waived mutant {fields[0]} has no reason")
        waived[fields[0]] = fields[1]

    pending = {}
    for entry in read_list(PENDING):
        fields = entry.split(None, 1)
        if len(fields) < 2:
            raise SystemExit(f"ERROR pending mutant {fields[0]} has no reason")
        pending[fields[0]] = fields[1]

    ids = {i for i in re.split(r"[,\s]+", args.ids) if i}
    units = {u for u in re.split(r"[,\s]+", args.units) if u}
    # Rows named by --ids run even before their unit is enabled or while
    # they are listed as pending
    selected = [r for r in rows if (r["id"] in ids if ids else
                                    r["unit"] in enabled and r["id"] not in pending)
                and (not units or r["unit"] in units)]
    held = [r for r in rows if not ids and r["unit"] in enabled and r["id"] in pending
            and (not units or r["unit"] in units)]
    disabled = sum(1 for r in rows if r["unit"] not in enabled and r not in selected)

    root = REPO / args.work_dir
    results = {}
    # Every test that a suite's rows name, or None for the whole suite
    names = {}
    rows_of = {}
    for row in selected:
        suite, name = split_test(row["test"])
        rows_of.setdefault(suite, []).append(row)
        if suite not in names or names[suite] is not None:
            names[suite] = None if not name else (names.get(suite) or set()) | {name}
    suites = sorted(names, key=suite_weight, reverse=True)

    def prepare(suite):
        group = GuardedSuite(suite, rows_of[suite], names[suite], root, guard=not args.plain)
        problem = group.baseline()
        if problem == "build failed" and group.guarded:
            # A guarded form that does not build must not cost its suite the run
            print(f"guarded build of {suite} failed, its rows run one build each", flush=True)
            group = GuardedSuite(suite, rows_of[suite], names[suite], root, guard=False)
            problem = group.baseline()
        if problem == "build failed":
            problem = (f"baseline of {suite} does not build (log "
                       f"{os.path.relpath(group.copy / 'baseline.log', REPO)})")
        return group, problem

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        prepared = [pool.submit(prepare, suite) for suite in suites]
        futures = {}
        groups = []
        # Rows start as soon as their suite's baseline has passed, the longest
        # suites' rows first
        for future in concurrent.futures.as_completed(prepared):
            group, problem = future.result()
            groups.append(group)
            for row in group.gone:
                results[row["id"]] = "line gone"
            for row in group.guarded + group.single:
                if problem:
                    results[row["id"]] = "not run, " + problem
                elif row in group.guarded:
                    futures[row["id"]] = pool.submit(group.run_guarded, row)
                else:
                    futures[row["id"]] = pool.submit(group.run_single, row)
        for key, future in futures.items():
            results[key] = future.result()
        for group in groups:
            remove_objects(group.copy)
            forms = len(group.guarded)
            print(f"suite {group.suite}: {forms} rows guarded in one build, "
                  f"{len(group.single)} built one by one")
        proofs = {}
        for row in selected:
            if results[row["id"]] == "survived" and (EQUIVALENT / f"{row['id']}.eqy").is_file():
                proofs[row["id"]] = pool.submit(prove_equivalent, row, root,
                                                plain_copy(row, root))
        for key, future in proofs.items():
            results[key] = future.result()

    killed = survived = equivalent = not_run = 0
    bad = []
    print(f"{'id':6} {'unit':8} {'class':7} {'where':36} result")
    for row in selected:
        result = results[row["id"]]
        where = f"{row['file']}:{row['line']}"
        note = ""
        if result == "killed":
            killed += 1
        elif result == "equivalent (eqy)":
            equivalent += 1
        elif result.startswith("survived"):
            survived += 1
            if row["id"] in waived:
                note = f" (waived: {waived[row['id']]})"
            else:
                bad.append(f"{row['id']} {result} on {row['test']}")
        else:
            not_run += 1
            bad.append(f"{row['id']} not run: {result}")
        print(f"{row['id']:6} {row['unit']:8} {row['class']:7} {where:36} {result}{note}")

    if len(waived) > MAX_WAIVED:
        bad.append(f"{len(waived)} mutants waived, at most {MAX_WAIVED} allowed")
    if not enabled:
        print(f"no unit enabled in {ENABLED.relative_to(REPO)}")
    if disabled:
        print(f"{disabled} rows belong to units not yet enabled")
    for row in held:
        print(f"PENDING {row['id']} not run here, listed in "
              f"{PENDING.relative_to(REPO)}: {pending[row['id']]}")
    for line in bad:
        print(f"ERROR {line}")
    print(f"mutants: {killed} killed, {equivalent} proved equivalent, {survived} survived, "
          f"{not_run} not run, {len(held)} listed as pending")
    return 1 if bad else 0



VERDICT_LINE = re.compile(r"^(PASS|FAIL|KNOWN|SKIP)\s+(\S+ seed \d+)")


def verdicts(copy, log_name):
    """Each test's verdict word from a runner's log."""
    found = {}
    for line in (copy / log_name).read_text().splitlines():
        match = VERDICT_LINE.match(line)
        if match:
            found[match.group(2)] = match.group(1)
    return found


def compare(args):
    """Runs every test of each row's suite on the guarded build and on a plain
    copy with the row's change, with no stop at the first failure, and
    checks that every test gets the same verdict both ways."""
    global FAST_OPT
    FAST_OPT = args.fast_opt
    ids = [i for i in re.split(r"[,\s]+", args.ids) if i]
    rows = [r for r in read_table() if r["id"] in ids]
    if len(rows) != len(ids):
        raise SystemExit("ERROR some --ids are not rows of the table")
    root = REPO / args.work_dir
    rows_of = {}
    for row in rows:
        rows_of.setdefault(split_test(row["test"])[0], []).append(row)

    differ = 0
    for suite, suite_rows in rows_of.items():
        group = GuardedSuite(suite, suite_rows, None, root)
        run_target(group.copy, suite, extra=group.extra, mutant_build=False,
                   log_name="baseline.log")
        plain = root / f"plain_{suite_tag(suite)}"
        copy_tree(plain)
        run_target(plain, suite, log_name="baseline.log")
        checks = [("baseline", verdicts(group.copy, "baseline.log"),
                   verdicts(plain, "baseline.log"))]
        for row in group.single:
            print(f"{row['id']} cannot be guarded, nothing to compare")
        for row in group.guarded:
            run_target(group.copy, suite, build_dir=f"build/rows/{row['id']}",
                       extra=["--binary-from", "build/test", "--plusargs",
                              f"+MUTANT={selector_number(row)}"],
                       mutant_build=False, log_name=f"{row['id']}.log")
            copy = root / row["id"]
            copy_tree(copy)
            apply_row(copy, row)
            run_target(copy, suite, log_name="run.log")
            remove_objects(copy)
            checks.append((row["id"], verdicts(group.copy, f"{row['id']}.log"),
                           verdicts(copy, "run.log")))
        remove_objects(group.copy)
        remove_objects(plain)
        for name, guarded, textual in checks:
            failing = sorted(k for k, v in guarded.items() if v in ("FAIL", "KNOWN"))
            if guarded and guarded == textual:
                print(f"{name:8} {suite}: same verdict in all {len(guarded)} tests, "
                      f"{len(failing)} failing: {', '.join(failing[:4])}"
                      f"{' ...' if len(failing) > 4 else ''}")
            else:
                differ += 1
                changed = sorted(k for k in set(guarded) | set(textual)
                                 if guarded.get(k) != textual.get(k))
                print(f"{name:8} {suite}: DIFFERENT in {len(changed)} tests "
                      f"({', '.join(changed[:4])}), guarded {len(guarded)} tests, "
                      f"plain {len(textual)}")
    print(f"compare: {differ} of the rows and baselines differ")
    return 1 if differ else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="add rows to the mutant table")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("--units", default="")
    draw_parser.add_argument("--modules", default="",
                             help="draw count rows from each named module instead")
    draw_parser.add_argument("--control-share", type=float, default=0.5)
    draw_parser.add_argument("--seed", default="akimiski")

    run_parser = commands.add_parser("run", help="apply each enabled mutant to a copy and test it")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--work-dir", default="build/mutants",
                            help="folder of the copies, so that two runs can go side by side")
    run_parser.add_argument("--fast-opt", default="",
                            help="gcc optimization of the generated fast files, passed on "
                                 "to run_tests.py")
    run_parser.add_argument("--plain", action="store_true",
                            help="build every row on its own, with no guarded build")
    run_parser.add_argument("--build-timeout", type=int, default=BUILD_TIMEOUT,
                            help="seconds before a testbench build counts as failed")

    compare_parser = commands.add_parser(
        "compare", help="check that the guarded and the plain form of rows give the same "
                        "verdict in every test of their suites")
    compare_parser.add_argument("--ids", required=True)
    compare_parser.add_argument("--work-dir", default="build/mutants_compare")
    compare_parser.add_argument("--fast-opt", default="")

    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    return run(args) if args.command == "run" else compare(args)


if __name__ == "__main__":
    sys.exit(main())
