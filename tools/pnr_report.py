#!/usr/bin/env python3
"""Layout sign-off figures of each build."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
DRC_ENTRY = re.compile(r"^\s*violation type:", re.I)
DRC_COUNT = re.compile(r"Number of violations = (\d+)")
VERDICT = re.compile(r"Verdict: (.*)")
SIZES = ("cells", "area", "hold_cells", "hold_area", "unrouted")
LATENCY_SET = re.compile(r"set (latency_min|latency_max) \[dict create ([^]]*)\]")


class Missing(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    return path.read_text(errors="replace")


def constraint_latency(sdc, build):
    """Clock tree figures of the constraints: the first pair serves Large, the second Small."""
    pairs = LATENCY_SET.findall(read(sdc))
    if len(pairs) != 4:
        raise Missing(f"{sdc} does not hold two pairs of clock tree figures")
    first = 0 if build == "large" else 2
    figures = {}
    for name, body in pairs[first:first + 2]:
        words = body.split()
        figures[name] = {clock: float(value) for clock, value in zip(words[::2], words[1::2])}
    return figures


def signoff_figures(folder):
    figures = {}
    for line in read(folder / "signoff" / "signoff.txt").splitlines():
        words = line.split()
        if len(words) == 2 and words[0] in SIZES:
            figures[words[0]] = float(words[1])
        elif len(words) == 3 and words[0] in ("setup", "hold") and words[1] in CORNERS:
            figures[f"{words[0]} {words[1]}"] = float(words[2])
        elif len(words) == 5 and words[0] == "latency" and words[2] in CORNERS:
            figures.setdefault(f"latency {words[2]}", []).append(
                f"{words[1]} {float(words[3]):.1f} to {float(words[4]):.1f}")
        else:
            raise Missing(f"signoff.txt has a line that is not understood: {line!r}")
    wanted = list(SIZES) + [f"{side} {corner}" for side in ("setup", "hold", "latency") for corner in CORNERS]
    absent = [name for name in wanted if name not in figures]
    if absent:
        raise Missing(f"signoff.txt lacks {', '.join(absent)}")
    return figures


def drc_count(folder):
    # The router writes its report only when it ends, and an empty one is clean.
    build = folder.name
    report = folder / "flow" / "reports" / "asap7" / f"pml_{build}" / "base" / "5_route_drc.rpt"
    entries = sum(1 for line in read(report).splitlines() if DRC_ENTRY.match(line))
    log = folder / "flow" / "logs" / "asap7" / f"pml_{build}" / "base" / "5_2_route.log"
    counts = DRC_COUNT.findall(read(log))
    if not counts:
        raise Missing(f"{log} gives no violation count")
    if int(counts[-1]) != entries:
        raise Missing(f"the router log counts {counts[-1]} violations and its report {entries}")
    return entries


def equivalence(folder):
    code = read(folder / "eq" / "rc").strip()
    verdicts = VERDICT.findall(read(folder / "eq" / "eqcheck.log"))
    if not verdicts:
        raise Missing(f"eqcheck exited {code} with no verdict")
    verdict = verdicts[-1].split()[0]
    return code == "0" and verdict.startswith("EQUIVALENT"), f"{verdict}, exit {code}"


def test_result(folder, job):
    rows = [line.split("\t") for line in read(folder / job / "results.tsv").splitlines() if line]
    if not rows:
        raise Missing(f"{folder / job / 'results.tsv'} is empty")
    passed = sum(1 for row in rows if row[1] == "pass")
    failed = [f"{row[0]} {row[1]}" + (f": {row[2]}" if len(row) > 2 and row[2] else "")
              for row in rows if row[1] != "pass"]
    text = f"{passed} passed, {len(failed)} failed" + (f" ({failed[0]})" if failed else "")
    return not failed, text


def seconds(path):
    return f"{path.read_text().strip()} s" if path.is_file() else "not run"


def report(folder, sdc):
    build = folder.name
    rows = []
    failures = []

    def row(name, ok, text):
        rows.append((name, text, "" if ok else "FAIL"))
        if not ok:
            failures.append(f"{build} {name}")

    def guarded(name, reader):
        try:
            reader()
        except Missing as error:
            row(name, False, str(error))

    def layout():
        figures = signoff_figures(folder)
        row("cells", True, f"{figures['cells']:.0f}")
        row("area (um2)", True, f"{figures['area']:.1f}")
        row("hold buffers", True,
            f"{figures['hold_cells']:.0f} cells ({100 * figures['hold_cells'] / figures['cells']:.1f}% of cells), "
            f"{figures['hold_area']:.1f} um2 ({100 * figures['hold_area'] / figures['area']:.1f}% of area)")
        for side in ("setup", "hold"):
            for corner in CORNERS:
                slack = figures[f"{side} {corner}"]
                row(f"worst {side} slack {corner} (ps)", slack >= 0, f"{slack:.1f}")
        row("unrouted nets", figures["unrouted"] == 0, f"{figures['unrouted']:.0f}")
        for corner in CORNERS:
            row(f"clock tree latency {corner} (ps)", True, ", ".join(figures[f"latency {corner}"]))

        # The trees must lie within the constraints' figures: the latest slow-corner
        # arrival at or below the maximum, the earliest fast-corner one at or above the minimum.
        bounds = constraint_latency(sdc, build)
        for text in figures["latency WC"]:
            clock, _, late = text.replace(" to ", " ").split()
            limit = bounds["latency_max"].get(clock)
            row(f"{clock} tree WC within the constraints (ps)", limit is not None and float(late) <= limit,
                f"latest {late} against {limit}")
        for text in figures["latency BC"]:
            clock, early, _ = text.replace(" to ", " ").split()
            limit = bounds["latency_min"].get(clock)
            row(f"{clock} tree BC within the constraints (ps)", limit is not None and float(early) >= limit,
                f"earliest {early} against {limit}")

    def drc():
        count = drc_count(folder)
        row("router DRC violations", count == 0, str(count))

    def proof():
        row("equivalence, routed to RTL", *equivalence(folder))

    def gate():
        row("gate-level top test", *test_result(folder, "gate"))

    def xstart():
        row("X-start of the routed netlist", *test_result(folder, "xstart"))

    guarded("layout figures", layout)
    guarded("router DRC violations", drc)
    guarded("equivalence, routed to RTL", proof)
    guarded("gate-level top test", gate)
    guarded("X-start of the routed netlist", xstart)
    times = ", ".join(f"{step} {seconds(folder / part / 'seconds')}" for step, part in
                      (("synthesis", "synth"), ("layout", "flow"), ("equivalence", "eq"),
                       ("gate-level", "gate"), ("X-start", "xstart")))
    rows.append(("run times", times, ""))

    print(f"pnr: {build}")
    width = max(len(name) for name, _, _ in rows)
    for name, text, mark in rows:
        print(f"  {name:<{width}}  {text}{'  ' + mark if mark else ''}")
    return failures


def main():
    if len(sys.argv) < 3 or sys.argv[1] != "--sdc":
        print("usage: pnr_report.py --sdc CONSTRAINTS FOLDER...")
        return 2
    sdc = Path(sys.argv[2])
    failures = []
    for folder in sys.argv[3:]:
        failures += report(Path(folder), sdc)
    if failures:
        print(f"pnr: FAILED, {len(failures)} checks: {'; '.join(failures)}")
        return 1
    print("pnr: every check passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
