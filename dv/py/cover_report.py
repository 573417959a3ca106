#!/usr/bin/env python3
"""Merge covergroup bins from Verilator coverage files and list the holes."""

import re
import sys
from collections import OrderedDict

LINE = re.compile(r"^C '(.*)' (\d+)$")


def fields(key):
    parts = key.split("\x01")
    result = {}
    for part in parts:
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            result[name] = value
    return result


def main():
    if len(sys.argv) < 2:
        print("usage: cover_report.py FILE...")
        return 2
    bins = OrderedDict()
    for path in sys.argv[1:]:
        with open(path, encoding="latin-1") as handle:
            for number, text in enumerate(handle, 1):
                text = text.rstrip("\n")
                if not text or text.startswith("#"):
                    continue
                match = LINE.match(text)
                if not match:
                    print(f"{path}:{number}: unparsed line")
                    return 1
                info = fields(match.group(1))
                if info.get("t") != "covergroup":
                    continue
                name = info.get("h", "")
                bins[name] = bins.get(name, 0) + int(match.group(2))
    if not bins:
        print("no covergroup bins in the coverage files")
        return 1

    groups = OrderedDict()
    for name, count in bins.items():
        point = name.rsplit(".", 1)[0].split(".", 1)[-1]
        hit, total = groups.get(point, (0, 0))
        groups[point] = (hit + (count > 0), total + 1)
    print(f"{'coverpoint':<16} {'bins hit':>9}")
    for point, (hit, total) in groups.items():
        print(f"{point:<16} {hit:>4} / {total:<4}")
    holes = [name for name, count in bins.items() if count == 0]
    print(f"{len(bins) - len(holes)} of {len(bins)} bins hit")
    for name in holes:
        print(f"hole: {name.split('.', 1)[-1]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
