#!/usr/bin/env python3
"""Run the mutants of dv/mutants/mutants.tsv, each on its own copy of the repository."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
WORK = ROOT / "build/mutants"
COPY_EXCLUDES = {".git", "build", ".venv", "__pycache__", ".pytest_cache"}
FIELDS = ["id", "unit", "file", "line", "old", "new", "test", "state", "in_ci", "note"]
TIMEOUT = 900


def read_table():
    lines = TABLE.read_text().splitlines()
    header = [line for line in lines if line.startswith("#")]
    body = [line for line in lines if line and not line.startswith("#")]
    rows = list(csv.DictReader(body, delimiter="\t", quoting=csv.QUOTE_NONE))
    if not rows or list(rows[0].keys()) != FIELDS:
        sys.exit(f"error: {TABLE} must have the columns {' '.join(FIELDS)}")
    return header, rows


def write_table(header, rows):
    text = "\n".join(header) + "\n" + "\t".join(FIELDS) + "\n"
    text += "".join("\t".join(row[field] for field in FIELDS) + "\n" for row in rows)
    TABLE.write_text(text)


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)

    def ignore(directory, names):
        return [name for name in names if name in COPY_EXCLUDES and Path(directory) == ROOT or name == "__pycache__"]

    shutil.copytree(ROOT, target, ignore=ignore, symlinks=True)


def run_one(row):
    target = WORK / row["id"]
    copy_tree(target)
    source = target / row["file"]
    lines = source.read_text().split("\n")
    number = int(row["line"])
    # the formatter may respace a line, and an edit above it moves it, so take the
    # line with the old text nearest the recorded one
    old_text = "".join(row["old"].split())
    found = [index + 1 for index, line in enumerate(lines) if "".join(line.split()) == old_text]
    if not found:
        return row, "line-gone", 0.0, f"{row['file']} no longer has the line '{row['old']}'"
    number = min(found, key=lambda candidate: abs(candidate - number))
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    source.write_text("\n".join(lines))

    # every copy shares the compiler cache of the main tree
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str(ROOT / "build/ccache"))
    started = time.monotonic()
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]]
    try:
        result = subprocess.run(
            command, cwd=target, capture_output=True, text=True, timeout=TIMEOUT, env=environment
        )
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired:
        return row, "timeout", time.monotonic() - started, f"no result after {TIMEOUT} s"
    elapsed = time.monotonic() - started
    (target / "pytest.log").write_text(output)
    if result.returncode == 0:
        return row, "survived", elapsed, ""
    if re.search(r"^E\s+\S*BuildFailure:", output, re.MULTILINE):
        return row, "no-build", elapsed, "see pytest.log"
    if result.returncode != 1:
        return row, "error", elapsed, f"pytest exited with {result.returncode}"
    return row, "killed", elapsed, ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ci", action="store_true", help="only rows with in_ci yes")
    parser.add_argument("--unit", help="only rows of this unit")
    parser.add_argument("--id", action="append", help="only this row (repeatable)")
    parser.add_argument("--record", action="store_true", help="write killed or survived into the table")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()

    header, rows = read_table()
    chosen = [
        row
        for row in rows
        if (not args.ci or row["in_ci"] == "yes")
        and (not args.unit or row["unit"] == args.unit)
        and (not args.id or row["id"] in args.id)
    ]

    # a retired row's line is gone, so it is listed and never run
    for row in chosen:
        if row["state"] == "retired":
            print(f"{row['id']:>4} {row['unit']:<10} {'retired':<9} {'':>6}    {row['file']}:{row['line']}")
    selected = [row for row in chosen if row["state"] not in ("waived", "equivalent", "retired")]
    if not selected:
        sys.exit("error: no mutant selected")

    WORK.mkdir(parents=True, exist_ok=True)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, elapsed, note in pool.map(run_one, selected):
            outcomes[row["id"]] = outcome
            print(f"{row['id']:>4} {row['unit']:<10} {outcome:<9} {elapsed:6.0f} s  {row['file']}:{row['line']}  {note}")

    if args.record:
        for row in rows:
            if outcomes.get(row["id"]) in ("killed", "survived"):
                row["state"] = outcomes[row["id"]]
        write_table(header, rows)

    killed = sum(outcome == "killed" for outcome in outcomes.values())
    retired = sum(row["state"] == "retired" for row in chosen)
    print(f"{killed} killed, {len(outcomes) - killed} not killed, of {len(outcomes)} mutants ({retired} retired)")
    sys.exit(0 if killed == len(outcomes) else 1)


if __name__ == "__main__":
    main()
