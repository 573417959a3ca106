#!/usr/bin/env python3
"""Merge the line and branch coverage of the layout-build tests and report it per unit."""

import argparse
import pathlib
import subprocess
import sys
from collections import defaultdict

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "py"))
import covdata  # noqa: E402

UNITS = ["csr", "cmd", "seq", "dma", "spm", "unpack", "array", "acc", "post", "pmu"]


def fail(message):
    print(f"FAILED: {message}")
    sys.exit(1)


def unit_of(path):
    parts = path.split("/")
    if parts[0] != "rtl":
        return None
    if len(parts) == 2:
        return "top"
    if parts[1] in UNITS:
        return "tmx_" + parts[1]
    return parts[1]


def read_tests(test_list, runs, build):
    """Coverage files of the passing tests, those of one build apart, and the
    tests left out because they failed."""
    used, every, left_out = [], [], []
    for text in test_list.read_text().splitlines():
        fields = text.split()
        if not fields or fields[0].startswith("#") or len(fields) < 4:
            continue
        name = fields[0]
        result = runs / f"{name}.result"
        if not result.exists():
            fail(f"{name} has no result in {runs}")
        if not result.read_text().startswith("PASS"):
            left_out.append(name)
            continue
        data = runs / f"{name}.cov"
        if not data.exists():
            fail(f"{name} passed but wrote no coverage file {data}")
        every.append(data)
        if fields[1] == build:
            used.append(data)
    if not used:
        fail(f"no passing {build} test in {test_list}")
    return used, every, left_out


def read_points(path):
    try:
        return list(covdata.read_points(path))
    except ValueError as error:
        fail(str(error))


def read_exclusions(path):
    """Rows of file, line (or first-last), the statement on that line, the
    points (all, or kind@column), the instance (all, or the end of its
    hierarchical name) and the reason. The statement finds the line again
    after edits above it move it."""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 6 or not fields[5].strip():
            fail(f"{path}:{number}: an exclusion needs file, line, statement, points, instance and reason")
        rows.append((number, *[field.strip() for field in fields]))
    return rows


def locate(lines, hint, statement):
    def code(i):
        return lines[i].split("//")[0].strip()
    if 0 <= hint < len(lines) and code(hint) == statement:
        return hint
    found = [i for i in range(len(lines)) if code(i) == statement]
    return min(found, key=lambda i: abs(i - hint)) if found else None


def resolve_exclusions(rows, source_root):
    """Each exclusion as its number, file, set of lines, points and instance."""
    resolved = []
    for number, path, span, statement, points, instance, _ in rows:
        source = source_root / path
        if not source.exists():
            fail(f"exclusion {number}: no file {path}")
        lines = source.read_text().split("\n")
        first, _, last = span.partition("-")
        start = locate(lines, int(first) - 1, statement)
        if start is None:
            fail(f"exclusion {number}: '{statement}' is no longer in {path}")
        length = int(last) - int(first) if last else 0
        selected = None if points == "all" else set(points.split(","))
        resolved.append((number, path, set(range(start + 1, start + length + 2)), selected, instance))
    return resolved


def exclusion_of(resolved, path, line, keys):
    for number, file, lines, selected, instance in resolved:
        if file != path or line not in lines:
            continue
        if selected is not None and f"{keys.get('o', '')}@{keys.get('n', '')}" not in selected:
            continue
        if instance != "all" and not keys.get("h", "").endswith(instance):
            continue
        return number
    return None


def read_known_holes(path):
    """Covergroup bins that no test reaches yet, each with its reason."""
    known = {}
    if not path.exists():
        return known
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        name, _, reason = text.partition("\t")
        if not reason.strip():
            fail(f"{path}:{number}: a known hole needs the bin and a reason")
        known[name.strip()] = reason.strip()
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def holes_of(misses):
    """Uncovered points of one unit as runs of nearby lines, largest first."""
    runs = []
    for path in sorted({p for p, _, _ in misses}):
        lines = sorted((line, kind) for p, line, kind in misses if p == path)
        start, end, count = None, None, 0
        for line, _ in lines:
            if start is not None and line - end <= 3:
                end, count = line, count + 1
                continue
            if start is not None:
                runs.append((count, path, start, end))
            start, end, count = line, line, 1
        if start is not None:
            runs.append((count, path, start, end))
    return sorted(runs, key=lambda r: (-r[0], r[1], r[2]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default="dv/tb/tests.txt")
    parser.add_argument("--runs", required=True)
    parser.add_argument("--build", default="layout")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.tsv")
    parser.add_argument("--known-holes", default="dv/cov/known_holes.tsv")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--holes", type=int, default=5)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()

    root = pathlib.Path.cwd()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    used, every, left_out = read_tests(pathlib.Path(args.tests), pathlib.Path(args.runs), args.build)

    # merge, then annotate the sources for reading the holes
    merged = out / "merged.dat"
    command = [args.verilator_coverage, "--write", str(merged)] + [str(p) for p in used]
    if subprocess.run(command).returncode != 0 or not merged.exists():
        fail("verilator_coverage could not merge the coverage files")
    command = [args.verilator_coverage, "--annotate-all", "--annotate", str(out / "annotated"),
               str(merged)]
    if subprocess.run(command, stdout=subprocess.DEVNULL).returncode != 0:
        fail("verilator_coverage could not annotate the sources")

    exclusions = resolve_exclusions(read_exclusions(root / args.exclusions), root)
    counts = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    misses = defaultdict(list)
    used_exclusions = set()
    excluded_count = 0
    for keys, count in read_points(merged):
        kind = keys.get("t")
        path = keys.get("f", "")
        if kind not in ("line", "branch"):
            continue
        if "l" not in keys or not path:
            fail(f"a {kind} point without file or line: {keys}")
        # Verilator's own std package
        if path.startswith("/"):
            continue
        unit = unit_of(path)
        if unit is None:
            fail(f"a {kind} point in {path}, outside the RTL, so dv/cov/line.vlt is not in the build")
        line = int(keys["l"])
        number = exclusion_of(exclusions, path, line, keys)
        if number is not None:
            used_exclusions.add(number)
            excluded_count += 1
            if count:
                fail(f"exclusion {number} covers {path}:{line}, which a test reached, so its reason does not hold")
            continue
        counts[unit][kind][1] += 1
        if count:
            counts[unit][kind][0] += 1
        else:
            misses[unit].append((path, line, keys.get("o", "")))

    for unit in ["tmx_" + u for u in UNITS]:
        if not counts[unit]["line"][1] or not counts[unit]["branch"][1]:
            fail(f"no line or branch points of {unit} in the coverage data (simulator built without COVERAGE_LINE?)")
    numbers = {exclusion[0] for exclusion in exclusions}
    for number in sorted(numbers - used_exclusions):
        fail(f"exclusion {number} matches no coverage point")

    # per-unit table
    order = ["tmx_" + u for u in UNITS] + sorted(u for u in counts if not u.startswith("tmx_"))
    report = []
    report.append(f"{'unit':<12} {'lines':>17} {'branches':>17}")
    whole = {"line": [0, 0], "branch": [0, 0]}
    for unit in order:
        row = f"{unit:<12}"
        for kind in ("line", "branch"):
            hit, total = counts[unit][kind]
            whole[kind][0] += hit
            whole[kind][1] += total
            row += f" {hit:>5} / {total:<5} {percent(hit, total):5.1f}%"
        report.append(row)
    row = f"{'whole':<12}"
    for kind in ("line", "branch"):
        hit, total = whole[kind]
        row += f" {hit:>5} / {total:<5} {percent(hit, total):5.1f}%"
    report.append(row)
    report.append(f"{len(used)} passing {args.build} tests merged, {excluded_count} points excluded "
                  f"by {len(numbers)} exclusions")
    for name in left_out:
        report.append(f"left out (test failed): {name}")

    # largest holes
    report.append("")
    report.append(f"largest holes per unit (points, file, lines), annotated sources in {out / 'annotated'}")
    for unit in order:
        for count, path, start, end in holes_of(misses[unit])[:args.holes]:
            span = f"{start}" if start == end else f"{start}-{end}"
            report.append(f"{unit:<12} {count:>4}  {path}:{span}")

    all_holes = []
    for unit in order:
        for count, path, start, end in holes_of(misses[unit]):
            all_holes.append(f"{unit}\t{count}\t{path}\t{start}\t{end}")
    (out / "holes.tsv").write_text("unit\tpoints\tfile\tfirst\tlast\n" + "\n".join(all_holes) + "\n")

    # the test plan's cover points, from the passing tests of every build
    try:
        bins = covdata.merge_bins(every)
    except ValueError as error:
        fail(str(error))
    known = read_known_holes(root / args.known_holes)
    report.append("")
    bin_holes = [name for name, count in bins.items() if not count]
    hit_known = sorted(name for name in known if name not in bin_holes)
    report.append(f"covergroup bins: {len(bins) - len(bin_holes)} of {len(bins)} hit, "
                  f"over {len(every)} passing tests")
    for name in bin_holes:
        if name in known:
            report.append(f"known hole: {name} ({known[name]})")
        else:
            report.append(f"bin not hit: {name}")
    for name in hit_known:
        state = "hit now" if name in bins else "no such bin"
        report.append(f"listed as a known hole but {state}, take it off {args.known_holes}: {name}")

    # every unit of the design on its own, and the whole RTL
    below = []
    for unit in ["tmx_" + u for u in UNITS] + ["whole"]:
        figures = whole if unit == "whole" else counts[unit]
        for kind in ("line", "branch"):
            if percent(*figures[kind]) < args.target:
                below.append(f"{unit} {'lines' if kind == 'line' else 'branches'} "
                             f"{percent(*figures[kind]):.1f}%")
    line_pct = percent(*whole["line"])
    branch_pct = percent(*whole["branch"])
    report.append("")
    report.append(f"line coverage {line_pct:.1f}%, branch coverage {branch_pct:.1f}%, "
                  f"target {args.target:.0f}% each in every unit")
    text = "\n".join(report) + "\n"
    (out / "report.txt").write_text(text)
    print(text, end="")
    status = 0
    if below:
        print(f"FAILED: below {args.target:.0f}%: {', '.join(below)}")
        status = 1
    if not bins:
        print("FAILED: no covergroup bins in the coverage files")
        status = 1
    new_holes = [name for name in bin_holes if name not in known]
    if new_holes:
        print(f"FAILED: {len(new_holes)} covergroup bins not hit")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
