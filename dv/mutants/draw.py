#!/usr/bin/env python3
"""Draw the mutation lines once and write the mutant table.

Lines are drawn with shuf from a fixed random source, half from control units
and half from datapath units, and each line gets the first operator of a fixed
list (rotated by the row number) that applies to it. Later draws only add rows,
either one per named unit (--add) or a share drawn from the lines changed since
a git reference (--since), with the same random source, operators and halves.
"""
import argparse
import math
import pathlib
import re
import subprocess
import sys

CONTROL = ["csr", "cmd", "seq", "dma", "pmu"]
DATAPATH = ["spm", "unpack", "array", "acc", "post"]

# (name, pattern, replacement), applied to the first match on the line
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("lt-le", r"(?<![<=!>])<(?![<=])", "<="),
    ("ge-gt", r">=", ">"),
    ("add-sub", r"(?<=\s)\+(?=\s)", "-"),
    ("sub-add", r"(?<=\s)-(?=\s)", "+"),
    ("band-bor", r"(?<=\s)&(?=\s)", "|"),
    ("bit-flip", r"1'b0", "1'b1"),
    ("bit-flip1", r"1'b1", "1'b0"),
    ("not-drop", r"!(?=[A-Za-z_(])", ""),
]

SKIP = re.compile(r"^\s*(//|localparam|parameter|input|output|wire\s|reg\s|genvar|integer|`|module|endmodule|\)|\(|assert|cover)")
# elaboration-time lines: loop headers and generate conditions
ELAB = re.compile(r"\bfor\s*\(|begin\s*:\s*g_")

# rows of the first draw, and the fewest rows a draw of changed lines adds
BASE_COUNT = 30
SINCE_LEAST = 6


def changed_lines(root, ref):
    """Line numbers, per RTL file, that were added or changed since ref.
    Edits of whitespace alone do not count."""
    diff = subprocess.run(["git", "diff", "-w", "-U0", ref, "--", "rtl"], cwd=root,
                          capture_output=True, text=True, check=True).stdout
    lines = {}
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        elif text.startswith("@@") and path:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
            start, count = int(match.group(1)), int(match.group(2) or "1")
            lines.setdefault(path, set()).update(range(start, start + count))
    return lines


def logic_lines(root, changed):
    """Lines of the RTL that hold code, in all and among the changed ones."""
    total = new = 0
    for path in sorted((root / "rtl").rglob("*.v")):
        numbers = changed.get(path.relative_to(root).as_posix(), set())
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if text.split("//")[0].strip():
                total += 1
                new += number in numbers
    return total, new


def candidates(root, units, only=None):
    rows = []
    for unit in units:
        for path in sorted((root / "rtl" / unit).glob("*.v")):
            name = path.relative_to(root).as_posix()
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//")[0]
                if not code.strip() or SKIP.match(text) or ELAB.search(code):
                    continue
                if only is not None and number not in only.get(name, ()):
                    continue
                if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                    rows.append((unit, name, number, text))
    return rows


def shuffle(items, seed):
    listing = "\n".join(str(index) for index in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1048576"],
                            capture_output=True, check=True).stdout
    pathlib.Path("/tmp/tmx_shuf_source").write_bytes(source)
    out = subprocess.run(["shuf", "--random-source=/tmp/tmx_shuf_source"],
                         input=listing, capture_output=True, text=True, check=True).stdout
    return [items[int(line)] for line in out.split()]


def mutate(text, row):
    code = text.split("//")[0]
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(row + offset) % len(OPERATORS)]
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return name, new.rstrip()
    return None, None


def add_rows(root, out, args):
    """Append one new row per unit, on lines not yet in the table, and with
    --since on lines changed since that reference only."""
    tests = dict(line.split("\t")[:2] for line in (root / args.tests).read_text().splitlines()
                 if line and not line.startswith("#"))
    lines = out.read_text().splitlines()
    taken = {(line.split("\t")[2], line.split("\t")[3]) for line in lines[1:]}
    row = max(int(line.split("\t")[0][1:]) for line in lines[1:]) + 1
    only = changed_lines(root, args.since) if args.since else None
    for unit in args.add:
        pool = [c for c in shuffle(candidates(root, [unit], only), f"{args.seed}-add{row}")
                if (c[1], str(c[2])) not in taken]
        _, path, number, text = pool[0]
        name, new = mutate(text, row)
        lines.append("\t".join([f"m{row:02d}", unit, path, str(number), name,
                                 text.split("//")[0].strip(), new.strip(), tests[unit]]))
        taken.add((path, str(number)))
        row += 1
    out.write_text("\n".join(lines) + "\n")
    print(f"added {len(args.add)} rows to {out}")


def add_since(root, out, args):
    """Append rows drawn from the lines changed since a git reference, half in
    control units and half in datapath units as in the first draw. Unless
    given, the count is the changed share of the RTL's code lines applied to
    the first draw's rows, rounded up, and never below SINCE_LEAST."""
    tests = dict(line.split("\t")[:2] for line in (root / args.tests).read_text().splitlines()
                 if line and not line.startswith("#"))
    changed = changed_lines(root, args.since)
    total, new = logic_lines(root, changed)
    count = args.count or max(SINCE_LEAST, math.ceil(BASE_COUNT * new / total))
    print(f"{new} of {total} code lines changed since {args.since}, {count} rows")
    lines = out.read_text().splitlines()
    taken = set()
    for line in lines[1:]:
        fields = line.split("\t")
        taken.update({(fields[2], fields[3]), (fields[2], fields[5])})
    row = max(int(line.split("\t")[0][1:]) for line in lines[1:]) + 1
    half = count // 2
    picked = []
    for units, share in ((CONTROL, half), (DATAPATH, count - half)):
        pool = [c for c in shuffle(candidates(root, units, changed), args.seed)
                if (c[1], str(c[2])) not in taken and (c[1], c[3].split("//")[0].strip()) not in taken]
        if len(pool) < share:
            sys.exit(f"only {len(pool)} changed lines to draw from in {', '.join(units)}")
        picked += pool[:share]
    for unit, path, number, text in picked:
        name, new_text = mutate(text, row)
        lines.append("\t".join([f"m{row:02d}", unit, path, str(number), name,
                                 text.split("//")[0].strip(), new_text.strip(), tests[unit]]))
        row += 1
    out.write_text("\n".join(lines) + "\n")
    print(f"added {len(picked)} rows to {out}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--count", type=int, default=None)
    parser.add_argument("--seed", default="tuloma")
    parser.add_argument("--out", default="dv/mutants/table.tsv")
    parser.add_argument("--tests", default="dv/mutants/tests.tsv")
    parser.add_argument("--add", nargs="*", default=None, metavar="UNIT",
                        help="add one row per named unit to the existing table")
    parser.add_argument("--since", metavar="REF",
                        help="draw only from the lines changed since this git reference: "
                        "a share of rows, or with --add one row per unit")
    args = parser.parse_args()
    root = pathlib.Path(args.root)
    out = root / args.out
    if out.exists() and args.add is None and args.since is None:
        sys.exit(f"{out} exists: the table is drawn once, later draws only add rows")
    if args.add is not None:
        add_rows(root, out, args)
        return
    if args.since is not None:
        add_since(root, out, args)
        return
    tests = dict(line.split("\t")[:2] for line in (root / args.tests).read_text().splitlines()
                 if line and not line.startswith("#"))
    count = args.count or BASE_COUNT
    half = count // 2
    picked = []
    for units, share in ((CONTROL, half), (DATAPATH, count - half)):
        picked += shuffle(candidates(root, units), args.seed)[:share]
    lines = ["id\tunit\tfile\tline\toperator\told\tnew\ttest"]
    for row, (unit, path, number, text) in enumerate(picked, 1):
        name, new = mutate(text, row)
        lines.append("\t".join([f"m{row:02d}", unit, path, str(number), name,
                                text.split("//")[0].strip(), new.strip(), tests[unit]]))
    out.write_text("\n".join(lines) + "\n")
    print(f"wrote {len(picked)} rows to {out}")


if __name__ == "__main__":
    main()
