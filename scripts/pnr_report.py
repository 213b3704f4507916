#!/usr/bin/env python3
"""Summary of one flow run; exits non-zero on a miss or a missing figure."""
import argparse
import json
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--stage", choices=("synth", "finish"), default="finish")
parser.add_argument("work", type=Path)
args = parser.parse_args()

logs = args.work / "logs" / "asap7" / "akm" / "base"
reports = args.work / "reports" / "asap7" / "akm" / "base"
missing = []


def load_json(name):
    path = logs / name
    if not path.is_file():
        missing.append(str(path))
        return {}
    return json.loads(path.read_text())


def synth_cells():
    """Standard cells, macros and flip-flops of the whole hierarchy from the Yosys statistics."""
    path = reports / "synth_stat.txt"
    if not path.is_file():
        missing.append(str(path))
        return None, None, None
    text = path.read_text()
    # The last section holds the totals: the design hierarchy, or the only module
    last = text[text.rfind("=== "):]
    cells = macros = flops = 0
    for match in re.finditer(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$", last, re.M):
        count, name = int(match.group(1)), match.group(2)
        if re.search(r"_ASAP7_75t_[RLS]+$", name):
            cells += count
            if re.match(r"(ASYNC_)?S?DFF", name):
                flops += count
        elif name.startswith("fake"):
            macros += count
    if cells == 0:
        missing.append(f"cell counts in {path}")
        return None, None, None
    return cells, macros, flops


def corner_slack():
    """Worst slack per (corner, check) written by syn/corner_slack.tcl."""
    path = reports / f"akm_corner_slack_{args.stage}.rpt"
    if not path.is_file():
        missing.append(str(path))
        return {}
    slack = {}
    key = None
    for line in path.read_text().splitlines():
        match = re.match(r"corner (\w+) (setup|hold)$", line)
        if match:
            key = (match.group(1), match.group(2))
            continue
        # One row per path group; the worst of them counts
        match = re.match(r"(\w+)\s+(-?[\d.]+)$", line.strip())
        if match and key:
            value = float(match.group(2))
            slack[key] = min(value, slack.get(key, value))
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in slack:
                missing.append(f"{check} slack at {corner} in {path}")
    return slack


def netlist_instances():
    """Cells, flip-flops and macros below each instance of the synthesized netlist."""
    path = args.work / "results" / "asap7" / "akm" / "base" / "1_2_yosys.v"
    if not path.is_file():
        missing.append(str(path))
        return []
    name = r"(\\\S+|[A-Za-z_][\w$]*)"
    header = re.compile(r"^module\s+" + name)
    instance = re.compile(r"^\s+" + name + r"\s+" + name + r"\s*\(")
    children = {}
    module = None
    with path.open() as netlist:
        for line in netlist:
            match = header.match(line)
            if match:
                module = match.group(1)
                children[module] = []
            elif line.startswith("endmodule"):
                module = None
            elif module:
                match = instance.match(line)
                if match:
                    children[module].append((match.group(1), match.group(2).strip()))

    totals = {}

    def total(module):
        if module not in totals:
            count = [0, 0, 0]
            for kind, _ in children[module]:
                if kind in children:
                    count = [a + b for a, b in zip(count, total(kind))]
                elif re.search(r"_ASAP7_75t_[RLS]+$", kind):
                    count[0] += 1
                    count[1] += bool(re.match(r"(ASYNC_)?S?DFF", kind))
                elif kind.startswith("fake"):
                    count[2] += 1
            totals[module] = count
        return totals[module]

    # Step down from the wrapper while one instance holds most of the unit,
    # listing the other instances and the flattened rest of every level
    top = next((m for m in children if m.strip("\\") == args.work.name), None)
    if top is None:
        missing.append(f"module {args.work.name} in {path}")
        return []
    rows = []
    module, prefix = top, ""
    while module:
        below = [(inst.lstrip("\\"), kind) for kind, inst in children[module] if kind in children]
        big = [(inst, kind) for inst, kind in below if total(kind)[0] * 2 > total(module)[0]]
        own = total(module)
        for inst, kind in below:
            own = [a - b for a, b in zip(own, total(kind))]
            if len(big) != 1 or inst != big[0][0]:
                rows.append((total(kind), prefix + inst))
        rows.append((own, (prefix.rstrip(".") or args.work.name) + " (own)"))
        if len(big) == 1:
            prefix += big[0][0] + "."
            module = big[0][1]
        else:
            module = None
    rows.sort(reverse=True)
    return [(path_name, *count) for count, path_name in rows]


failed = []
cells, macros, flops = synth_cells()
slack = corner_slack()
print(f"synth_stdcells: {cells}")
print(f"synth_flops: {flops}")
print(f"synth_macros: {macros}")
if args.stage == "synth":
    for path_name, sub_cells, sub_flops, sub_macros in netlist_instances():
        print(f"synth_submodule: {path_name} cells {sub_cells} flops {sub_flops} macros {sub_macros}")

if args.stage == "finish":
    final = load_json("6_report.json")
    route = load_json("5_2_route.json")
    route.update({k: v for k, v in load_json("5_1_grt.json").items() if k.startswith("globalroute")})
    figures = {
        "stdcells": final.get("finish__design__instance__count__stdcell"),
        "macros": final.get("finish__design__instance__count__macros"),
        "setup_tns_ps": final.get("finish__timing__setup__tns"),
        "hold_tns_ps": final.get("finish__timing__hold__tns"),
        "routed_nets": route.get("detailedroute__route__net"),
        "router_drc_errors": route.get("detailedroute__route__drc_errors"),
    }
    for name, value in figures.items():
        print(f"{name}: {value}")
        if value is None:
            missing.append(name)
    if not missing:
        if figures["setup_tns_ps"] < 0 or figures["hold_tns_ps"] < 0:
            failed.append("negative total slack")
        if figures["router_drc_errors"] != 0:
            failed.append("router DRC")
        if figures["routed_nets"] != route.get("globalroute__route__net", figures["routed_nets"]):
            failed.append("nets left unrouted")

for (corner, check), value in sorted(slack.items()):
    print(f"{check}_worst_slack_{corner}_ps: {value}")
    if value < 0:
        if args.stage == "finish" or check == "setup":
            failed.append(f"{check} slack at {corner}")

if args.stage == "synth":
    # Clocks are ideal before CTS and hold is repaired after it
    print("hold slack before CTS is printed only, not judged")

failed += [f"missing {name}" for name in missing]
print(f"{args.stage}: " + ("FAIL (" + ", ".join(failed) + ")" if failed else "PASS"))
sys.exit(1 if failed else 0)
