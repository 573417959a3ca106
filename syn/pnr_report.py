#!/usr/bin/env python3
"""One README table row per laid-out block, from the OpenROAD flow's reports."""
import argparse
import json
import pathlib
import re
import sys


def metrics(logs, step):
    path = logs / f"{step}.json"
    if not path.exists():
        sys.exit(f"missing {path}")
    return json.loads(path.read_text())


def synth_cells(reports):
    """The whole design's cells: the design hierarchy total where the netlist
    keeps submodules, or else the one module's count."""
    path = reports / "synth_stat.txt"
    if not path.exists():
        sys.exit(f"missing {path}")
    counts = []
    hierarchy = None
    for line in path.read_text().splitlines():
        if line.strip() == "=== design hierarchy ===":
            hierarchy = len(counts)
        match = re.match(r"\s*(\d+)\s+[\d.E+]+\s+cells\s*$", line)
        if match:
            counts.append(int(match.group(1)))
    if hierarchy is not None and hierarchy < len(counts):
        return counts[hierarchy]
    if len(counts) == 1:
        return counts[0]
    sys.exit(f"no cell count of the whole design in {path}")


def corner_slacks(path):
    """Worst slack per corner and check, as syn/pnr_corners.tcl prints it."""
    if not path.exists():
        sys.exit(f"missing {path}, run syn/pnr_corners.tcl first")
    slacks = {}
    current = None
    for line in path.read_text().splitlines():
        heading = re.match(r"corner (\w+) (setup|hold)$", line)
        if heading:
            current = (heading.group(1), heading.group(2))
            continue
        value = re.match(r"clk\s+(-?[\d.]+)$", line.strip())
        if current and value:
            slacks[current] = float(value.group(1))
            current = None
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                sys.exit(f"no {check} slack of corner {corner} in {path}")
    return slacks


def unrouted_nets(path):
    """Signal nets without a routed wire, as syn/pnr_corners.tcl counts them."""
    for line in path.read_text().splitlines():
        match = re.match(r"unrouted nets (\d+)$", line.strip())
        if match:
            return int(match.group(1))
    sys.exit(f"no count of unrouted nets in {path}")


def need(data, key, path):
    if key not in data:
        sys.exit(f"no {key} in {path}")
    return data[key]


def slack_pair(worst, best):
    """Two corners' slacks in one entry, with a true minus sign as in the README."""
    return f"{worst:+,.1f}, {best:+,.1f} ps".replace("-", "\u2212")


def readme_row(row, commit):
    """The same row for the README's layout table, its entries two spaces apart."""
    block = f"tmx_{row['block']} (``{row['block']}``)"
    if row["params"]:
        words = row["params"].split()
        pairs = [f"{name}={value}" for name, value in zip(words[0::2], words[1::2])]
        block += ", ``" + " ".join(pairs) + "``"
    cells = f"{row['final_cells']:,}"
    if row["macros"]:
        cells += f" and {row['macros']} macros"
    entries = [
        block,
        cells,
        slack_pair(row["setup_WC_ps"], row["setup_BC_ps"]),
        slack_pair(row["hold_WC_ps"], row["hold_BC_ps"]),
        commit,
    ]
    return "  ".join(entries)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="WORK_HOME of the flow run")
    parser.add_argument("--nickname", required=True)
    parser.add_argument("--block", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--commit", required=True, help="commit of the RTL that was laid out")
    args = parser.parse_args()
    base = pathlib.Path(args.work)
    logs = base / "logs" / "asap7" / args.nickname / "base"
    reports = base / "reports" / "asap7" / args.nickname / "base"
    route = metrics(logs, "5_2_route")
    final = metrics(logs, "6_report")
    drc = need(route, "detailedroute__route__drc_errors", logs / "5_2_route.json")
    setup = need(final, "finish__timing__setup__ws", logs / "6_report.json")
    hold = need(final, "finish__timing__hold__ws", logs / "6_report.json")
    row = {
        "block": args.block,
        "params": args.params,
        "synth_cells": synth_cells(reports),
        "final_cells": need(final, "finish__design__instance__count__stdcell", logs / "6_report.json"),
        "macros": final.get("finish__design__instance__count__macros", 0),
        "area_um2": need(final, "finish__design__instance__area", logs / "6_report.json"),
        "utilization": need(final, "finish__design__instance__utilization", logs / "6_report.json"),
        "setup_ws_ps": setup,
        "hold_ws_ps": hold,
        "drc": drc,
    }
    corners = corner_slacks(logs / "run.log")
    row["unrouted"] = unrouted_nets(logs / "run.log")
    for (corner, check), slack in sorted(corners.items()):
        row[f"{check}_{corner}_ps"] = slack
    passed = drc == 0 and row["unrouted"] == 0 and setup >= 0 and hold >= 0 and all(v >= 0 for v in corners.values())
    print("| " + " | ".join(f"{key}={value}" for key, value in row.items()) + f" | {'PASS' if passed else 'FAIL'} |")
    print(readme_row(row, args.commit))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
