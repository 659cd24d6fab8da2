#!/usr/bin/env python3
"""Deliberate one-line RTL faults: draw them, and run each against its test."""

import argparse
import math
import random
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
OPERATORS = HERE / "operators.tsv"
COLUMNS = ["id", "file", "line", "old", "new", "unit", "test", "status"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that make mutants puts",
    "# into a copy of the RTL under build/, never into the source, to check that",
    "# the named test catches it. Rows are only added, by mutants.py draw.",
]
SEED = 1
SKIPPED_UNITS = {"pkg", "top", "common"}

# Declarations, connections, loop bounds and generate branches are never
# drawn, because a fault there mostly fails to build.
DECLARATION = re.compile(
    r"^(module|input|output|inout|logic|wire|parameter|localparam|typedef|import|function|"
    r"genvar|int|bit|for|`|\$|\.)\b")
GENERATE = re.compile(r"begin\s*:\s*\w+$")

# Words that mark a line as control logic
CONTROL = re.compile(
    r"\b(if|case|valid|ready|ptr|pointer|count|state|stall|full|empty|hit|pick|sel|"
    r"select|head|tail|retire|push|pop|accept|squash|rollback|restore|throttle|"
    r"monitor|drop|free|grant|room|hold|enable|escalate|retry|commit|live)\w*", re.I)


# Table and operators

def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(rows):
    lines = HEADER + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def read_operators():
    operators = []
    for line in OPERATORS.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        name, kind, pattern, replacement = line.split("\t")
        operators.append((name, kind, re.compile(pattern), replacement))
    return operators


def code_part(text):
    return text.split("//")[0].rstrip()


def mutate(text, operator):
    _, _, pattern, replacement = operator
    code = code_part(text.strip())
    new, count = pattern.subn(replacement, code, count=1)
    return new if count and new != code else None


# Drawing

def unit_of(path):
    stem = path.stem.removeprefix("pml_").split("_")[0]
    return stem if (ROOT / "dv" / "unit" / stem).is_dir() else path.parent.name


def list_text(folder, name):
    """The lists that a unit test module runs on, one nesting level deep."""
    lists = [folder / f"{name}{end}.f" for end in ("", "_large", "_small")]
    lists = [path for path in lists if path.is_file()] or [folder / f"{folder.name}.f"]
    text = ""
    for path in lists:
        if path.is_file():
            text += path.read_text()
            for nested in re.findall(r"^-[fF]\s+(\S+)", path.read_text(), re.M):
                if (folder / nested).is_file():
                    text += (folder / nested).read_text()
    return text


def test_of(path, unit):
    # Prefer the unit's own test modules, then those of any other unit
    own = ROOT / "dv" / "unit" / unit
    folders = [own] + sorted(folder for folder in (ROOT / "dv" / "unit").iterdir()
                             if folder.is_dir() and folder != own)
    covering = []
    for folder in folders:
        modules = sorted(folder.glob("test_*.py")) if folder.is_dir() else []
        covering += [module for module in modules
                     if path.name in list_text(folder, module.stem.removeprefix("test_"))]
    if covering:
        module = covering[0]
        folder = module.parent
        unit = folder.name
        name = module.stem.removeprefix("test_")
        test_set = "default" if (folder / f"{name}.f").is_file() \
            or not (folder / f"{name}_large.f").is_file() else "large"
        return f"unit/{unit}/{module.stem}/{test_set}"
    top_tests = sorted((ROOT / "dv" / "tests").glob("test_*.py"))
    return f"top/large/{top_tests[0].stem}" if top_tests else "-"


def unit_files(units=None):
    return sorted(path for path in (ROOT / "rtl").glob("*/*.sv")
                  if path.parent.name not in SKIPPED_UNITS
                  and (not units or unit_of(path) in units))


def added_lines(path, since):
    """Line numbers that the working tree adds to a file since a revision."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", since, "--", str(path)],
                          check=True, capture_output=True, text=True).stdout
    if not diff and subprocess.run(["git", "-C", str(ROOT), "cat-file", "-e", f"{since}:{path.relative_to(ROOT)}"],
                                   capture_output=True, check=False).returncode != 0:
        return set(range(1, len(path.read_text().splitlines()) + 1))
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(start)
        numbers.update(range(first, first + (1 if count == "" else int(count))))
    return numbers


def candidate_lines(build, units, since=None):
    """Every line of the units' files, once, in the order that shuf draws."""
    listing = build / "lines.txt"
    entries = []
    for path in unit_files(units):
        numbers = range(1, len(path.read_text().splitlines()) + 1)
        if since:
            kept = added_lines(path, since)
            numbers = [number for number in numbers if number in kept]
        entries += [f"{path.relative_to(ROOT)}:{number}\n" for number in numbers]
    listing.write_text("".join(entries))
    source = build / "random.bin"
    source.write_bytes(random.Random(SEED).randbytes(1 << 20))
    drawn = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                           check=True, capture_output=True, text=True).stdout
    for entry in drawn.split():
        name, number = entry.rsplit(":", 1)
        yield Path(name), int(number)


def assertion_lines(path):
    """Line numbers inside simulation-only blocks."""
    skipped = set()
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            depth += 1
        if depth:
            skipped.add(number)
        if stripped.startswith("`endif") and depth:
            depth -= 1
    return skipped


def draw(arguments):
    build = Path(arguments.build)
    build.mkdir(parents=True, exist_ok=True)
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    operators = read_operators()
    count = arguments.count
    units = sorted({unit_of(path) for path in unit_files(arguments.units)})
    unit_quota = math.ceil(count / max(1, len(units)))
    class_quota = {"control": math.ceil(count / 2), "data": count // 2}
    print(f"mutants: drawing {count} rows across {len(units)} units: {' '.join(units)}"
          + (f", from lines added since {arguments.since}" if arguments.since else ""))

    # Keep drawn lines that an operator applies to
    picks = []
    cache = {}
    for path, number in candidate_lines(build, arguments.units, arguments.since):
        if path not in cache:
            full = ROOT / path
            cache[path] = (full.read_text().splitlines(), assertion_lines(full))
        lines, skipped = cache[path]
        text = lines[number - 1]
        code = code_part(text.strip())
        if not code or number in skipped or DECLARATION.match(code) or GENERATE.search(code):
            continue
        if (str(path), text.strip()) in taken:
            continue
        applicable = [operator for operator in operators if mutate(text, operator)]
        if not applicable:
            continue
        operator = applicable[len(picks) % len(applicable)]
        kind = "control" if operator[1] == "control" or CONTROL.search(code) else "data"
        picks.append((path, number, text.strip(), operator, kind))

    # Spread over units and classes, loosening the limits where a unit runs short
    chosen = []
    for limited_units, limited_classes in ((True, True), (False, True), (False, False)):
        for pick in picks:
            if len(chosen) == count:
                break
            path, _, _, _, kind = pick
            unit = unit_of(ROOT / path)
            if pick in chosen:
                continue
            if limited_units and sum(unit_of(ROOT / p[0]) == unit for p in chosen) >= unit_quota:
                continue
            if limited_classes and sum(p[4] == kind for p in chosen) >= class_quota[kind]:
                continue
            chosen.append(pick)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    for path, number, old, operator, kind in chosen:
        unit = unit_of(ROOT / path)
        new = mutate(old, operator)
        row = {"id": f"M{next_id:02d}", "file": str(path), "line": str(number), "old": old,
               "new": new, "unit": unit, "test": test_of(path, unit), "status": "drawn"}
        rows.append(row)
        print(f"mutants: {row['id']} {kind:7} {path}:{number} {operator[0]}")
        next_id += 1
    write_table(rows)
    print(f"mutants: {len(chosen)} rows added to {TABLE.relative_to(ROOT)}")
    return 0


def join(arguments):
    rows = read_table()
    joined = 0
    for row in rows:
        if row["unit"] == arguments.unit and row["status"] == "drawn":
            row["status"] = "joined"
            joined += 1
    write_table(rows)
    print(f"mutants: {joined} rows of {arguments.unit} joined")
    return 0


# Running

def run_test(test, source, build, timeout):
    """Run one test job through make; return (verdict, detail, seconds)."""
    job, _, test_filter = test.partition(":")
    command = ["make", "-f", str(ROOT / "Makefile"), "--no-print-directory",
               f"SRC={source}", f"BUILD={build}", "KNOWN=/dev/null",
               f"TEST_TIMEOUT={timeout}", f"{build}/test/{job}/rc"]
    if test_filter:
        command.append(f"FILTER={test_filter}")
    start = time.monotonic()
    subprocess.run(command, capture_output=True, text=True, check=False)
    seconds = time.monotonic() - start
    table = build / "test" / job / "results.tsv"
    if not table.is_file():
        return "error", "no results", seconds
    rows = [line.split("\t") for line in table.read_text().splitlines() if line]
    statuses = {row[1] for row in rows}
    failed = [f"{row[0]}: {row[2]}" for row in rows if row[1] in ("fail", "known")]
    if "timeout" in statuses:
        return "timeout", "wall-clock time-out", seconds
    if "nobuild" in statuses:
        return "build error", next(row[2] for row in rows if row[1] == "nobuild"), seconds
    if failed:
        return "killed", failed[0], seconds
    return "survived", f"{len(rows)} tests passed", seconds


def apply_row(row, copy):
    """Copy the tree and put the fault in; False if the line is gone."""
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    target = copy / row["file"]
    if not target.is_file():
        return False
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if not (0 <= number < len(lines) and lines[number].strip() == row["old"]):
        matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        number = matches[0]
    text = lines[number]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def proof_of(row):
    """The formal proof that builds a row's mutant, or None."""
    for script in sorted((ROOT / "formal").glob("*.sby")):
        if re.search(rf"mutant\.tcl\s+{row['id']}\b", script.read_text()):
            return script.stem
    return None


def run(arguments):
    build = Path(arguments.build).resolve()
    rows = read_table()
    if not rows:
        print(f"mutants: {TABLE.relative_to(ROOT)} holds no rows yet")
        return 1
    active = [row for row in rows if row["status"] == "joined" or row["status"].startswith("waived")]
    waived = [row for row in rows if row["status"].startswith("waived")]
    proved = [row for row in rows if row["status"].startswith("proved")]
    if not active:
        print(f"mutants: none of {len(rows)} rows belongs to a joined unit")
        return 1
    print(f"mutants: {len(active)} of {len(rows)} rows joined and {len(proved)} proved equivalent,"
          f" {arguments.jobs} at a time")

    # List the rows proved equivalent, which make formal proves again
    checked = []
    for row in proved:
        proof = proof_of(row)
        verdict, detail = ("proved", f"formal proof {proof}") if proof \
            else ("no proof", "no proof in formal/ builds this mutant")
        print(f"mutants: {row['id']} {verdict:11} {row['file']}:{row['line']} "
              f"{row['old']!r} -> {row['new']!r} ({detail})")
        checked.append((row, (verdict, detail)))

    # Check each test without a fault, and time it
    tests = sorted({row["test"] for row in active})
    with ThreadPoolExecutor(arguments.jobs) as pool:
        baselines = dict(zip(tests, pool.map(
            lambda test: run_test(test, ROOT, build / "baseline" / test.replace(":", "_"),
                                  arguments.timeout), tests)))
    for test, (verdict, detail, seconds) in baselines.items():
        clean = verdict == "survived"
        print(f"mutants: baseline {test} {'passes' if clean else 'FAILS: ' + detail}"
              f" ({seconds:.0f} s)")

    def one(row):
        test = row["test"]
        verdict, detail, seconds = baselines[test]
        if verdict != "survived":
            result = ("not checked", "the test fails without the fault")
        elif not apply_row(row, build / row["id"]):
            result = ("line gone", f"{row['file']}:{row['line']} no longer holds the old text")
        else:
            limit = int(max(60, 5 * seconds))
            result = run_test(test, build / row["id"], build / row["id"] / "out", limit)[:2]
        print(f"mutants: {row['id']} {result[0]:11} {row['file']}:{row['line']} "
              f"{row['old']!r} -> {row['new']!r} ({result[1]})", flush=True)
        return row, result

    with ThreadPoolExecutor(arguments.jobs) as pool:
        results = list(pool.map(one, active)) + checked

    # Count and judge
    with open(build / "report.tsv", "w") as report:
        for row, (verdict, detail) in results:
            report.write(f"{row['id']}\t{verdict}\t{detail}\n")
    tally = {}
    for row, (verdict, _) in results:
        if verdict == "survived" and row["status"].startswith("waived"):
            verdict = "waived"
        tally[verdict] = tally.get(verdict, 0) + 1
    print("mutants: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(tally.items())))
    status = 0
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows waived, at most 2 may be")
        status = 1
    if any(verdict not in ("killed", "waived", "proved") for verdict in tally):
        print("mutants: FAILED, every joined row must be killed, waived or proved")
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="add rows to the table")
    drawing.add_argument("--count", type=int, default=30)
    drawing.add_argument("--units", nargs="*", help="draw from these units only")
    drawing.add_argument("--since", help="draw only lines added since this revision")
    drawing.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    joining = commands.add_parser("join", help="mark a unit's rows as joined")
    joining.add_argument("unit")
    running = commands.add_parser("run", help="run every joined row")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    arguments = parser.parse_args()
    return {"draw": draw, "join": join, "run": run}[arguments.command](arguments)


if __name__ == "__main__":
    sys.exit(main())
