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
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
import time

# Each unit bench runs one test at a time and stops at the first failure,
# since one failure is the kill. A bench is built only when its first test
# comes up, and the benches that compile the mutated file go first, unless
# dv/mutants/order.tsv names the test that killed the row last time, which
# then runs ahead of every other. The lane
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
UNIT_ARGS = {
    "lane": ["CONFIGS=layout"],
    "acc": ["CONFIGS=layout"],
}
# The lane bench runs all of its tests in one simulation
UNIT_WHOLE = {"lane"}
# A mutant's simulator and benches are built exactly as make test builds the
# unmutated ones, without Verilator's grouping of the C++ files, so that
# ccache recompiles only the few files that the fault changes. With grouping,
# one fault in the accumulator bench recompiled 130 of the bench's 202 CPU
# seconds, and without it 22.
TOP_ARGS = ["BUILDS=layout"]
# The unmutated builds are make test's own, made in its build folder under the
# same locks, so a CI run compiles each of them once for both targets
PRIME_ORDER = ["dma", "acc", "lane", "post", "top"]
# Proof rows (None) need no build, so they go first, then the unit rows,
# longest kind first, and the top level last, whose simulator make test
# builds after the shipped ones
ROW_ORDER = [None, "dma", "acc", "lane", "post", "top"]
TIMEOUT = 1500
# Builds get longer, because a prime that times out leaves every row of its
# kind to compile the whole simulator on a loaded machine
BUILD_TIMEOUT = 5400


def read_table(path):
    lines = path.read_text().splitlines()
    head = lines[0].split("\t")
    return [dict(zip(head, line.split("\t"))) for line in lines[1:] if line]


def run(cmd, cwd, log, timeout=TIMEOUT):
    """Exit code of the command, or None on a time-out, its own or one that
    a bench's run rule reports as a wall-clock timeout."""
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        start = out.tell()
        # a time-out stops the whole process group, since compilers and
        # simulators left running would hold their cores and lose their folder
        process = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            rc = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
    if rc != 0:
        with open(log, encoding="utf-8", errors="replace") as text:
            text.seek(start)
            if "wall-clock timeout" in text.read():
                return None
    return rc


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


def first_of(items, first):
    """The same items with the hinted one moved to the front."""
    return sorted(items, key=lambda item: item != first)


def check_unit(src, log, what, row, first):
    mk = f"dv/unit/{what}/run.mk"
    extra = UNIT_ARGS.get(what, [])
    benches = {name: path.format(b="b", s=src) for name, path in UNIT_BENCHES[what].items()}
    if what in UNIT_WHOLE:
        rc = run(["make", "-f", mk, "BUILD=b"] + extra + list(benches.values()), src, log, BUILD_TIMEOUT)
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
    # a bench without the mutated file runs the unmutated design, which passes
    order = first_of([name for name in benches if compiles(name)], first.split(":")[0])
    if not order:
        return "no-test", "", ""
    tests = first_of(tests, first)
    built = set()
    for bench in order:
        skip = [arg for name in benches if name != bench and name not in built for arg in ("-o", benches[name])]
        rc = run(["make", "-f", mk, "BUILD=b"] + extra + skip + [benches[bench]], src, log, BUILD_TIMEOUT)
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
    rc = run(["make", "-f", "dv/tb/top.mk", "BUILD=b"] + TOP_ARGS + ["b/tb/layout/obj/Vtmx_tb_top"], src, log,
             BUILD_TIMEOUT)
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
    """The tasks of dv/formal/tmx_<what>.sby on the mutated copy, one at a
    time in the file's order within one time-out. A counterexample in any task
    is a kill and ends the row, since a cover task left running after it can
    take longer than the whole proof. An error, a time-out or an undecided
    proof is no kill, and a proof that passes in every task is a survivor."""
    prefix = pathlib.Path("b") / "formal" / what
    tasks = subprocess.run(["sby", "--dumptasks", f"dv/formal/tmx_{what}.sby"], cwd=src,
                           capture_output=True, text=True).stdout.split()
    if not tasks:
        return "no-build"
    deadline = time.monotonic() + TIMEOUT
    status = []
    for task in tasks:
        left = deadline - time.monotonic()
        if left <= 0 or run(["sby", "-f", "--prefix", str(prefix), f"dv/formal/tmx_{what}.sby", task],
                            src, log, left) is None:
            return "timeout"
        path = src / f"{prefix}_{task}" / "status"
        status.append(path.read_text().split()[0] if path.exists() else "ERROR")
        if status[-1] == "FAIL":
            break
    with open(log, "a") as out:
        out.write("proof: " + " ".join(f"{t}={s}" for t, s in zip(tasks, status)) + "\n")
    if "FAIL" in status:
        return "killed"
    if "ERROR" in status:
        return "no-build"
    return "survived" if all(s == "PASS" for s in status) else "undecided"


def check(archive, work_root, row, known, first):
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
        status, test, bench = check_unit(src, log, what, row, first)
        return status, f"{bench} {test}".strip()
    names = first_of([name for name in what.split(",") if name not in known], first)
    with open(log, "a") as out:
        for name in what.split(","):
            if name in known:
                out.write(f"skipped {name}: on the known-failure list\n")
    if not names:
        return "no-test", ""
    return check_top(src, log, names)


def prime(root, share, work_root, key):
    """Build one bench or simulator from the unmutated sources in make test's
    build folder, so that the mutants of that kind find its unchanged objects
    in ccache. make test may be building it at the same time, so the build
    holds the lock that make test's build holds."""
    work = work_root / f"base_{key}"
    work.mkdir(parents=True, exist_ok=True)
    log = work / "log.txt"
    log.write_text("")
    if key == "top":
        cmd = ["make", "-f", "dv/tb/top.mk", f"BUILD={share}", f"{share}/tb/layout/obj/Vtmx_tb_top"]
    else:
        (root / share / "unit").mkdir(parents=True, exist_ok=True)
        cmd = (["flock", f"{share}/unit/{key}.lock", "make", "-f", f"dv/unit/{key}/run.mk", f"BUILD={share}"]
               + UNIT_ARGS.get(key, []) + [path.format(b=share, s=root) for path in UNIT_BENCHES[key].values()])
    return run(cmd, root, log, BUILD_TIMEOUT) == 0


def row_key(row):
    kind, what = row["test"].split(":", 1)
    return {"unit": what, "top": "top"}.get(kind)


def check_and_clean(archive, work_root, row, known, first):
    # a mutant's copy and its builds take about half a gigabyte; only the log stays
    start = time.time()
    try:
        status, test = check(archive, work_root, row, known, first)
        return status, test, int(time.time() - start)
    finally:
        shutil.rmtree(work_root / row["id"] / "src", ignore_errors=True)


def schedule(tasks, jobs):
    """Run (name, needs, action) tasks on jobs workers. A worker takes the
    first task in list order whose needed task has finished, so no worker
    waits while any task could start. Returns each result, start and end
    time."""
    results, started, ended = {}, {}, {}
    pending = list(tasks)
    lock = threading.Condition()
    origin = time.time()

    def worker():
        while True:
            with lock:
                while True:
                    task = next((t for t in pending if t[1] is None or t[1] in ended), None)
                    if task or not pending:
                        break
                    lock.wait()
                if task is None:
                    return
                pending.remove(task)
                started[task[0]] = int(time.time() - origin)
            try:
                result = task[2]()
            except Exception as error:
                result = error
            with lock:
                results[task[0]] = result
                ended[task[0]] = int(time.time() - origin)
                lock.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    return results, started, ended


def read_order(path):
    if not path.exists():
        return {}
    return dict(line.split("\t")[:2] for line in path.read_text().splitlines()
                if line and not line.startswith("#"))


def save_order(path, rows, results_path):
    """Write the test that killed each row in a full run's results, to be
    run first from then on."""
    results = {row["id"]: row for row in read_table(results_path)}
    lines = ["# Written by dv/mutants/run.py --save-order from the results of a full run",
             "# id\ttest that killed the row, run first"]
    for row in rows:
        kind, what = row["test"].split(":", 1)
        result = results.get(row["id"], {})
        if result.get("result") == "killed" and (kind == "top" or (kind == "unit" and what not in UNIT_WHOLE)):
            lines.append(f"{row['id']}\t{result['test'].split()[-1]}")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--order", default="dv/mutants/order.tsv")
    parser.add_argument("--save-order", action="store_true")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--share", default="build", help="build folder of make test, whose builds are reused")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    root = pathlib.Path.cwd()
    rows = read_table(root / args.table)
    work_root = root / args.build
    if args.save_order:
        save_order(root / args.order, rows, work_root / "results.tsv")
        return
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waived = {}
    if (root / args.waivers).exists():
        for line in (root / args.waivers).read_text().splitlines():
            if line and not line.startswith("#"):
                ident, reason = line.split("\t", 1)
                waived[ident] = reason
    known = known_failures(root)
    order = read_order(root / args.order)
    work_root.mkdir(parents=True, exist_ok=True)
    # committed sources only, so edits in progress never change a row
    archive = subprocess.run(["git", "archive", "HEAD", "rtl", "dv", "Makefile"], cwd=root,
                             capture_output=True, check=True).stdout

    # Each kind of row waits for its own unmutated build only, which puts the
    # unchanged objects into ccache before the rows of that kind compile
    kinds = {row_key(row) for row in rows}
    tasks = [(f"base_{key}", None, lambda key=key: prime(root, args.share, work_root, key))
             for key in PRIME_ORDER if key in kinds]
    rank = {kind: index for index, kind in enumerate(ROW_ORDER)}
    primed = {name for name, _, _ in tasks}
    for row in sorted(rows, key=lambda row: rank.get(row_key(row), len(rank))):
        needs = f"base_{row_key(row)}"
        tasks.append((row["id"], needs if needs in primed else None,
                      lambda row=row: check_and_clean(archive, work_root, row, known, order.get(row["id"], ""))))
    results, started, ended = schedule(tasks, args.jobs)

    for key in PRIME_ORDER:
        name = f"base_{key}"
        if name in results:
            print(f"unmutated {key} build from {started[name]} s to {ended[name]} s")
            if results[name] is not True:
                print(f"unmutated {key} build failed, see {work_root}/{name}/log.txt")
    report = ["id\tunit\tresult\ttest\tstart\tseconds"]
    bad = 0
    for row in rows:
        result = results[row["id"]]
        if isinstance(result, Exception):
            result = (f"error ({result})", "", 0)
            results[row["id"]] = result
        status, test, seconds = result
        if status == "survived" and row["id"] in waived:
            status = "survived (waived: " + waived[row["id"]] + ")"
        elif status != "killed":
            bad += 1
        report.append(f"{row['id']}\t{row['unit']}\t{status}\t{test}\t{started[row['id']]}\t{seconds}")
        print(f"{row['id']} {row['unit']:7s} {status:9s} {seconds:5d} s  {test}")
    (work_root / "results.tsv").write_text("\n".join(report) + "\n")
    killed = sum(1 for s in results.values() if isinstance(s, tuple) and s[0] == "killed")
    first = min(started[row["id"]] for row in rows) if rows else 0
    print(f"first mutant started {first} s into the run")
    print(f"mutants: {killed} killed, {bad} survived, timed out, did not build or lost their line")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
