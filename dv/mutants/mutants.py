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
    "# the named test catches it. Rows are only added, by mutants.py draw, and a",
    "# row whose line is gone from the RTL is retired with its reason, never removed.",
]
SEED = 1
SKIPPED_UNITS = {"pkg", "top", "common"}

# Units without a unit testbench run their rows against top-level tests, the
# quicker first, so that a fault is seen with two channels and with three.
# The long voting traffic and stress tests are left out by the filter.
TOP_LEVEL_TESTS = {
    "roles": "top/small/test_split top/large/test_voting_faults "
             "top/large/test_voting:three_differ|every_mode|mode_inputs",
}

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
    if unit in TOP_LEVEL_TESTS:
        return TOP_LEVEL_TESTS[unit]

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


def retire(arguments):
    rows = read_table()
    named = {row["id"]: row for row in rows if row["id"] in arguments.rows}
    missing = sorted(set(arguments.rows) - set(named))
    if missing:
        print(f"mutants: no rows {' '.join(missing)} in {TABLE.relative_to(ROOT)}")
        return 1

    # Retire only a row whose line is gone from the tree
    present = [row["id"] for row in named.values() if locate(row) is not None]
    if present:
        print(f"mutants: {' '.join(present)}: the line is still in the tree, so the row stays")
        return 1
    for row in named.values():
        row["status"] = f"retired: {arguments.reason}"
        print(f"mutants: {row['id']} retired: {arguments.reason}")
    write_table(rows)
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
        # A test that failed before the time-out still kills the row
        log = build / "test" / job / "sim.log"
        text = log.read_text(errors="replace") if log.is_file() else ""
        early = re.findall(r"cocotb\.regression\s+(\S+) failed", text)
        if early:
            return "killed", f"{early[0]} failed before the wall-clock time-out", seconds
        return "timeout", "wall-clock time-out", seconds
    if "nobuild" in statuses:
        return "build error", next(row[2] for row in rows if row[1] == "nobuild"), seconds
    if failed:
        return "killed", failed[0], seconds
    return "survived", f"{len(rows)} tests passed", seconds


def tests_of(row):
    return row["test"].split()


def folder_of(test):
    # Keep make's archive and pattern characters out of the build path
    return re.sub(r"[^\w/.-]", "_", test)


def git(*arguments):
    return subprocess.run(["git", "-C", str(ROOT), *arguments], capture_output=True,
                          text=True, check=False).stdout


def blame_origins(revision, path, first=None):
    """Map each line of a file to the commit and line that it came from."""
    command = ["blame", "--porcelain"]
    if first:
        command += ["-L", f"{first},{first}"]
    command += [revision, "--", path] if revision else ["--", path]
    origins = {}
    for sha, origin, final in re.findall(r"^([0-9a-f]{40}) (\d+) (\d+)", git(*command), re.M):
        origins[int(final)] = (sha, int(origin))
    return origins


def traced_line(row, lines):
    """Follow a row's line through the history to its place in the tree.

    The row was valid in the commit that wrote it to the table. Its line is
    looked up there and followed by blame, so a line that moved is found even
    where its text now appears more than once, and a rewritten line is not.
    """
    number = int(row["line"])
    key = "\t".join(row[column] for column in ("id", "file", "line", "old")) + "\t"
    commits = git("log", "--format=%H", "-S", key, "--", str(TABLE.relative_to(ROOT))).split()
    for commit in commits:
        text = git("show", f"{commit}:{row['file']}").splitlines()
        if number <= len(text) and text[number - 1].strip() == row["old"]:
            origin = blame_origins(commit, row["file"], number).get(number)
            if origin is None:
                return None
            moved = [final for final, source in blame_origins(None, row["file"]).items()
                     if source == origin]
            if len(moved) == 1 and lines[moved[0] - 1].strip() == row["old"]:
                return moved[0] - 1
            return None
    return None


def locate(row):
    """Index of the row's line in the tree, or None if the line is gone.

    The row's line number is tried first, then the one line that holds the
    old text, then the row's line followed through the history.
    """
    target = ROOT / row["file"]
    if not target.is_file():
        return None
    lines = target.read_text().splitlines()
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == row["old"]:
        return number
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0]
    return traced_line(row, lines) if matches else None


def apply_row(row, copy):
    """Copy the tree and put the fault in; False if the line is gone."""
    index = locate(row)
    if index is None:
        return False
    shutil.rmtree(copy, ignore_errors=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder,
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def proof_of(row):
    """The formal proof that builds a row's mutant, or None."""
    for script in sorted((ROOT / "formal").glob("*.sby")):
        if re.search(rf"mutant\.tcl\s+{row['id']}\b", script.read_text()):
            return script.stem
    return None


def kind_of(row):
    status = row["status"]
    for kind in ("joined", "drawn", "waived", "proved", "retired"):
        if status == kind or status.startswith(kind + ":") or status.startswith(kind + " "):
            return kind
    return "unknown"


def reason_of(row):
    return row["status"].partition(":")[2].strip()


def describe(row, verdict, detail):
    print(f"mutants: {row['id']} {verdict:11} {row['file']}:{row['line']} "
          f"{row['old']!r} -> {row['new']!r} ({detail})", flush=True)


def run(arguments):
    build = Path(arguments.build).resolve()
    rows = read_table()
    if not rows:
        print(f"mutants: {TABLE.relative_to(ROOT)} holds no rows yet")
        return 1
    if arguments.rows:
        named = set(arguments.rows)
        unknown = named - {row["id"] for row in rows}
        if unknown:
            print(f"mutants: no rows {' '.join(sorted(unknown))} in {TABLE.relative_to(ROOT)}")
            return 1
        rows = [row for row in rows if row["id"] in named]
    kinds = {}
    for row in rows:
        kinds.setdefault(kind_of(row), []).append(row)

    # Run joined and waived rows, and drawn rows only when named
    runs = ("joined", "waived", "drawn") if arguments.rows else ("joined", "waived")
    active = [row for row in rows if kind_of(row) in runs]
    waived = kinds.get("waived", [])
    print(f"mutants: {len(rows)} rows: "
          + ", ".join(f"{len(kinds[kind])} {kind}" for kind in sorted(kinds))
          + f", {len(active)} to run, {arguments.jobs} at a time")
    if not active and not arguments.rows:
        print("mutants: no row belongs to a joined unit")
        return 1

    # List the rows proved equivalent, which make formal proves again
    checked = []
    for row in kinds.get("proved", []):
        proof = proof_of(row)
        if locate(row) is None:
            verdict, detail = "line gone", f"{row['file']}:{row['line']} no longer holds the old text"
        elif proof:
            verdict, detail = "proved", f"formal proof {proof}"
        else:
            verdict, detail = "no proof", "no proof in formal/ builds this mutant"
        describe(row, verdict, detail)
        checked.append((row, (verdict, detail)))

    # List the retired rows with their reasons
    for row in kinds.get("retired", []):
        if locate(row) is not None:
            verdict, detail = "not retired", "the old text is still in the tree"
        else:
            verdict, detail = "retired", reason_of(row) or "no reason given"
        describe(row, verdict, detail)
        checked.append((row, (verdict, detail)))

    # Refuse a status that the table does not define
    for row in kinds.get("unknown", []):
        describe(row, "bad status", f"status {row['status']!r}")
        checked.append((row, ("bad status", row["status"])))

    # Check each test without a fault, and time it
    tests = sorted({test for row in active for test in tests_of(row)})
    with ThreadPoolExecutor(arguments.jobs) as pool:
        baselines = dict(zip(tests, pool.map(
            lambda test: run_test(test, ROOT, build / "baseline" / folder_of(test),
                                  arguments.timeout), tests)))
    for test, (verdict, detail, seconds) in baselines.items():
        clean = verdict == "survived"
        print(f"mutants: baseline {test} {'passes' if clean else 'FAILS: ' + detail}"
              f" ({seconds:.0f} s)", flush=True)

    # Run a row's tests in turn until one fails
    def one(row):
        tests = tests_of(row)
        broken = [test for test in tests if baselines[test][0] != "survived"]
        if not tests:
            result = ("no test", "the row names no test")
        elif broken:
            result = ("not checked", f"{broken[0]} fails without the fault")
        elif not apply_row(row, build / row["id"]):
            result = ("line gone", f"{row['file']}:{row['line']} no longer holds the old text")
        else:
            for number, test in enumerate(tests):
                limit = int(max(60, 5 * baselines[test][2]))
                out = build / row["id"] / ("out" if number == 0 else f"out{number}")
                result = run_test(test, build / row["id"], out, limit)[:2]
                if result[0] != "survived":
                    break
            if result[0] == "survived" and len(tests) > 1:
                result = ("survived", f"{len(tests)} jobs passed")
        describe(row, result[0], result[1])
        return row, result

    with ThreadPoolExecutor(arguments.jobs) as pool:
        results = list(pool.map(one, active)) + checked

    # Count and judge
    build.mkdir(parents=True, exist_ok=True)
    with open(build / "report.tsv", "w") as report:
        for row, (verdict, detail) in results:
            report.write(f"{row['id']}\t{verdict}\t{detail}\n")
    tally = {}
    for row, (verdict, _) in results:
        if verdict == "survived" and kind_of(row) == "waived":
            verdict = "waived"
        tally[verdict] = tally.get(verdict, 0) + 1
    print("mutants: " + ", ".join(f"{count} {verdict}" for verdict, count in sorted(tally.items())))
    status = 0
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows waived, at most 2 may be")
        status = 1
    if any(verdict not in ("killed", "waived", "proved", "retired") for verdict in tally):
        print("mutants: FAILED, every row must be killed, waived, proved or retired")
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
    retiring = commands.add_parser("retire", help="mark rows whose line is gone as retired")
    retiring.add_argument("reason")
    retiring.add_argument("rows", nargs="+")
    running = commands.add_parser("run", help="run every joined row, or the named rows")
    running.add_argument("--jobs", type=int, default=2)
    running.add_argument("--timeout", type=int, default=900)
    running.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    running.add_argument("--rows", nargs="+", help="run these rows only, drawn ones included")
    arguments = parser.parse_args()
    return {"draw": draw, "join": join, "retire": retire, "run": run}[arguments.command](arguments)


if __name__ == "__main__":
    sys.exit(main())
