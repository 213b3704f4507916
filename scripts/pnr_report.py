#!/usr/bin/env python3
"""Sign-off summary of one layout run; exits non-zero on a miss or a missing figure."""
import json
import re
import sys
from pathlib import Path

work = Path(sys.argv[1])
logs = work / "logs" / "asap7" / "akm" / "base"
reports = work / "reports" / "asap7" / "akm" / "base"


def load(name):
    path = logs / name
    if not path.is_file():
        print(f"pnr: missing {path}")
        sys.exit(1)
    return json.loads(path.read_text())


final = load("6_report.json")
route = load("5_2_route.json")
route.update({k: v for k, v in load("5_1_grt.json").items() if k.startswith("globalroute")})
figures = {
    "cells": final.get("finish__design__instance__count__stdcell"),
    "macros": final.get("finish__design__instance__count__macros"),
    "setup_worst_slack_ps": final.get("finish__timing__setup__ws"),
    "hold_worst_slack_ps": final.get("finish__timing__hold__ws"),
    "setup_tns_ps": final.get("finish__timing__setup__tns"),
    "hold_tns_ps": final.get("finish__timing__hold__tns"),
    "routed_nets": route.get("detailedroute__route__net"),
    "router_drc_errors": route.get("detailedroute__route__drc_errors"),
}

# Worst slack of each corner from the final report
corner_slack = {}
finish_report = reports / "6_finish.rpt"
if finish_report.is_file():
    corner = None
    for line in finish_report.read_text().splitlines():
        match = re.match(r"Corner: (\w+)", line.strip())
        if match:
            corner = match.group(1)
        match = re.match(r"\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", line)
        if match and corner:
            value = float(match.group(1))
            corner_slack[corner] = min(value, corner_slack.get(corner, value))

failed = [name for name, value in figures.items() if value is None]
for name, value in figures.items():
    print(f"{name}: {value}")
for corner in ("WC", "BC"):
    value = corner_slack.get(corner)
    print(f"worst_path_slack_{corner}_ps: {value}")
    if value is None:
        failed.append(f"slack of corner {corner}")

if not failed:
    if figures["setup_worst_slack_ps"] < 0 or figures["setup_tns_ps"] < 0:
        failed.append("setup slack")
    if figures["hold_worst_slack_ps"] < 0 or figures["hold_tns_ps"] < 0:
        failed.append("hold slack")
    if figures["router_drc_errors"] != 0:
        failed.append("router DRC")
    if figures["routed_nets"] != route.get("globalroute__route__net", figures["routed_nets"]):
        failed.append("nets left unrouted")
    if corner_slack and min(corner_slack.values()) < 0:
        failed.append("corner slack")

print("pnr: " + ("FAIL (" + ", ".join(failed) + ")" if failed else "PASS"))
sys.exit(1 if failed else 0)
