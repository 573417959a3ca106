#!/usr/bin/env python3
"""Toggle checks of the energy tests, read from Verilator coverage windows.

The test writes a manifest with one check per line:
  ratio NAME SCOPES SELECT FILE FILE_REF LIMIT_PCT   toggles of FILE at most LIMIT_PCT of FILE_REF
  zero  NAME SCOPES SELECT FILE CYCLES               no toggle in FILE
  equal NAME SCOPES SELECT FILE FILE_REF [SKIP]      the same toggles per signal in both,
                                                     signals in the comma list SKIP left out
  rose  NAME ram SIGNAL FILE                         SIGNAL rose in every RAM wrapper
  fell  NAME ram SIGNAL FILE                         SIGNAL fell in every RAM wrapper
  held  NAME SCOPES FILE SPEC [SPEC ...]             the held bits of every SPEC do not toggle,
                                                     and the other watched bits do
A SPEC is SIGNAL:SLOT_W:SLOTS:QUAD:POSITIONS:LOW-HIGH. The low SLOTS * SLOT_W
bits of SIGNAL are watched, and bits LOW to HIGH of a slot s with s % QUAD in
the comma list POSITIONS are held (a:8:32:4:1,2,3:0-7 holds three slots of
every quad of a).
SCOPES is a comma list of instances under the top level (u_array,u_acc).
SELECT is "regs" (signals named *_reg) or "all". With "all", a signal named
clk that rises in every cycle of the window is the free-running clock and is
not counted, and neither is the sleep input of a RAM wrapper, of tmx_acc or
of its drain buffer, which all carry the SRAM sleep of tmx_pmu.
"""

import os
import pathlib
import re
import sys
from collections import defaultdict

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "py"))
import covdata  # noqa: E402

TOP = "tmx_tb_top.dut."


def read_toggles(path, scopes, ram_signals, registers_only):
    """Map (hierarchy, signal, direction, page) to count for the toggle points
    under the scopes (registers only if no check of the file reads more), and
    for the named signals of every RAM wrapper."""
    prefixes = [TOP + scope for scope in scopes]
    points = {}
    for fields, count in covdata.read_points(path, ("toggle",)):
        hierarchy = fields["h"]
        signal, _, direction = fields["o"].rpartition(":")
        page = fields.get("page", "")
        inside = in_scopes(hierarchy, prefixes) and (is_register(signal) or not registers_only)
        if not inside and not ("tmx_ram" in page and signal in ram_signals):
            continue
        key = (sys.intern(hierarchy), sys.intern(signal), sys.intern(direction), sys.intern(page))
        points[key] = count
    return points


def files_read(words):
    """The window files of one manifest line, each with the scopes, whether
    only registers are read there, and the RAM wrapper signals that its check
    reads."""
    kind = words[0]
    if kind in ("ratio", "equal"):
        return [(path, words[2].split(","), words[3] == "regs", ())
                for path in (words[4], words[5])]
    if kind == "zero":
        return [(words[4], words[2].split(","), words[3] == "regs", ())]
    if kind == "held":
        return [(words[3], words[2].split(","), False, ())]
    if kind in ("rose", "fell"):
        return [(words[4], (), True, (words[3],))]
    return []


def base_name(signal):
    return re.sub(r"\[[^\]]*\]", "", signal.split(".")[-1])


def is_register(signal):
    return base_name(signal).endswith("_reg")


def in_scopes(hierarchy, prefixes):
    return any(hierarchy == prefix or hierarchy.startswith(prefix + ".") for prefix in prefixes)


def selected(points, scopes, select, cycles=None):
    prefixes = [TOP + scope for scope in scopes.split(",")]
    chosen = {}
    for key, count in points.items():
        hierarchy, signal, direction, page = key
        if not in_scopes(hierarchy, prefixes):
            continue
        name = base_name(signal)
        if select == "regs":
            if not is_register(signal):
                continue
        elif select == "all":
            if name == "sleep" and "tmx_ram" in page:
                continue
            if name == "sleep" and hierarchy in (TOP + "u_acc", TOP + "u_acc.u_drain"):
                continue
            if name == "clk" and cycles is not None and points.get(
                    (hierarchy, signal, "0->1", page), -1) >= cycles:
                continue
        chosen[key] = count
    return chosen


def lane_of(hierarchy):
    match = re.search(r"(u_array|u_acc)\.(g_row\[\d+\](\.g_col\[\d+\])?)", hierarchy)
    return match.group(0) if match else None


def per_lane(points):
    lanes = defaultdict(int)
    for (hierarchy, _, _, _), count in points.items():
        lane = lane_of(hierarchy)
        if lane:
            lanes[lane] += count
    return lanes


def result(name, value, unit, target, met):
    verdict = "MET" if met else "MISSED"
    print(f"RESULT {name} = {value:.2f} {unit} (target {target}) {verdict}")


def check(words, load):
    kind, name = words[0], words[1]
    if kind == "ratio":
        scopes, select, path, reference = words[2], words[3], words[4], words[5]
        # a limit of "none" reports the ratio without a target
        limit = None if words[6] == "none" else float(words[6])
        measured = selected(load(path), scopes, select)
        base = selected(load(reference), scopes, select)
        if not base or sum(base.values()) == 0:
            print(f"ERROR {name}: no {select} toggles under {scopes} in {reference}")
            return False
        ratio = 100.0 * sum(measured.values()) / sum(base.values())
        print(f"INFO {name}: {sum(measured.values())} toggles against {sum(base.values())} "
              f"over {len(base) // 2} signal bits")
        lanes_measured = per_lane(measured)
        lanes_base = per_lane(base)
        for lane in sorted(lanes_base):
            print(f"INFO {name}: {lane} {lanes_measured.get(lane, 0)} of {lanes_base[lane]}")
        if limit is None:
            print(f"RESULT {name} = {ratio:.2f} % (no stated target)")
            return True
        result(name, ratio, "%", f"<= {limit:g}", ratio <= limit)
        return ratio <= limit
    if kind == "zero":
        scopes, select, path, cycles = words[2], words[3], words[4], int(words[5])
        points = load(path)
        measured = selected(points, scopes, select, cycles)
        total = sum(measured.values())
        if not measured:
            print(f"ERROR {name}: no toggle points under {scopes} in {path}")
            return False
        busy = sorted(((count, key) for key, count in measured.items() if count), reverse=True)
        for count, (hierarchy, signal, direction, _) in busy[:20]:
            print(f"INFO {name}: {hierarchy}.{signal} {direction} {count}")
        print(f"INFO {name}: {len(measured) // 2} signal bits watched over {cycles} cycles")
        result(name, total, "toggles", "0", total == 0)
        return total == 0
    if kind == "equal":
        scopes, select, path, reference = words[2], words[3], words[4], words[5]
        skip = set(words[6].split(",")) if len(words) > 6 else set()
        measured = selected(load(path), scopes, select)
        base = selected(load(reference), scopes, select)
        if skip:
            measured = {key: n for key, n in measured.items() if base_name(key[1]) not in skip}
            base = {key: n for key, n in base.items() if base_name(key[1]) not in skip}
            print(f"INFO {name}: signals named {', '.join(sorted(skip))} are not compared")
        if not base or sum(base.values()) == 0:
            print(f"ERROR {name}: no {select} toggles under {scopes} in {reference}")
            return False
        differ = [key for key in set(measured) | set(base) if measured.get(key, 0) != base.get(key, 0)]
        for hierarchy, signal, direction, _ in sorted(differ)[:20]:
            key = (hierarchy, signal, direction, _)
            print(f"INFO {name}: {hierarchy}.{signal} {direction} "
                  f"{measured.get(key, 0)} against {base.get(key, 0)}")
        extra = sum(measured.values()) - sum(base.values())
        print(f"INFO {name}: {sum(measured.values())} toggles against {sum(base.values())}, "
              f"{len(differ)} points differ")
        result(name, extra, "extra toggles", "0", not differ)
        return not differ
    if kind in ("rose", "fell"):
        signal, path = words[3], words[4]
        direction = "0->1" if kind == "rose" else "1->0"
        rams = {key: count for key, count in load(path).items()
                if "tmx_ram" in key[3] and key[1] == signal and key[2] == direction}
        if not rams:
            print(f"ERROR {name}: no {signal} toggle points of RAM wrappers in {path}")
            return False
        missing = [key[0] for key, count in rams.items() if count == 0]
        for hierarchy in sorted(missing)[:20]:
            print(f"INFO {name}: {hierarchy}.{signal} never went {direction}")
        print(f"INFO {name}: {len(rams) - len(missing)} of {len(rams)} RAM wrappers went {direction}")
        result(name, len(rams) - len(missing), "RAMs", f"{len(rams)}", not missing)
        return not missing
    if kind == "held":
        scopes, path = words[2], words[3]
        specs = {}
        for spec in words[4:]:
            signal, slot_w, slots, quad, positions, span = spec.split(":")
            low, high = (int(x) for x in span.split("-"))
            specs[signal] = (int(slot_w), int(slots), int(quad),
                             {int(x) for x in positions.split(",")}, low, high)
        if not specs:
            print(f"ERROR {name}: no held bits named")
            return False
        held = 0
        used = 0
        points = {signal: 0 for signal in specs}
        busy = []
        for key, count in selected(load(path), scopes, "all").items():
            match = re.fullmatch(r"(\w+)\[(\d+)\]", key[1].split(".")[-1])
            if not match or match.group(1) not in specs:
                continue
            slot_w, slots, quad, positions, low, high = specs[match.group(1)]
            bit = int(match.group(2))
            if bit >= slot_w * slots:
                continue
            points[match.group(1)] += 1
            slot, offset = divmod(bit, slot_w)
            if slot % quad in positions and low <= offset <= high:
                held += count
                if count:
                    busy.append((count, key))
            else:
                used += count
        missing = [signal for signal, number in points.items() if number == 0]
        if missing:
            print(f"ERROR {name}: no toggle points of {','.join(missing)} under {scopes} in {path}")
            return False
        for count, (hierarchy, signal, direction, _) in sorted(busy, reverse=True)[:20]:
            print(f"INFO {name}: {hierarchy}.{signal} {direction} {count}")
        print(f"INFO {name}: {sum(points.values()) // 2} bits watched, "
              f"{used} toggles in the used bits")
        if used == 0:
            print(f"ERROR {name}: the used bits did not toggle either, so the window shows nothing")
            return False
        result(name, held, "toggles", "0", held == 0)
        return held == 0
    print(f"ERROR unknown check {kind}")
    return False


def main():
    if len(sys.argv) != 2:
        print("usage: toggle_report.py MANIFEST")
        return 2
    try:
        with open(sys.argv[1], encoding="ascii") as handle:
            lines = [line.split() for line in handle if line.strip()]
    except OSError as error:
        print(f"ERROR toggle manifest: {error}")
        return 1
    if not lines:
        print("ERROR toggle manifest lists no check")
        return 1
    # A shipped-build window file holds millions of points, so each file is
    # read once, keeping only what its checks select, and dropped after its
    # last check
    scopes_of = defaultdict(set)
    signals_of = defaultdict(set)
    registers_of = defaultdict(lambda: True)
    last_use = {}
    for index, words in enumerate(lines):
        try:
            for path, scopes, registers_only, ram_signals in files_read(words):
                scopes_of[path].update(scopes)
                signals_of[path].update(ram_signals)
                registers_of[path] = registers_of[path] and registers_only
                last_use[path] = index
        except IndexError:
            pass
    cache = {}

    def load(path):
        if path not in cache:
            cache[path] = read_toggles(path, sorted(scopes_of[path]), signals_of[path],
                                       registers_of[path])
        return cache[path]

    passed = True
    for index, words in enumerate(lines):
        try:
            passed = check(words, load) and passed
        except (OSError, ValueError, IndexError) as error:
            print(f"ERROR {' '.join(words)}: {error}")
            passed = False
        for path in [path for path in cache if last_use.get(path) == index]:
            del cache[path]

    # A shipped-build window file is about 650 MB, so only a failing run keeps its windows
    if passed:
        for path in last_use:
            os.remove(path)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
