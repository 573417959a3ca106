#!/usr/bin/env python3
"""Summarize make synth: worst slack, cells and run time of a whole build."""
import argparse
import pathlib
import re
import sys
import time

parser = argparse.ArgumentParser()
parser.add_argument("--lanes", type=int, required=True)
parser.add_argument("--spm-kb", type=int, required=True)
parser.add_argument("--view", choices=("model", "netlist"), required=True)
parser.add_argument("--logs", type=pathlib.Path, required=True)
parser.add_argument("--blocks", nargs="+", required=True)
parser.add_argument("--report", type=pathlib.Path, required=True)
args = parser.parse_args()
errors = []


def read_log(name):
    path = args.report / name
    if not path.exists():
        errors.append(f"{name} is missing")
        return ""
    text = path.read_text()
    for line in text.splitlines():
        if line.startswith("Error") or "black box" in line:
            errors.append(f"{name}: {line}")
    return text


def find(text, pattern, name, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        errors.append(f"{name} has no {what}")
        return None
    return float(match.group(1))


def leaf_cells(text):
    return {m.group(1): int(m.group(2))
            for m in re.finditer(r"^leaf cells (\S+) (\d+)$", text, re.MULTILINE)}


SLACK = r"^worst slack (?:max )?(-?[\d.]+)"
TNS = r"^tns (?:max )?(-?[\d.]+)"

lane_log = read_log("lane_sta.log")
lane_slack = find(lane_log, SLACK, "lane_sta.log", "worst slack")
lane_cells = sum(leaf_cells(lane_log).values())
if not lane_cells:
    errors.append("lane_sta.log has no cell count")

acc_lane_cells = sum(leaf_cells(read_log("acc_lane_sta.log")).values())
if not acc_lane_cells:
    errors.append("acc_lane_sta.log has no cell count")

top_log = read_log("sta.log")
top_slack = find(top_log, SLACK, "sta.log", "worst slack")
top_tns = find(top_log, TNS, "sta.log", "total negative slack")
per_instance = leaf_cells(top_log)
if not per_instance:
    errors.append("sta.log has no cell count")

lanes = args.lanes * args.lanes
models = 0
if args.view == "model":
    read_log("lane_model.log")
    model = args.report / "tmx_lane.lib"
    if not model.exists() or not re.search(r'cell\s*\(\s*"?tmx_lane"?\s*\)', model.read_text()):
        errors.append("tmx_lane.lib is missing or holds no tmx_lane cell")
    match = re.search(r"^model instances tmx_lane (\d+)$", top_log, re.MULTILINE)
    models = int(match.group(1)) if match else 0
    if models != lanes:
        errors.append(f"sta.log times {models} lane models, the build has {lanes} lanes")

# Synthesis time from the flow's own logs, so that blocks kept from an
# earlier run still count
synth_seconds = 0
for block in args.blocks:
    logs = args.logs / f"tmx_{block}_l{args.lanes}_s{args.spm_kb}" / "base"
    for step in ("1_1_yosys_canonicalize.log", "1_2_yosys.log"):
        path = logs / step
        match = re.search(r"^Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", path.read_text(), re.MULTILINE) \
            if path.exists() else None
        if not match:
            errors.append(f"{path} has no elapsed time")
            continue
        hours, mins, secs = match.groups()
        synth_seconds += int(hours or 0) * 3600 + int(mins) * 60 + float(secs)

# Each lane model stands for the lane netlist's cells
total = sum(per_instance.values()) + models * (lane_cells - 1)
start = args.report / "start"
minutes = (time.time() - int(start.read_text())) / 60 if start.exists() else None
if minutes is None:
    errors.append("start time is missing")

lines = [f"make synth, LANES={args.lanes} SPM_KB={args.spm_kb}, slow corner (SS, RVT) at 2.5 ns"]
if args.view == "model":
    lines.append(f"lanes: {lanes} instances of a Liberty model (write_timing_model) of one "
                 f"synthesized lane, whose own paths are timed on its netlist")
else:
    lines.append(f"lanes: {lanes} instances of one synthesized lane netlist")
lines.append("accumulator lanes: one synthesized netlist for every instance")
lines.append("")
for instance, count in sorted(per_instance.items(), key=lambda item: -item[1]):
    note = f" (with {models} lane models of {lane_cells} cells each)" \
        if instance == "u_array" and models else ""
    lines.append(f"{instance:12} {count:>10,} cells{note}")
lines.append(f"{'total':12} {total:>10,} cells, macros counted as one cell each")
lines.append("")
if top_slack is not None:
    lines.append(f"worst setup slack, whole build: {top_slack:+.1f} ps (total negative {top_tns} ps)")
if lane_slack is not None:
    lines.append(f"worst setup slack, inside a lane: {lane_slack:+.1f} ps")
if minutes is not None:
    lines.append(f"run time: {synth_seconds / 60:.0f} minutes of synthesis by the flow's logs, "
                 f"{minutes:.0f} minutes for this make synth")

summary = "\n".join(lines) + "\n"

(args.report / "summary.txt").write_text(summary)
print(summary, end="")
for error in errors:
    print(f"make synth: {error}", file=sys.stderr)
if errors:
    sys.exit(1)

# Block sizes for make pnr
sizes = {"top": total, "lane": lane_cells, "acc_lane": acc_lane_cells}
for instance, count in per_instance.items():
    if instance.startswith("u_"):
        sizes[instance[2:]] = count + (models * (lane_cells - 1) if instance == "u_array" else 0)
(args.report / "cells.txt").write_text("".join(f"{block} {count}\n" for block, count in sizes.items()))

if min(top_slack, lane_slack) < 0:
    print("make synth: timing not met, see sta.log and lane_sta.log", file=sys.stderr)
    sys.exit(1)
