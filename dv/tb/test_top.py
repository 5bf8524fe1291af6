import fcntl
import hashlib
import json
import os
import re
import sys
import zlib
from xml.etree import ElementTree
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
TB = ROOT / "dv" / "tb"
BUILD = Path(os.environ.get("SCP_TB_BUILD", ROOT / "build" / "tb")).resolve()
# results and run folders, kept apart from the simulator when a second run shares its build
RUNS = Path(os.environ.get("SCP_TB_RUNS", BUILD)).resolve()
FILELIST = Path(os.environ.get("SCP_TB_FILELIST", ROOT / "rtl" / "scp_vpu_sim.f"))

# the runner hands sys.path to the simulator's Python
for path in (ROOT / "dv" / "model", TB):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# every cocotb test of the top-level modules is one case, run in its own simulation
TEST_MODULES = sorted(path.stem for path in TB.glob("top_tests*.py"))
TEST_FUNCTION = re.compile(r"^@cocotb\.test\(\)\s*\nasync def (\w+)", re.MULTILINE)

CASES = [(module, case) for module in TEST_MODULES for case in TEST_FUNCTION.findall((TB / f"{module}.py").read_text())]

# the gate-level cases also run on the RTL under the netlist harness, which has only the probes that
# the netlist keeps
HARNESS = ROOT / "dv" / "gate" / "tb_netlist.v"
HARNESS_MODULE = "top_tests_netlist"
HARNESS_CASES = [case for module, case in CASES if module == HARNESS_MODULE]


# failing tests kept in the suite, each a line of the known-issues list in doc/verification.rst. A case
# is expected to fail only with RateMiss, on these figures and no worse ones, after every other check.
KNOWN_ISSUES = {
    "alu_chain_timing_three_groups": {"m8 between": 64, "m8 head": 6, "m8 between head": 64},
    "chain_random": {
        "alu m8 behind load": 6,
        "alu m8 behind load between": 65,
        "alu m8 between": 64,
        "alu m8 three-deep (third)": 67,
        "alu older m8": 67,
        "load m1 between": 4,
        "load m1 between at latency 40": 4,
        "load m2": 4,
        "load m2 at latency 40": 4,
        "load m4 between": 5,
        "load m8": 4,
        "load m8 at latency 40": 4,
        "load m8 between": 5,
        "load m8 between at latency 40": 4,
    },
    "conv_throughput_reordering": {"MAC use": 0.846},
    "conv_throughput_traps_reordering": {"MAC use": 0.773},
    "conv_pipelined_reordering": {"MAC use": 0.841},
    "load_stream_rate_lat100_reordering": {"m8 beats per cycle": 0.995},
    "lsu_element_rate": {"strided elements per cycle": 0.960, "indexed elements per cycle": 0.955},
}

# cases that miss the 12-cycle response bound while every other check passes, with the worst delay of
# each class (a row of the timing bounds table), each a line of the known-issues list in doc/verification.rst
BOUND_MISSES = {
    "region_sweep_lat40": {"store element trap": 16},
    "soak_dense_late_masked_store": {"store element trap": 42},
    "soak_mixed_late_clear_store": {"vector sources": 40},
    "store_inactive_outside": {"vector sources": 40},
}

BUILD_ARGS = ["--assert", "--coverage-user", "--coverage-line", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]
HARNESS_BUILD_ARGS = ["--assert", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]


def source_digest(top=TB / "tb_top.sv", build_args=BUILD_ARGS):
    """Hash of every source of a top-level simulator and of its build arguments."""
    digest = hashlib.sha256(" ".join(build_args).encode())
    sources = [ROOT / line.strip() for line in FILELIST.read_text().splitlines() if line.strip()]
    for path in [*sources, top]:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def build_simulator(top, build_dir, build_args):
    from cocotb_tools import runner as cocotb_runner

    if not FILELIST.is_file():
        pytest.fail(f"{FILELIST} is missing, so the top level cannot be built")
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("SCP_JOBS", "2"))
    sim = cocotb_runner.get_runner("verilator")

    # parallel workers share one build: the first one builds, the others wait on the lock and reuse it
    BUILD.mkdir(parents=True, exist_ok=True)
    stamp = build_dir / "sources.sha256"
    with open(build_dir.parent / f"{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        digest = source_digest(top, build_args)
        if not stamp.is_file() or stamp.read_text() != digest:
            stamp.unlink(missing_ok=True)
            sim.build(
                sources=[top],
                cwd=ROOT,
                hdl_toplevel=top.stem,
                build_dir=build_dir,
                build_args=["-f", str(FILELIST), *build_args],
                timescale=("1ns", "1ps"),
                always=True,
            )
            stamp.write_text(digest)
    return sim


@pytest.fixture(scope="session")
def simulator():
    return build_simulator(TB / "tb_top.sv", BUILD / "sim", BUILD_ARGS)


@pytest.fixture(scope="session")
def harness_simulator():
    return build_simulator(HARNESS, BUILD / "harness_sim", HARNESS_BUILD_ARGS)


def read_records(path, case):
    """The JSON lines of a file the test wrote in its run folder, none if it wrote no file."""
    records = []
    if path.is_file():
        for number, line in enumerate(path.read_text().splitlines(), 1):
            try:
                records.append(json.loads(line))
            except json.JSONDecodeError:
                pytest.fail(f"{case}: line {number} of {path} does not parse: {line[:200]}")
    return records


def listing(figures):
    return ", ".join(f"{name} {value}" for name, value in figures.items())


def run_case(simulator, toplevel, module, case, build_dir, runs, extra_env, outputs):
    """One cocotb case in its own run folder, with the files it writes cleared first."""
    from cocotb_tools.runner import get_results

    seed = zlib.crc32(case.encode()) & 0x7FFFFFFF
    results = runs / "results" / f"{case}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    (runs / "run" / case).mkdir(parents=True, exist_ok=True)
    for path in outputs:
        path.unlink(missing_ok=True)
    try:
        simulator.test(
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            test_module=module,
            testcase=case,
            seed=seed,
            build_dir=build_dir,
            test_dir=runs / "run" / case,
            results_xml=str(results),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed % 1000000 + 1}"],
            extra_env={"SCP_TB_BUILD": str(BUILD), **extra_env},
        )
    except SystemExit:
        pass
    if not results.is_file():
        pytest.fail(f"{case}: the simulation ended without results, see {runs / 'run' / case}")
    total, failed = get_results(results)
    assert total == 1, f"{case}: {total} cocotb tests ran"
    failures = [node for node in ElementTree.parse(results).iter() if node.tag in ("failure", "error")]
    return total, failed, failures


@pytest.mark.parametrize("module, case", [pytest.param(module, case, id=case) for module, case in CASES])
def test_case(simulator, module, case):
    # the mutant run builds each simulator on its own first, so that a build failure never reads as a kill
    if os.environ.get("SCP_BUILD_ONLY"):
        pytest.skip("simulator built, test not run")
    misses = RUNS / "run" / case / "response_bound_misses.txt"
    figures = RUNS / "run" / case / "rate_figures.txt"
    total, failed, failures = run_case(
        simulator, "tb_top", module, case, BUILD / "sim", RUNS,
        {"SCP_BOUND_MISSES": str(misses), "SCP_RATE_FIGURES": str(figures)},
        [misses, figures],
    )
    rate_missed = failed == 1 and [node.get("type") for node in failures] == ["RateMiss"]
    if not (rate_missed and case in KNOWN_ISSUES):
        assert failed == 0, f"{case} failed: {' '.join(node.get('message', '') for node in failures)[:400]}"

    # a response-bound miss fails the case only after every other check of the test has passed
    late = {}
    for record in read_records(misses, case):
        late[record["class"]] = max(late.get(record["class"], 0), record["delay"])
    expected = []
    if case in BOUND_MISSES:
        listed = BOUND_MISSES[case]
        assert late, f"{case} is listed as missing the response bound ({listing(listed)}) but met it"
        worse = {row: delay for row, delay in late.items() if delay > listed.get(row, 12)}
        assert not worse, f"{case} failed: responses late by {listing(worse)} cycles, listed {listing(listed)}"
        expected.append(f"responses late by {listing(late)} cycles")
    else:
        assert not late, f"{case} failed: responses late by {listing(late)} cycles"

    # a listed rate case fails on its own figures, at most as far off as listed
    if case in KNOWN_ISSUES:
        listed = KNOWN_ISSUES[case]
        assert rate_missed, f"{case} is listed as missing {listing(listed)} but met every target"
        missed = [record for record in read_records(figures, case) if record["missed"]]
        assert missed, f"{case} raised RateMiss but recorded no missed figure in {figures}"
        worse = [
            f"{record['figure']} {record['value']} (listed {listed.get(record['figure'], 'none')}, target {record['target']})"
            for record in missed
            if record["figure"] not in listed
            or (record["value"] > listed[record["figure"]] if record["most"] else record["value"] < listed[record["figure"]])
        ]
        assert not worse, f"{case} failed: {'; '.join(worse)}"
        expected.append(", ".join(f"{record['figure']} {record['value']} against {record['target']}" for record in missed))
    if expected:
        pytest.xfail("; ".join(expected))


@pytest.mark.parametrize("case", HARNESS_CASES)
def test_harness_case(harness_simulator, case):
    if os.environ.get("SCP_BUILD_ONLY"):
        pytest.skip("simulator built, test not run")
    runs = RUNS / "harness"
    unmeasured = runs / "run" / case / "response_bound_unmeasured.txt"
    total, failed, failures = run_case(
        harness_simulator, HARNESS.stem, HARNESS_MODULE, case, BUILD / "harness_sim", runs,
        {"SCP_BOUND_UNMEASURED": str(unmeasured)},
        [unmeasured],
    )
    assert failed == 0, f"{case} failed: {' '.join(node.get('message', '') for node in failures)[:400]}"
