import fnmatch
import re
import subprocess
import sys
from pathlib import Path

import yaml
from cocotb_coverage.coverage import merge_coverage

ROOT = Path(__file__).resolve().parents[2]
WORK = ROOT / "build/coverage"
EXCLUSIONS = ROOT / "dv/coverage/exclusions.vlt"
GAPS = ROOT / "dv/coverage/cover_point_gaps.txt"
GOAL = 90.0

# the cover points of the test plan
COVER_POINTS = [
    "bank.request.op",
    "bank.request.directory",
    "bank.request.op_x_directory",
    "bank.replay",
    "bank.snoop",
    "bank.snoop.back_invalidation",
    "bank.same_line_distance",
    "bank.same_set_distance",
    "bank.writeback",
    "bank.resource",
    "bank.error",
    "bank.atomic.op",
    "bank.atomic.size",
    "bank.atomic.op_x_size",
    "bank.atomic.directory",
    "bank.atomic.status",
    "bank.atomic.same_line_distance",
]


class ReportError(Exception):
    pass


def read_exclusions():
    # every exclusion must sit under a comment that gives its reason
    whole_files = []
    reason = False
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.strip()
        if text.startswith("//"):
            reason = True
        elif not text:
            reason = False
        elif text.startswith(("coverage_off", "coverage_block_off")):
            if not reason:
                raise ReportError(f"{EXCLUSIONS.name}:{number}: exclusion without a reason")
            match = re.fullmatch(r'coverage_off\s+-file\s+"([^"]+)"', text)
            if match:
                whole_files.append(match.group(1))
        elif text != "`verilator_config":
            raise ReportError(f"{EXCLUSIONS.name}:{number}: cannot parse: {text}")
    return whole_files


def merge_lines():
    data = sorted((WORK / "data").glob("*.dat"))
    if not data:
        raise ReportError(f"no coverage data in {WORK / 'data'}: run the suite with ALQ_COVERAGE=1")
    merged = WORK / "merged.dat"
    info = WORK / "coverage.info"
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, data)], check=True, cwd=ROOT)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True, cwd=ROOT)
    return len(data), info


def parse_info(info):
    units = {}
    unit = None
    for number, line in enumerate(info.read_text().splitlines(), 1):
        key, _, value = line.partition(":")
        if key == "SF":
            # unit tests name their sources by absolute path, the rest relative to the repository
            name = str(Path(value).relative_to(ROOT)) if Path(value).is_absolute() else value
            unit = units.setdefault(name, {"lines": {}, "branches": {}})
        elif key == "DA" and unit is not None:
            line_number, count = value.split(",")[:2]
            unit["lines"][int(line_number)] = max(unit["lines"].get(int(line_number), 0), int(count))
        elif key == "BRDA" and unit is not None:
            line_number, block, branch, count = value.split(",")
            arm = (int(line_number), block, branch)
            unit["branches"][arm] = max(unit["branches"].get(arm, 0), 0 if count == "-" else int(count))
        elif key == "end_of_record":
            unit = None
        elif key not in ("TN", "BRF", "BRH", "LF", "LH") or (key != "TN" and unit is None):
            raise ReportError(f"{info.name}:{number}: cannot parse: {line}")
    return units


def expected_units(whole_files):
    # a file of assigns and instances alone has no line coverage points
    expected = []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        name = str(path.relative_to(ROOT))
        if any(fnmatch.fnmatch(name, pattern) for pattern in whole_files):
            continue
        if re.search(r"^\s*always", path.read_text(), re.MULTILINE):
            expected.append(name)
    return expected


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report_lines(units, expected):
    missing = [name for name in expected if name not in units]
    if missing:
        raise ReportError(f"no coverage section for {', '.join(missing)}")
    rows = []
    totals = [0, 0, 0, 0]
    for name in sorted(units):
        if not name.startswith("rtl/"):
            continue
        lines = units[name]["lines"].values()
        branches = units[name]["branches"].values()
        counts = [sum(1 for count in lines if count), len(lines),
                  sum(1 for count in branches if count), len(branches)]
        if not counts[1] and not counts[3]:
            continue
        totals = [total + count for total, count in zip(totals, counts)]
        rows.append((name, *counts))
    rows.append(("all", *totals))

    with open(WORK / "uncovered.txt", "w") as listing:
        for name in sorted(units):
            lines = sorted(number for number, count in units[name]["lines"].items() if not count)
            arms = sorted(f"{number}:{branch}" for (number, _, branch), count in units[name]["branches"].items()
                          if not count)
            if lines or arms:
                listing.write(f"{name}\n  lines {' '.join(map(str, lines))}\n  branches {' '.join(arms)}\n")

    print(f"{'unit':44} {'lines':>15} {'branches':>15}")
    below = []
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        line_percent = percent(line_hit, line_total)
        branch_percent = percent(branch_hit, branch_total)
        flag = ""
        if min(line_percent, branch_percent) < GOAL:
            flag = "  below"
            below.append(name)
        print(f"{name:44} {line_hit:5}/{line_total:5} {line_percent:5.1f}% "
              f"{branch_hit:5}/{branch_total:5} {branch_percent:5.1f}%{flag}")
    return "all" not in below, [name for name in below if name != "all"]


def check_cover_points():
    files = sorted(path for path in (ROOT / "build").rglob("coverage_bank_*.yml")
                   if not path.is_relative_to(ROOT / "build/mutants"))
    if not files:
        raise ReportError("no cover point database coverage_bank_*.yml under build")
    merged = WORK / "cover_points.yml"
    merge_coverage(lambda message: None, str(merged), *map(str, files))
    database = yaml.safe_load(merged.read_text())

    gaps = {}
    if GAPS.is_file():
        for number, line in enumerate(GAPS.read_text().splitlines(), 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(maxsplit=2)
            if len(fields) < 3:
                raise ReportError(f"{GAPS.name}:{number}: a gap needs a cover point, a bin and a reason")
            gaps[(fields[0], fields[1])] = fields[2]

    unhit = []
    hits = {}
    for name in COVER_POINTS + sorted(set(database) - set(COVER_POINTS)):
        item = database.get(name)
        if item is None:
            unhit.append(f"{name}: never sampled")
            continue
        for bin_name, count in item.get("bins:_hits", {}).items():
            hits[(name, str(bin_name))] = count
            if count < item.get("at_least", 1) and (name, str(bin_name)) not in gaps:
                unhit.append(f"{name} {bin_name}")
    unknown = [" ".join(gap) for gap in gaps if gap not in hits]
    if unknown:
        raise ReportError(f"{GAPS.name} names bins that do not exist: {', '.join(unknown)}")
    hit_gaps = [" ".join(gap) for gap in gaps if hits[gap]]

    print(f"\ncover points: {len(files)} databases, {len(COVER_POINTS)} listed, {len(gaps)} known gaps")
    for gap, reason in gaps.items():
        print(f"  gap {' '.join(gap)}: {reason}")
    for entry in unhit:
        print(f"  not hit: {entry}")
    for entry in hit_gaps:
        print(f"  known gap now hit, remove it from {GAPS.name}: {entry}")
    return not unhit and not hit_gaps


def main():
    try:
        whole_files = read_exclusions()
        runs, info = merge_lines()
        print(f"line and branch coverage of {runs} runs, goal {GOAL:.0f}%, exclusions in {EXCLUSIONS.name}\n")
        lines_ok, below = report_lines(parse_info(info), expected_units(whole_files))
        points_ok = check_cover_points()
    except (ReportError, subprocess.CalledProcessError, OSError, ValueError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        return 1
    if not lines_ok:
        print(f"\ncoverage: below {GOAL:.0f}% in all", file=sys.stderr)
    if below:
        print(f"coverage: units below {GOAL:.0f}%: {', '.join(below)}")
    if not points_ok:
        print("coverage: cover points not hit", file=sys.stderr)
    return 0 if lines_ok and points_ok else 1


if __name__ == "__main__":
    sys.exit(main())
