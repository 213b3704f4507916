#!/usr/bin/env python3
"""Table of the worst setup endpoints from syn/worst_paths.tcl's report."""

import argparse
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser(description=__doc__)
parser.add_argument("work", type=Path, help="flow work folder of one run")
parser.add_argument("--stage", default="synth")
parser.add_argument("--count", type=int, default=20)
parser.add_argument("--fanout", type=int, default=32,
                    help="a stage driving more loads than this counts as fanout")
args = parser.parse_args()

report = args.work / "reports" / "asap7" / "akm" / "base" / f"akm_worst_paths_{args.stage}.rpt"
if not report.is_file():
    sys.exit(f"worst_paths: {report} is missing")

STAGE = re.compile(r"^\s*(\d+)?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)\s+\((\S+)\)\s*$")
PORT = re.compile(r"^\s*(\d+)?\s+(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)\s+\((in|out)\)\s*$")


def unit_of(pin):
    """First level of hierarchy of a pin, or the port name."""
    if "/" not in pin:
        return "port " + re.sub(r"\[\d+\]$", "", pin)
    return pin.split("/")[0].replace("\\", "")


def parse(text):
    paths = []
    for block in text.split("Startpoint: ")[1:]:
        lines = block.splitlines()
        start = lines[0].split(" (")[0]
        end = next((l.split(": ", 1)[1].split(" (")[0] for l in lines if l.startswith("Endpoint:")), None)
        arrival = slack = None
        stages = []
        for line in lines:
            if line.strip().endswith("data arrival time") and arrival is None:
                arrival = float(line.split()[0])
            elif re.search(r"slack \((MET|VIOLATED)\)", line):
                slack = float(line.split()[0])
            else:
                match = STAGE.match(line)
                if match and not PORT.match(line):
                    fanout = int(match.group(1)) if match.group(1) else 1
                    stages.append((fanout, float(match.group(2)), match.group(4)))
        if end is None or arrival is None or slack is None:
            sys.exit(f"worst_paths: cannot read the path from {start}")
        paths.append((slack, start, end, arrival, stages))
    return paths


paths = sorted(parse(report.read_text()), key=lambda path: path[0])[:args.count]
if not paths:
    sys.exit(f"worst_paths: no path in {report}")

print(".. list-table:: Worst setup endpoints at WC")
print("   :header-rows: 1")
print()
print("   * - Start\n     - End\n     - Unit\n     - Cells\n     - Largest fanout"
      "\n     - Arrival (ps)\n     - Slack (ps)\n     - Kind")
for slack, start, end, arrival, stages in paths:
    wide = sum(delay for fanout, delay, _ in stages if fanout > args.fanout)
    total = sum(delay for _, delay, _ in stages) or 1.0
    kind = "fanout" if wide > total / 2 else "logic"
    largest = max((fanout for fanout, _, _ in stages), default=0)
    units = [unit_of(pin) for _, _, pin in stages if "/" in pin]
    unit = max(set(units), key=units.count) if units else unit_of(end)
    print(f"   * - ``{start}``\n     - ``{end}``\n     - {unit}\n     - {len(stages)}"
          f"\n     - {largest}\n     - {arrival:,.2f}\n     - {slack:,.2f}\n     - {kind}")
