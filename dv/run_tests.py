#!/usr/bin/env python3
"""Test results of the simulator runs."""

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

RUNNING = re.compile(r"running (\S+) \(\d+/\d+\)")
STARTED = "cocotb.regression"
TIMEOUT_EXIT = 124


def load_known(path):
    known = {}
    if path and Path(path).is_file():
        for line in Path(path).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def is_known(name, known):
    bare = name.split("[")[0]
    return name in known or bare in known or bare.split(".")[0] in known


def read_job(folder, label, modules, hdl_error):
    """Return (name, status, detail) rows for one job folder."""
    folder = Path(folder)
    job = f"{modules}[{label}]"
    rows = []
    rc_file = folder / "rc"
    if not rc_file.is_file():
        return [(job, "fail", "the job did not run")]
    exit_code = int(rc_file.read_text().strip() or 1)
    log_lines = (folder / "sim.log").read_text(errors="replace").splitlines() \
        if (folder / "sim.log").is_file() else []

    # Attribute simulator errors to the test that was running
    hdl_errors = {}
    current = None
    started = False
    for line in log_lines:
        if STARTED in line:
            started = True
        match = RUNNING.search(line)
        if match:
            current = match.group(1)
            continue
        match = hdl_error.match(line)
        if match:
            hdl_errors.setdefault(current, []).append(match.group(match.lastindex or 0))

    # Read the test cases
    results = folder / "results.xml"
    seen = set()
    if results.is_file():
        try:
            root = ElementTree.parse(results).getroot()
        except ElementTree.ParseError as error:
            root = None
            rows.append((job, "fail", f"results.xml unreadable: {error}"))
        for case in root.iter("testcase") if root is not None else []:
            name = f"{case.get('classname')}.{case.get('name')}"
            failure = case.find("failure")
            if failure is None:
                failure = case.find("error")
            if name in hdl_errors:
                rows.append((f"{name}[{label}]", "fail", "simulator: " + hdl_errors[name][0]))
            elif failure is not None:
                message = (failure.get("message") or failure.text or "").strip().splitlines()
                rows.append((f"{name}[{label}]", "fail", message[0] if message else "failed"))
            elif case.find("skipped") is not None:
                rows.append((f"{name}[{label}]", "skip", ""))
            else:
                rows.append((f"{name}[{label}]", "pass", ""))
            seen.add(name)

    # Job-level ends that no test case accounts for
    if exit_code == TIMEOUT_EXIT:
        rows.append((job, "timeout", "wall-clock time-out"))
    elif not started:
        errors = [line for line in log_lines if "error" in line.lower()]
        rows.append((job, "nobuild", errors[0] if errors else f"no build, exit {exit_code}"))
    elif not results.is_file():
        rows.append((job, "fail", f"no results.xml, simulator exit {exit_code}"))
    elif not rows:
        rows.append((job, "fail", "no test ran"))
    else:
        stray = [error for test, errors in hdl_errors.items() if test not in seen
                 for error in errors]
        if stray:
            rows.append((job, "fail", "simulator: " + stray[0]))
        elif exit_code != 0 and not any(status == "fail" for _, status, _ in rows):
            rows.append((job, "fail", f"simulator exit {exit_code}"))
    return rows


def mark_known(rows, known):
    marked = []
    for name, status, detail in rows:
        if is_known(name, known):
            if status in ("fail", "timeout", "nobuild"):
                status = "known"
            elif status == "pass":
                detail = "listed as a known failure, but passes"
        marked.append((name, status, detail))
    return marked


def print_rows(rows):
    for name, status, detail in rows:
        text = f"  {status.upper() if status != 'pass' else status:7} {name}"
        print(f"{text}: {detail}" if detail else text)


def job_command(arguments):
    folder = Path(arguments.folder)
    rows = read_job(folder, arguments.set, arguments.modules, re.compile(arguments.errors))
    rows = mark_known(rows, load_known(arguments.known))
    with open(folder / "results.tsv", "w") as table:
        for row in rows:
            table.write("\t".join(row) + "\n")
    seconds = folder / "seconds"
    took = f" ({seconds.read_text().strip()} s)" if seconds.is_file() else ""
    print(f"test: {arguments.name or folder}{took}")
    print_rows(rows)
    sys.stdout.flush()
    return 0


def total_command(arguments):
    if not arguments.folders:
        print("test: no tests found")
        print("test: 0 passed, 0 failed")
        return 1
    counts = {"pass": 0, "fail": 0, "known": 0, "skip": 0}
    for folder in arguments.folders:
        table = Path(folder) / "results.tsv"
        if table.is_file():
            rows = [tuple(line.split("\t", 2)) for line in table.read_text().splitlines() if line]
        else:
            rows = [(str(folder), "fail", "no results")]
        for _, status, _ in rows:
            counts["pass" if status == "pass" else status if status in counts else "fail"] += 1
    if counts["known"]:
        plural = "s" if counts["known"] > 1 else ""
        print(f"test: {counts['known']} known failure{plural}")
    if counts["skip"]:
        print(f"test: {counts['skip']} skipped")
    print(f"test: {counts['pass']} passed, {counts['fail']} failed")
    return 1 if counts["fail"] else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    job = commands.add_parser("job", help="report one job folder")
    job.add_argument("folder")
    job.add_argument("--set", default="default")
    job.add_argument("--name", default="")
    job.add_argument("--modules", default="tests")
    job.add_argument("--errors", default=r"^ERROR:\s*(.*)",
                     help="pattern of an error line of the simulator, message in its last group")
    job.add_argument("--known")
    total = commands.add_parser("total", help="count every job")
    total.add_argument("folders", nargs="*")
    total.add_argument("--known")
    arguments = parser.parse_args()
    return job_command(arguments) if arguments.command == "job" else total_command(arguments)


if __name__ == "__main__":
    sys.exit(main())
