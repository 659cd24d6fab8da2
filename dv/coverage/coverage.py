#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the Verilator runs."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

KINDS = ("line", "branch", "all")
RUNNING = re.compile(r"running (\S+) \(\d+/\d+\)")
COVER = re.compile(r"cover: (.*): (reached|NOT reached)\s*$")
FIELD = re.compile("\x01([a-zA-Z]+)\x02([^\x01]*)")


class Problems(list):
    def add(self, text):
        print(f"coverage: {text}")
        self.append(text)


def rtl_path(name, root):
    path = os.path.normpath(name)
    if not os.path.isabs(path):
        return None
    relative = os.path.relpath(path, root)
    return relative if relative.startswith("rtl/") else None


def line_range(text):
    first, _, last = text.partition("-")
    return int(first), int(last or first)


# Read the exclusions, one file, line range, kind and reason a line
def read_exclusions(path, problems):
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 3)
        if len(parts) < 4 or parts[2] not in KINDS or not re.fullmatch(r"\d+(-\d+)?", parts[1]):
            problems.add(f"exclusions line {number} is not 'FILE LINES KIND REASON': {text}")
            continue
        first, last = line_range(parts[1])
        rules.append({"file": parts[0], "first": first, "last": last, "kind": parts[2],
                      "reason": parts[3], "used": 0, "number": number})
    return rules


def excluded(rules, file, line, kind):
    for rule in rules:
        if rule["file"] == file and rule["first"] <= line <= rule["last"] and rule["kind"] in (kind, "all"):
            rule["used"] += 1
            return True
    return False


# Sort the job folders into builds; a default parameter set counts in every build
def job_set(folder, out):
    words = Path(folder).relative_to(out / "run").parts
    return words[1] if words[0] == "top" else words[3]


def merge(build, folders, out, problems):
    folder = out / build
    folder.mkdir(parents=True, exist_ok=True)
    data = []
    for job in folders:
        dat = Path(job) / "coverage.dat"
        if dat.is_file():
            data.append(str(dat))
        else:
            problems.add(f"{build}: no coverage data from {Path(job).relative_to(out / 'run')}")
    if not data:
        problems.add(f"{build}: no coverage data at all")
        return None
    merged = folder / "merged.dat"
    info = folder / "merged.info"
    steps = [["verilator_coverage", "--write", str(merged)] + data,
             ["verilator_coverage", "--write-info", str(info), str(merged)],
             ["verilator_coverage", "--annotate", str(folder / "annotated"), "--annotate-min", "1",
              str(merged)]]
    for step in steps:
        result = subprocess.run(step, capture_output=True, text=True)
        if result.returncode != 0:
            problems.add(f"{build}: {' '.join(step[:2])} failed: {result.stderr.strip()[:300]}")
            return None
    return merged, info, len(data)


# Read the hit count of every RTL line and branch, instances merged
def read_points(merged, info, root):
    lines = defaultdict(dict)
    file = None
    for text in info.read_text().splitlines():
        if text.startswith("SF:"):
            file = rtl_path(text[3:], root)
        elif text.startswith("DA:") and file:
            number, count = text[3:].split(",")[:2]
            lines[file][int(number)] = max(lines[file].get(int(number), 0), int(count))
    branches = defaultdict(dict)
    for text in merged.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, _, count = text[3:].rpartition("' ")
        fields = dict(FIELD.findall(body))
        file = rtl_path(fields.get("f", ""), root)
        if not file or fields.get("t") != "branch":
            continue
        key = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
        branches[file][key] = max(branches[file].get(key, 0), int(count))
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report_build(build, lines, branches, rules, root, out, limit, problems):
    files = sorted(set(lines) | set(branches))
    rows = []
    missed = []
    dropped = 0
    for file in files:
        source = (root / file).read_text(errors="replace").splitlines()
        kept_lines = {}
        for number, count in lines[file].items():
            if excluded(rules, file, number, "line"):
                dropped += 1
            else:
                kept_lines[number] = count
        kept_branches = {}
        for key, count in branches[file].items():
            if excluded(rules, file, key[0], "branch"):
                dropped += 1
            else:
                kept_branches[key] = count
        line_hit = sum(1 for count in kept_lines.values() if count)
        branch_hit = sum(1 for count in kept_branches.values() if count)
        rows.append((file, line_hit, len(kept_lines), branch_hit, len(kept_branches)))
        for number in sorted(n for n, count in kept_lines.items() if not count):
            text = source[number - 1].strip() if number <= len(source) else ""
            missed.append(f"{file}:{number}: line: {text}")
        for number, column, kind in sorted(k for k, count in kept_branches.items() if not count):
            text = source[number - 1].strip() if number <= len(source) else ""
            missed.append(f"{file}:{number}: branch {kind}: {text}")

    # Print the table of files
    print(f"coverage: {build} build, {dropped} points excluded")
    print(f"  {'File':42} {'Lines':>18} {'Branches':>18}")
    for file, line_hit, line_total, branch_hit, branch_total in rows:
        print(f"  {file:42} {percent(line_hit, line_total):6.1f}% {line_hit:4}/{line_total:<5}"
              f" {percent(branch_hit, branch_total):6.1f}% {branch_hit:4}/{branch_total:<5}")
    line_hit = sum(row[1] for row in rows)
    line_total = sum(row[2] for row in rows)
    branch_hit = sum(row[3] for row in rows)
    branch_total = sum(row[4] for row in rows)
    print(f"  {'total':42} {percent(line_hit, line_total):6.1f}% {line_hit:4}/{line_total:<5}"
          f" {percent(branch_hit, branch_total):6.1f}% {branch_hit:4}/{branch_total:<5}")
    (out / build / "missed.txt").write_text("\n".join(missed) + "\n")

    # Name the files that miss the most
    worst = sorted(rows, key=lambda row: (row[2] - row[1]) + (row[4] - row[3]), reverse=True)
    worst = [row for row in worst if row[1] < row[2] or row[3] < row[4]][:5]
    if worst:
        names = ", ".join(f"{Path(row[0]).name} ({row[2] - row[1]} lines, {row[4] - row[3]} branches)"
                          for row in worst)
        print(f"  most missed: {names}")
        print(f"  missed points in {out / build / 'missed.txt'}, annotated sources in {out / build / 'annotated'}")

    # Check the totals against the limit
    if not line_total or not branch_total:
        problems.add(f"{build}: no RTL lines or branches were counted")
        return
    for name, hit, total in (("lines", line_hit, line_total), ("branches", branch_hit, branch_total)):
        figure = percent(hit, total)
        verdict = "met" if figure >= limit else "MISSED"
        print(f"coverage: {build} {name} {figure:.1f}% against {limit}%, {verdict}")
        if figure < limit:
            problems.append(f"{build} {name} {figure:.1f}% under {limit}%")


# Compare a printed cover point with the plan's text
def same_point(printed_point, point):
    def plain(text):
        return " ".join(text.replace("``", "").lower().split())
    return plain(printed_point).startswith(plain(point))


# Read the cover point tables of the test plan and the files it includes
def cover_table(path, seen=None):
    seen = seen if seen is not None else set()
    if path in seen or not path.is_file():
        return []
    seen.add(path)
    points = []
    rows = []
    text = path.read_text().splitlines()
    in_section = False
    header = False
    current = None
    for index, line in enumerate(text):
        include = re.match(r"\.\. include:: (\S+)", line)
        if include:
            points += cover_table(path.parent / include.group(1), seen)
            continue
        if line.strip() and index + 1 < len(text) and re.fullmatch(r"([-~=^])\1{3,}", text[index + 1].strip()):
            in_section = line.strip().lower() == "cover points"
            current = None
            continue
        if not in_section:
            continue
        if line.strip().startswith(".. list-table::"):
            header = True
            current = None
            continue
        row = re.match(r"\s*\* - (.*)", line)
        cell = re.match(r"\s+- (.*)", line)
        if row:
            current = [row.group(1).strip()]
            if header:
                header = False
            else:
                rows.append(current)
        elif cell and current is not None:
            current.append(cell.group(1).strip())
        elif current is not None and line.startswith("      ") and line.strip():
            current[-1] += " " + line.strip()
        elif not line.startswith(" ") and line.strip():
            current = None
    points += [(row[0], re.findall(r"``(\w+)``", row[1])) for row in rows if len(row) >= 2]
    return points


def report_cover_points(root, folders, builds, out, problems):
    table = cover_table(root / "doc" / "test_plan.rst")
    if not table:
        problems.add("no cover points found in the test plan")
        return
    results = {}
    printed = defaultdict(list)
    for folder in folders:
        # A unit job on default parameters counts for every build
        job_build = job_set(folder, out)
        targets = builds if job_build == "default" else [job_build]
        tsv = Path(folder) / "results.tsv"
        for line in tsv.read_text().splitlines() if tsv.is_file() else []:
            name, status = line.split("\t")[:2]
            test = name.split("[")[0].split(".")[-1]
            for build in targets:
                results.setdefault((test, build), status)
        log = Path(folder) / "sim.log"
        current = None
        for line in log.read_text(errors="replace").splitlines() if log.is_file() else []:
            match = RUNNING.search(line)
            if match:
                current = match.group(1).split(".")[-1]
            match = COVER.search(line)
            if match and current:
                for build in targets:
                    printed[(current, build)].append((match.group(1), match.group(2)))

    counts = defaultdict(int)
    print("coverage: cover points of the test plan")
    for point, tests in table:
        verdicts = []
        for build in builds:
            states = [results.get((test, build)) for test in tests]
            # A point is reached when any of its tests reached it. A test may
            # print the point's text with more detail after it.
            marks = [state for test in tests for printed_point, state in printed[(test, build)]
                     if same_point(printed_point, point)]
            if not tests or None in states:
                verdict = "not run"
            elif any(state not in ("pass", "known", "skip") for state in states):
                verdict = "test failed"
            elif "reached" in marks:
                verdict = "reached"
            elif "NOT reached" in marks:
                verdict = "NOT reached"
            elif "skip" in states:
                verdict = "skipped"
            else:
                verdict = "not reported"
            verdicts.append(f"{build} {verdict}")
            counts[verdict] += 1
            if verdict in ("not run", "NOT reached"):
                problems.append(f"cover point {verdict} in {build}: {point}")
        print(f"  {point} ({', '.join(tests)}): {', '.join(verdicts)}")
    summary = ", ".join(f"{counts[name]} {name}" for name in
                        ("reached", "not reported", "skipped", "NOT reached", "test failed", "not run")
                        if counts[name])
    print(f"coverage: cover points over {len(builds)} builds: {summary}")
    if counts["not reported"]:
        print("coverage: a point is 'not reported' when its test passed without printing it")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["report"])
    parser.add_argument("folders", nargs="*", help="job folders below OUT/run")
    parser.add_argument("--root", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--build", action="append", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    arguments = parser.parse_intermixed_args()
    root = Path(arguments.root).resolve()
    out = Path(arguments.out).resolve()
    folders = [Path(folder).resolve() for folder in arguments.folders]
    problems = Problems()
    if not folders:
        problems.add("no job folders given")
        return 1

    rules = read_exclusions(arguments.exclusions, problems)
    for build in arguments.build:
        chosen = [folder for folder in folders if job_set(folder, out) in (build, "default")]
        print(f"coverage: merging {len(chosen)} jobs of the {build} build")
        merged = merge(build, chosen, out, problems)
        if merged is None:
            continue
        lines, branches = read_points(merged[0], merged[1], root)
        report_build(build, lines, branches, rules, root, out, arguments.limit, problems)

    for rule in rules:
        if not rule["used"]:
            problems.add(f"exclusion on line {rule['number']} matches no point: "
                         f"{rule['file']} {rule['first']}-{rule['last']} {rule['kind']}")

    report_cover_points(root, folders, arguments.build, out, problems)
    if problems:
        print(f"coverage: {len(problems)} problems")
        for problem in problems:
            print(f"  {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
