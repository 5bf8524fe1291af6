#!/usr/bin/env python3
"""Line, branch and cover-point report of the merged top-level coverage, against the target."""
import fnmatch
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BUILD = ROOT / "build" / "tb"
MERGED = BUILD / "coverage" / "merged.dat"
CASES_FILE = BUILD / "coverage" / "merged_cases.txt"
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions"
KNOWN = ROOT / "dv" / "coverage_known"
REPORT = BUILD / "coverage" / "summary.txt"
TB = ROOT / "dv" / "tb"
TARGET = 90.0

COVERAGE_LINE = re.compile(r"^C '(.*)' (\d+)$")
TEST_FUNCTION = re.compile(r"^@cocotb\.test\(\)\s*\nasync def (\w+)", re.MULTILINE)


class CoverageError(Exception):
    pass


def read_points(path):
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise CoverageError(f"{path} is not a Verilator coverage file")
    points = []
    for number, line in enumerate(lines[1:], start=2):
        match = COVERAGE_LINE.match(line)
        if not match:
            raise CoverageError(f"{path}:{number} cannot be parsed")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise CoverageError(f"{path}:{number} has a field without a value")
                fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields:
                raise CoverageError(f"{path}:{number} has no '{key}' field")
        points.append((fields, int(match.group(2))))
    return points


def read_exclusions():
    rules = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split("|")]
        if len(parts) != 4 or not all(parts):
            raise CoverageError(f"{EXCLUSIONS}:{number} needs a glob, two patterns and a reason")
        rules.append((number, parts[0], re.compile(parts[1]), re.compile(parts[2]), parts[3]))
    return rules


def excluded_lines(rules):
    """Excluded line numbers per RTL file, and the rules that matched nothing."""
    excluded = {}
    unused = []
    for number, glob, first, last, _ in rules:
        files = [path for path in ROOT.glob(glob) if path.is_file()]
        matched = False
        for path in files:
            text = path.read_text().splitlines()
            start = None
            for index, line in enumerate(text, start=1):
                if start is None and first.search(line):
                    start = index
                elif start is not None and last.search(line):
                    excluded.setdefault(path.relative_to(ROOT).as_posix(), set()).update(range(start, index + 1))
                    matched = True
                    start = None
        if not matched:
            unused.append(f"{EXCLUSIONS}:{number} ({glob}) matches no lines")
    return excluded, unused


def unit_of(name):
    stem = Path(name).stem
    if stem.startswith("fakeregfile"):
        return "ram"
    parts = stem.split("_")
    return parts[1] if len(parts) > 1 and parts[0] == "scp" else stem


def main():
    problems = []
    for path in (MERGED, CASES_FILE, EXCLUSIONS):
        if not path.is_file():
            problems.append(f"{path} is missing; make test leaves it")
    if problems:
        raise CoverageError("\n".join(problems))

    newest_rtl = max(path.stat().st_mtime for path in (ROOT / "rtl").rglob("*") if path.is_file())
    if MERGED.stat().st_mtime < newest_rtl:
        raise CoverageError(f"{MERGED} is older than the RTL; run make test again")

    cases = {case for module in TB.glob("top_tests*.py") for case in TEST_FUNCTION.findall(module.read_text())}
    merged_cases = set(CASES_FILE.read_text().split())
    if cases - merged_cases:
        raise CoverageError("top-level cases missing from the merged data: " + ", ".join(sorted(cases - merged_cases)))

    points = read_points(MERGED)
    excluded, unused = excluded_lines(read_exclusions())
    if unused:
        raise CoverageError("\n".join(unused))

    # one point per source location, hit when any instance hit it
    merged = {}
    cover = {}
    for fields, count in points:
        kind = fields["t"]
        if kind == "user":
            if fields.get("o", "").startswith("cover_"):
                cover[fields["o"]] = cover.get(fields["o"], 0) + count
            continue
        if kind not in ("line", "branch"):
            continue
        name = Path(fields["f"])
        if name.is_absolute():
            try:
                name = name.relative_to(ROOT)
            except ValueError:
                continue
        name = name.as_posix()
        if not name.startswith("rtl/"):
            continue
        key = (name, kind, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count

    totals = {}
    dropped = {"line": 0, "branch": 0}
    missed = []
    for (name, kind, line, _, comment), count in sorted(merged.items()):
        if line in excluded.get(name, ()):
            dropped[kind] += 1
            continue
        unit = unit_of(name)
        entry = totals.setdefault(unit, {"line": [0, 0], "branch": [0, 0]})
        entry[kind][1] += 1
        if count:
            entry[kind][0] += 1
        else:
            missed.append(f"{name}:{line} {kind} {comment}")
    if not totals:
        raise CoverageError(f"{MERGED} holds no line or branch points of rtl/; is --coverage-line on?")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    rows = [f"{'unit':<10} {'lines':>16} {'branches':>16}"]
    all_line = [0, 0]
    all_branch = [0, 0]
    for unit, entry in sorted(totals.items()):
        line, branch = entry["line"], entry["branch"]
        all_line = [all_line[0] + line[0], all_line[1] + line[1]]
        all_branch = [all_branch[0] + branch[0], all_branch[1] + branch[1]]
        rows.append(f"{unit:<10} {line[0]:>5}/{line[1]:<5} {percent(*line):5.1f}% "
                    f"{branch[0]:>5}/{branch[1]:<5} {percent(*branch):5.1f}%")
    line_percent = percent(*all_line)
    branch_percent = percent(*all_branch)
    rows.append(f"{'total':<10} {all_line[0]:>5}/{all_line[1]:<5} {line_percent:5.1f}% "
                f"{all_branch[0]:>5}/{all_branch[1]:<5} {branch_percent:5.1f}%")
    rows.append(f"excluded: {dropped['line']} line and {dropped['branch']} branch points "
                f"({EXCLUSIONS.relative_to(ROOT)})")

    labels = re.findall(r"^\s*(cover_\w+)\s*:", (TB / "tb_top.sv").read_text(), re.MULTILINE)
    absent = [label for label in labels if label not in cover]
    unhit = [label for label in labels if cover.get(label) == 0]
    rows.append(f"cover points: {len(labels) - len(absent) - len(unhit)} of {len(labels)} hit")
    if unhit:
        rows.append("not hit: " + ", ".join(unhit))
    if absent:
        rows.append("no data: " + ", ".join(absent))

    REPORT.write_text("\n".join(rows + ["", "points not hit:"] + missed) + "\n")
    print("\n".join(rows))
    print(f"points not hit are listed in {REPORT}")

    # each miss is keyed, so that a known miss, listed with its reason, is reported but does not fail
    misses = {}
    if line_percent < TARGET:
        misses["line"] = f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%"
    if branch_percent < TARGET:
        misses["branch"] = f"branch coverage {branch_percent:.1f}% is below {TARGET:.0f}%"
    for label in unhit + absent:
        misses[label] = f"cover point {label} is not hit"
    if not labels:
        misses["labels"] = "tb_top.sv holds no labelled cover property"

    known = read_known()
    failures = [text for key, text in misses.items() if key not in known]
    for key, text in misses.items():
        if key in known:
            print(f"known issue: {text} ({known[key]})")
    failures += [f"{key} is listed in {KNOWN.relative_to(ROOT)} but no longer missed" for key in known if key not in misses]
    return failures


def read_known():
    """Accepted misses, one 'key | reason' a line, each also in the known-issues list."""
    known = {}
    for number, line in enumerate(KNOWN.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        key, _, reason = (part.strip() for part in line.partition("|"))
        if not key or not reason:
            raise CoverageError(f"{KNOWN}:{number} needs a key and a reason")
        known[key] = reason
    return known

if __name__ == "__main__":
    try:
        failures = main()
    except (CoverageError, UnicodeDecodeError, OSError) as error:
        print(f"error: {error}", file=sys.stderr)
        sys.exit(1)
    for failure in failures:
        print(f"error: {failure}", file=sys.stderr)
    sys.exit(1 if failures else 0)
