#!/usr/bin/env python3
"""Merge covergroup bins from Verilator coverage files and list the holes."""

import sys
from collections import OrderedDict

import covdata


def main():
    if len(sys.argv) < 2:
        print("usage: cover_report.py FILE...")
        return 2
    try:
        bins = covdata.merge_bins(sys.argv[1:])
    except ValueError as error:
        print(error)
        return 1
    if not bins:
        print("no covergroup bins in the coverage files")
        return 1

    groups = OrderedDict()
    for name, count in bins.items():
        point = name.rsplit(".", 1)[0]
        hit, total = groups.get(point, (0, 0))
        groups[point] = (hit + (count > 0), total + 1)
    print(f"{'coverpoint':<28} {'bins hit':>9}")
    for point, (hit, total) in groups.items():
        print(f"{point:<28} {hit:>4} / {total:<4}")
    holes = [name for name, count in bins.items() if count == 0]
    print(f"{len(bins) - len(holes)} of {len(bins)} bins hit")
    for name in holes:
        print(f"hole: {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
