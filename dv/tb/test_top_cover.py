import os
import re
import shutil
import subprocess
import time
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
TB = ROOT / "dv" / "tb"
BUILD = Path(os.environ.get("SCP_TB_BUILD", ROOT / "build" / "tb")).resolve()

# a coverage file older than this belongs to an earlier run: the start of the top-level tests when they
# ran in a session of their own (make test), else the collection of this session
STARTED = BUILD / "started"
COLLECTED_AT = STARTED.stat().st_mtime if STARTED.is_file() else time.time()

COVER_LABEL = re.compile(r"^\s*(cover_\w+)\s*:", re.MULTILINE)
COVERAGE_LINE = re.compile(r"^C '(.*)' (\d+)$")


def cover_labels():
    return COVER_LABEL.findall((TB / "tb_top.sv").read_text())


def read_user_points(path):
    """Hit counts of the user cover points in one Verilator coverage file, by label."""
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path} is not a Verilator coverage file")
    points = {}
    for number, line in enumerate(lines[1:], start=2):
        match = COVERAGE_LINE.match(line)
        if not match:
            raise ValueError(f"{path}:{number} cannot be parsed")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if fields.get("t") != "user" or not fields.get("o", "").startswith("cover_"):
            continue
        points[fields["o"]] = points.get(fields["o"], 0) + int(match.group(2))
    return points


def top_cases(session):
    """The top-level cases of this session, or every case when they ran in a session of their own."""
    cases = []
    for item in session.items:
        if Path(str(item.fspath)).name == "test_top.py" and item.originalname == "test_case":
            cases.append(item.callspec.params["case"])
    if not cases and STARTED.is_file():
        from test_top import CASES

        cases = [case for _, case in CASES]
    return cases


def test_cover_points(request, capsys):
    cases = top_cases(request.session)
    if not cases:
        pytest.fail("no top-level test ran in this session, so there is no coverage to collect")

    labels = cover_labels()
    assert labels, "tb_top.sv holds no labelled cover property"

    # per-test files
    files = []
    problems = []
    tests_hit = {label: 0 for label in labels}
    for case in cases:
        path = BUILD / "run" / case / "coverage.dat"
        if not path.is_file():
            problems.append(f"{case}: {path} is missing")
            continue
        if path.stat().st_mtime < COLLECTED_AT:
            problems.append(f"{case}: {path} was written before this run")
            continue
        try:
            points = read_user_points(path)
        except (ValueError, UnicodeDecodeError) as error:
            problems.append(f"{case}: {error}")
            continue
        absent = [label for label in labels if label not in points]
        if absent:
            problems.append(f"{case}: no data for {', '.join(absent)}")
            continue
        for label in labels:
            tests_hit[label] += points[label] > 0
        files.append(path)
    assert not problems, "coverage data cannot be used:\n" + "\n".join(problems)

    # merge
    tool = shutil.which("verilator_coverage")
    assert tool, "verilator_coverage is not on PATH"
    merged = BUILD / "coverage" / "merged.dat"
    merged.parent.mkdir(parents=True, exist_ok=True)
    merged.unlink(missing_ok=True)
    result = subprocess.run(
        [tool, "--write", str(merged), *map(str, files)], capture_output=True, text=True, check=False
    )
    assert result.returncode == 0 and merged.is_file(), f"verilator_coverage failed: {result.stderr[-800:]}"
    (merged.parent / "merged_cases.txt").write_text("".join(f"{path.parent.name}\n" for path in files))
    hits = read_user_points(merged)
    absent = [label for label in labels if label not in hits]
    assert not absent, f"merged coverage has no data for {', '.join(absent)}"

    # report
    width = max(len(label) for label in labels)
    rows = [f"{'cover point':<{width}}  {'hits':>9}  {'tests':>5}"]
    rows += [f"{label:<{width}}  {hits[label]:>9}  {tests_hit[label]:>5}" for label in labels]
    missed = [label for label in labels if hits[label] == 0]
    rows.append(f"{len(labels) - len(missed)} of {len(labels)} cover points hit in {len(files)} tests")
    if missed:
        rows.append("not hit: " + ", ".join(missed))
    table = "\n".join(rows)
    (merged.parent / "cover_points.txt").write_text(table + "\n")
    with capsys.disabled():
        print("\n" + table)
