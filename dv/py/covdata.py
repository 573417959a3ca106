"""Reader of Verilator coverage data files."""

import re

POINT = re.compile(r"^C '(.*)' (\d+)$")


def keys_of(text):
    """Fields of one point name, such as t (type), f (file), l (line), h (hierarchy)."""
    keys = {}
    for part in text.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            keys[name] = value
    return keys


def read_points(path, kinds=None):
    """Every point of one file as (keys, count), only those of the given
    types when kinds is set. A line that is not a point or a comment raises
    ValueError, because a skipped line would drop its count silently. The
    points are yielded one by one, because a toggle window file of the
    shipped build holds millions of them."""
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            keys = keys_of(match.group(1))
            if kinds is not None and keys.get("t") not in kinds:
                continue
            yield keys, int(match.group(2))


def merge_bins(paths):
    """Covergroup bins by name (cg_output.cp_value.bf16_subnormal), hit counts
    summed over the files."""
    bins = {}
    for path in paths:
        for keys, count in read_points(path, ("covergroup",)):
            name = keys.get("h", "")
            # Verilator names the class of an embedded covergroup this way
            if name.startswith("__vlAnonCG_"):
                name = name[len("__vlAnonCG_"):]
            bins[name] = bins.get(name, 0) + count
    return bins
