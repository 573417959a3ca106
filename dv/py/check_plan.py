#!/usr/bin/env python3
"""Check that the test plan names every test of the top-level list and of the unit benches."""
import os
import re
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")


def main():
    plan = open(os.path.join(ROOT, "doc", "test_plan.rst")).read()
    named = set(re.findall(r"``([A-Za-z0-9_]+)``", plan))
    missing = []
    count = 0
    for line in open(os.path.join(ROOT, "dv", "tb", "tests.txt")):
        fields = line.split()
        if len(fields) < 4 or line.startswith("#"):
            continue
        count += 1
        # the plan names a run, its test, or the run without its build or
        # seed suffix, since several runs of the list may share one row
        base = re.sub(r"(_ship|_layout|_[2-9])+$", "", fields[0])
        if not {fields[0], fields[2], base} & named:
            missing.append(fields[0])
    # unit benches list their cases as build:test:seed in their run.mk
    units = os.path.join(ROOT, "dv", "unit")
    for bench in sorted(os.listdir(units)):
        path = os.path.join(units, bench, "run.mk")
        if not os.path.exists(path):
            continue
        for case in re.findall(r"\b(?:unit|layout|ship|model|macros):([A-Za-z0-9_]+)(?::\d+)?\b", open(path).read()):
            count += 1
            if case not in named:
                missing.append(f"{bench}:{case}")
    if count == 0:
        print("check_plan: no tests found")
        return 1
    if missing:
        for name in sorted(set(missing)):
            print(f"check_plan: {name} is not in the test plan")
        return 1
    print(f"check_plan: the test plan names all {count} listed tests")
    return 0


if __name__ == "__main__":
    sys.exit(main())
