#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the sources and run its test.

A mutant is killed when its test fails, including by the testbench's cycle
watchdog. A wall-clock time-out, a mutant that does not build and one whose
statement is no longer in its file are no kill, so each fails the run until
the table is brought up to date. A top-level test on the known-failure list
fails without any mutant, so it is taken out of every row's list, and a row
left with no test is no kill either.
"""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys

UNIT_BUILD = {
    "lane": ["build"],
    "acc": ["build"],
    "post": ["build"],
    "dma": ["{b}/unit/dma/wr/Vtb", "{b}/unit/dma/unit/Vtb", "{b}/unit/dma/layout/Vtb"],
}
# The lane and accumulator benches run the layout build alone for mutants:
# the lane bench holds the same 32-multiplier lanes and single lanes of 32, 4
# and 2 multipliers, every accumulator row is killed in the layout build, and
# the shipped-size benches take several times longer to compile. The DMA
# bench stops at its first failing test, since one failure is the kill.
UNIT_ARGS = {
    "lane": ["CONFIGS=layout"],
    "acc": ["CONFIGS=layout"],
    "dma": ["STOP_AT_FAIL=1"],
}
TIMEOUT = 1500


def read_table(path):
    lines = path.read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, line.split("\t"))) for line in lines[1:] if line]


def run(cmd, cwd, log):
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        try:
            return subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=TIMEOUT).returncode
        except subprocess.TimeoutExpired:
            return None


def locate(lines, hint, old):
    """Line of the mutated statement: the table's line, or else the nearest
    line holding exactly the same statement, since edits above it move it."""
    def code(i):
        return lines[i].split("//")[0].strip()
    if 0 <= hint < len(lines) and code(hint) == old:
        return hint
    found = [i for i in range(len(lines)) if code(i) == old]
    return min(found, key=lambda i: abs(i - hint)) if found else None


def mutate(archive, work, row):
    src = work / "src"
    if src.exists():
        shutil.rmtree(src)
    src.mkdir(parents=True)
    subprocess.run(["tar", "-x", "-C", str(src)], input=archive, check=True)
    path = src / row["file"]
    lines = path.read_text().split("\n")
    index = locate(lines, int(row["line"]) - 1, row["old"])
    if index is None:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("\n".join(lines))
    return src


def known_failures(root):
    path = root / "dv" / "tb" / "known_failures.txt"
    if not path.exists():
        return set()
    return {line.split()[0] for line in path.read_text().splitlines()
            if line.strip() and not line.startswith("#")}


def check(archive, work_root, row, known):
    work = work_root / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    log.write_text("")
    src = mutate(archive, work, row)
    if src is None:
        return "line-gone"
    build = "b"
    kind, what = row["test"].split(":", 1)
    if kind == "unit":
        mk = f"dv/unit/{what}/run.mk"
        targets = [t.format(b=build) for t in UNIT_BUILD[what]]
        extra = UNIT_ARGS.get(what, [])
        rc = run(["make", "-f", mk, f"BUILD={build}"] + extra + targets, src, log)
        if rc is None:
            return "timeout"
        if rc != 0:
            return "no-build"
        rc = run(["make", "-f", mk, f"BUILD={build}"] + extra + ["run"], src, log)
        return "timeout" if rc is None else ("killed" if rc != 0 else "survived")
    names = [name for name in what.split(",") if name not in known]
    with open(log, "a") as out:
        for name in what.split(","):
            if name in known:
                out.write(f"skipped {name}: on the known-failure list\n")
    if not names:
        return "no-test"
    # mutant builds leave out the line coverage of make test
    rc = run(["make", "-f", "dv/tb/top.mk", f"BUILD={build}", "BUILDS=layout", "COVERAGE_LINE=",
              f"{build}/tb/layout/obj/Vtmx_tb_top"], src, log)
    if rc is None:
        return "timeout"
    if rc != 0:
        return "no-build"
    # the test list's own run rule decides pass or fail, as in make test
    runs = src / build / "tb" / "runs"
    for name in names:
        rc = run(["make", "-f", "dv/tb/top.mk", f"BUILD={build}", "BUILDS=layout", "COVERAGE_LINE=",
                  f"TIMEOUT={TIMEOUT}", f"{build}/tb/runs/{name}.result"], src, log)
        result = runs / f"{name}.result"
        if rc is None or not result.exists():
            return "timeout" if rc is None else "no-build"
        if "wall-clock timeout" in (runs / f"{name}.log").read_text():
            return "timeout"
        if not result.read_text().startswith("PASS"):
            return "killed"
    return "survived"


def check_and_clean(archive, work_root, row, known):
    # a mutant's copy and its builds take about half a gigabyte; only the log stays
    try:
        return check(archive, work_root, row, known)
    finally:
        shutil.rmtree(work_root / row["id"] / "src", ignore_errors=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    root = pathlib.Path.cwd()
    rows = read_table(root / args.table)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waived = {}
    if (root / args.waivers).exists():
        for line in (root / args.waivers).read_text().splitlines():
            if line and not line.startswith("#"):
                ident, reason = line.split("\t", 1)
                waived[ident] = reason
    known = known_failures(root)
    work_root = root / args.build
    work_root.mkdir(parents=True, exist_ok=True)
    # committed sources only, so edits in progress never change a row
    archive = subprocess.run(["git", "archive", "HEAD", "rtl", "dv", "Makefile"], cwd=root,
                             capture_output=True, check=True).stdout
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = dict(zip([row["id"] for row in rows],
                           pool.map(lambda row: check_and_clean(archive, work_root, row, known), rows)))
    report = ["id\tunit\tresult"]
    bad = 0
    for row in rows:
        status = results[row["id"]]
        if status == "survived" and row["id"] in waived:
            status = "survived (waived: " + waived[row["id"]] + ")"
        elif status in ("survived", "timeout", "no-build", "line-gone", "no-test"):
            bad += 1
        report.append(f"{row['id']}\t{row['unit']}\t{status}")
        print(f"{row['id']} {row['unit']:7s} {status}")
    (work_root / "results.tsv").write_text("\n".join(report) + "\n")
    killed = sum(1 for s in results.values() if s == "killed")
    print(f"mutants: {killed} killed, {bad} survived, timed out, did not build or lost their line")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
