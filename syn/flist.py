#!/usr/bin/env python3
"""Print the source files of a .f list (recursing through -F), one per line."""
import pathlib
import sys


def expand(path):
    for line in path.read_text().split("\n"):
        line = line.split("//")[0].strip()
        if not line or line.startswith(("+incdir+", "-G")):
            continue
        if line.startswith("-F "):
            yield from expand(path.parent / line[3:].strip())
        else:
            yield (path.parent / line).resolve()


for name in sys.argv[1:]:
    for source in expand(pathlib.Path(name)):
        print(source)
