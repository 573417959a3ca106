#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the sources and run its test.

A mutant is killed when its test fails, including by the testbench's cycle
watchdog, or its proof's counterexample. A wall-clock time-out, an undecided
proof, a mutant that does not build and one whose statement is no longer in
its file are no kill, so each fails the run until the table is brought up to
date. A top-level test on the known-failure list
fails without any mutant, so it is taken out of every row's list, and a row
left with no test is no kill either.
"""
import argparse
import concurrent.futures
import pathlib
import shutil
import subprocess
import sys
import time

# Each unit bench runs one test at a time and stops at the first failure,
# since one failure is the kill. A bench is built only when its first test
# comes up, and the benches that compile the mutated file go first. The lane
# and accumulator benches run the layout build alone: the lane bench holds
# the same 32-multiplier lanes and single lanes of 32, 4 and 2 multipliers,
# every accumulator row is killed in the layout build, and the shipped-size
# benches take several times longer to compile.
UNIT_BENCHES = {
    "lane": {"layout": "{b}/unit/lane/layout/Vtb_lane"},
    "acc": {"layout": "{s}/{b}/unit/acc/layout/Vtb_acc"},
    "post": {"layout": "{s}/{b}/unit/post/layout/Vtb_post", "ship": "{s}/{b}/unit/post/ship/Vtb_post"},
    "dma": {"wr": "{b}/unit/dma/wr/Vtb", "unit": "{b}/unit/dma/unit/Vtb", "layout": "{b}/unit/dma/layout/Vtb"},
}
# The accumulator and post-processor benches name their sources by absolute
# path, which Verilator writes into the C++, so ROOT=. keeps every copy's C++
# the same for ccache
UNIT_ARGS = {
    "lane": ["CONFIGS=layout"],
    "acc": ["CONFIGS=layout", "ROOT=."],
    "post": ["ROOT=."],
}
# The lane bench runs all of its tests in one simulation
UNIT_WHOLE = {"lane"}
# Top-level mutant simulators carry no coverage beyond the covergroups, and
# their C++ files are compiled one by one, so that ccache rebuilds only the
# few that a mutant changes
TOP_ARGS = ["BUILDS=layout", "COVERAGE_LINE=", "VGROUPS=--output-groups 0"]
PRIME_ORDER = ["top", "dma", "lane", "acc", "post"]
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


def make_value(mk, extra, src, expr):
    out = subprocess.run(["make", "-s", "-f", mk, "BUILD=b"] + extra + ["--eval", f"print-value: ; @echo {expr}",
                          "print-value"], cwd=src, capture_output=True, text=True, check=True).stdout
    return out.split()


def bench_sources(mk, extra, src, target):
    """Prerequisites of one bench binary, from make's database."""
    out = subprocess.run(["make", "-p", "-n", "-f", mk, "BUILD=b"] + extra + [target], cwd=src,
                         capture_output=True, text=True).stdout
    for line in out.splitlines():
        if line.startswith(target + ":"):
            return line
    return ""


def check_unit(src, log, what, row):
    mk = f"dv/unit/{what}/run.mk"
    extra = UNIT_ARGS.get(what, [])
    benches = {name: path.format(b="b", s=src) for name, path in UNIT_BENCHES[what].items()}
    if what in UNIT_WHOLE:
        rc = run(["make", "-f", mk, "BUILD=b"] + extra + list(benches.values()), src, log)
        if rc is None:
            return "timeout", "", ""
        if rc != 0:
            return "no-build", "", ""
        rc = run(["make", "-f", mk, "BUILD=b"] + extra + ["run"], src, log)
        return ("timeout" if rc is None else ("killed" if rc != 0 else "survived")), what, ""
    tests = make_value(mk, extra, src, "$(TESTS)")
    def compiles(name):
        return any(token == row["file"] or token.endswith("/" + row["file"])
                   for token in bench_sources(mk, extra, src, benches[name]).split())
    order = sorted(benches, key=lambda name: not compiles(name))
    built = set()
    for bench in order:
        skip = [arg for name in benches if name != bench and name not in built for arg in ("-o", benches[name])]
        rc = run(["make", "-f", mk, "BUILD=b"] + extra + skip + [benches[bench]], src, log)
        if rc is None:
            return "timeout", "", bench
        if rc != 0:
            return "no-build", "", bench
        built.add(bench)
        for test in tests:
            if test.split(":")[0] != bench:
                continue
            rc = run(["make", "-f", mk, "BUILD=b", f"TESTS={test}"] + extra + skip + ["run"], src, log)
            if rc is None:
                return "timeout", test, bench
            if rc != 0:
                return "killed", test, bench
    return "survived", "", ",".join(order)


def check_top(src, log, names):
    rc = run(["make", "-f", "dv/tb/top.mk", "BUILD=b"] + TOP_ARGS + ["b/tb/layout/obj/Vtmx_tb_top"], src, log)
    if rc is None:
        return "timeout", ""
    if rc != 0:
        return "no-build", ""
    # the test list's own run rule decides pass or fail, as in make test
    runs = src / "b" / "tb" / "runs"
    for name in names:
        rc = run(["make", "-f", "dv/tb/top.mk", "BUILD=b"] + TOP_ARGS + [f"TIMEOUT={TIMEOUT}",
                  f"b/tb/runs/{name}.result"], src, log)
        result = runs / f"{name}.result"
        if rc is None or not result.exists():
            return ("timeout" if rc is None else "no-build"), name
        if "wall-clock timeout" in (runs / f"{name}.log").read_text():
            return "timeout", name
        if not result.read_text().startswith("PASS"):
            return "killed", name
    return "survived", ""


def prove(src, log, what):
    """Every task of dv/formal/tmx_<what>.sby on the mutated copy. A
    counterexample in any task is a kill. An error, a time-out or an undecided
    proof is no kill, and a proof that passes in every task is a survivor."""
    prefix = pathlib.Path("b") / "formal" / what
    rc = run(["sby", "-f", "--prefix", str(prefix), f"dv/formal/tmx_{what}.sby"], src, log)
    if rc is None:
        return "timeout"
    tasks = subprocess.run(["sby", "--dumptasks", f"dv/formal/tmx_{what}.sby"], cwd=src,
                           capture_output=True, text=True).stdout.split()
    if not tasks:
        return "no-build"
    status = []
    for task in tasks:
        path = src / f"{prefix}_{task}" / "status"
        status.append(path.read_text().split()[0] if path.exists() else "ERROR")
    with open(log, "a") as out:
        out.write("proof: " + " ".join(f"{t}={s}" for t, s in zip(tasks, status)) + "\n")
    if "FAIL" in status:
        return "killed"
    if "ERROR" in status:
        return "no-build"
    return "survived" if all(s == "PASS" for s in status) else "undecided"


def check(archive, work_root, row, known):
    work = work_root / row["id"]
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    log.write_text("")
    src = mutate(archive, work, row)
    if src is None:
        return "line-gone", ""
    kind, what = row["test"].split(":", 1)
    if kind == "formal":
        return prove(src, log, what), what
    if kind == "unit":
        status, test, bench = check_unit(src, log, what, row)
        return status, f"{bench} {test}".strip()
    names = [name for name in what.split(",") if name not in known]
    with open(log, "a") as out:
        for name in what.split(","):
            if name in known:
                out.write(f"skipped {name}: on the known-failure list\n")
    if not names:
        return "no-test", ""
    return check_top(src, log, names)


def prime(archive, work_root, key):
    """Build one bench or simulator from the unmutated sources, so that the
    mutants of that kind find its unchanged objects in ccache."""
    work = work_root / f"base_{key}"
    src = work / "src"
    shutil.rmtree(work, ignore_errors=True)
    src.mkdir(parents=True)
    log = work / "log.txt"
    subprocess.run(["tar", "-x", "-C", str(src)], input=archive, check=True)
    if key == "top":
        cmd = ["make", "-f", "dv/tb/top.mk", "BUILD=b"] + TOP_ARGS + ["b/tb/layout/obj/Vtmx_tb_top"]
    else:
        cmd = (["make", "-f", f"dv/unit/{key}/run.mk", "BUILD=b"] + UNIT_ARGS.get(key, [])
               + [path.format(b="b", s=src) for path in UNIT_BENCHES[key].values()])
    try:
        return run(cmd, src, log) == 0
    finally:
        shutil.rmtree(src, ignore_errors=True)


def row_key(row):
    kind, what = row["test"].split(":", 1)
    return {"unit": what, "top": "top"}.get(kind)


def check_and_clean(archive, work_root, row, known, primes):
    # a mutant's copy and its builds take about half a gigabyte; only the log stays
    if row_key(row):
        primes[row_key(row)].result()
    start = time.time()
    try:
        status, test = check(archive, work_root, row, known)
        return status, test, int(time.time() - start)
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
    # The unmutated builds run one after another before the rows of their
    # kind, the top-level simulator first. make test builds the same unit
    # benches at the same time, so by the time their turn comes most of
    # their objects are already in ccache. The top-level rows go last.
    keys = [key for key in PRIME_ORDER if key in {row_key(row) for row in rows}]
    primes = {key: concurrent.futures.Future() for key in keys}
    order = sorted(rows, key=lambda row: row_key(row) == "top")

    def prime_all():
        for key in keys:
            try:
                primes[key].set_result(prime(archive, work_root, key))
            except Exception:
                primes[key].set_result(False)

    with concurrent.futures.ThreadPoolExecutor(args.jobs + 1) as pool:
        pool.submit(prime_all)
        results = dict(zip([row["id"] for row in order],
                           pool.map(lambda row: check_and_clean(archive, work_root, row, known, primes), order)))
    for key, future in primes.items():
        if not future.result():
            print(f"unmutated {key} build failed, see {work_root}/base_{key}/log.txt")
    report = ["id\tunit\tresult\ttest\tseconds"]
    bad = 0
    for row in rows:
        status, test, seconds = results[row["id"]]
        if status == "survived" and row["id"] in waived:
            status = "survived (waived: " + waived[row["id"]] + ")"
        elif status in ("survived", "timeout", "no-build", "line-gone", "no-test", "undecided"):
            bad += 1
        report.append(f"{row['id']}\t{row['unit']}\t{status}\t{test}\t{seconds}")
        print(f"{row['id']} {row['unit']:7s} {status:9s} {seconds:5d} s  {test}")
    (work_root / "results.tsv").write_text("\n".join(report) + "\n")
    killed = sum(1 for s in results.values() if s[0] == "killed")
    print(f"mutants: {killed} killed, {bad} survived, timed out, did not build or lost their line")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
