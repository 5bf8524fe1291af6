import fcntl
import hashlib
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


# failing tests kept in the suite, each a line of the known-issues list in doc/verification.rst
KNOWN_ISSUES = {
    "alu_chain_timing_three_groups": "6 cycles behind a head load and 64 with an instruction between: at LMUL 8 the head "
    "load or the instruction between, the producer and the consumer need 24 registers against 16 shadow slots, so the "
    "consumer is renamed only after the producer's first write, and with an instruction between only after the producer "
    "has finished, when it waits for the older instruction in the ALU",
    "chain_random": "6 to 67 cycles at LMUL 8 with three groups in flight, as in alu_chain_timing_three_groups; 4 or 5 "
    "cycles for load producers (seeds 0xc4a10001 and 0xc4a10003, chain_9 to chain_15), where the ALU selects an EG "
    "captured from another unit's write in the next cycle and the consumer's first write then loses its bank to the load",
    "conv_throughput_reordering": "MAC use 0.822 against 0.85 with the trap enables clear on a memory that reorders bursts "
    "across IDs: the weight loads are renamed only once the dot product two ahead has read its weights, about 70 cycles "
    "before their data is needed, and a burst that the memory holds back past that stalls the MAC",
    "conv_throughput_traps_reordering": "MAC use 0.773 against 0.85 with the trap enables set on a memory that reorders "
    "bursts across IDs: late weight bursts as in conv_throughput_reordering, and the scalar core waiting at each pixel "
    "end for the response of scp.vrq, which comes after its last element group",
    "conv_pipelined_reordering": "MAC use 0.841 against 0.85 with the trap enables clear on a memory that reorders "
    "bursts across IDs: late weight bursts as in conv_throughput_reordering stretch the dot products that wait for them, "
    "207 cycles lost inside dot products and 68 between them",
    "load_stream_rate_lat100_reordering": "0.995 beats per cycle at LMUL 8 on a memory 100 cycles away that reorders bursts "
    "across IDs (1.000 at LMUL 4, and at both LMUL in order): from the seventh load on, each load waits 31 to 127 cycles for "
    "registers, because the 16 shadow slots hold two LMUL 8 groups and a superseded group is released only after the load "
    "that writes it has drained, so its bursts start too late to keep the R channel busy",
    "lsu_element_rate": "0.960 elements per cycle for strided and 0.955 for indexed loads at latency 0 against one, because "
    "the element engine takes the next access only after the last EG of the one before is written, 16 and 18 idle cycles",
}

# cases whose responses miss the 12-cycle bound of the timing bounds while every other check passes,
# each a line of the known-issues list in doc/verification.rst
BOUND_MISSES = {
    "alu_cover_mixed": "CSR accesses and vset{i}vl{i} answer up to 64 cycles after acceptance (5 responses); "
    "instructions that update no element answer up to 230 cycles after acceptance (2 responses)",
    "bus_error_read_write_close": "CSR accesses and vset{i}vl{i} answer up to 116 cycles after acceptance (18 "
    "responses)",
    "lsu_strided": "instructions that update no element answer up to 252 cycles after acceptance (3 responses); CSR "
    "accesses and vset{i}vl{i} answer up to 504 cycles after acceptance (2 responses)",
    "perm_cover_e16": "an instruction that updates no element answers 15 cycles after acceptance",
    "port_rules_traps": "a CSR access or vset{i}vl{i} answers 32 cycles after acceptance",
    "random_stream_mac": "a CSR access or vset{i}vl{i} answers 23 cycles after acceptance",
    "random_stream_mac_chained": "a CSR access or vset{i}vl{i} answers 16 cycles after acceptance",
    "random_stream_mask": "instructions that update no element answer up to 95 cycles after acceptance (5 "
    "responses); a CSR access or vset{i}vl{i} answers 36 cycles after acceptance",
    "random_stream_memory": "an instruction that updates no element answers 13 cycles after acceptance",
    "random_stream_memory_forms": "an instruction that updates no element answers 377 cycles after acceptance",
    "random_stream_memory_forms_full": "CSR accesses and vset{i}vl{i} answer up to 476 cycles after acceptance (4 "
    "responses); instructions that update no element answer up to 369 cycles after acceptance (3 responses)",
    "random_stream_mixed_buserr": "an instruction that updates no element answers 170 cycles after acceptance",
    "random_stream_mixed_busy40": "a CSR access or vset{i}vl{i} answers 97 cycles after acceptance",
    "random_stream_mixed_steady40": "a CSR access or vset{i}vl{i} answers 19 cycles after acceptance; an instruction "
    "that updates no element answers 25 cycles after acceptance",
    "random_stream_perm": "instructions that update no element answer up to 184 cycles after acceptance (3 "
    "responses)",
    "random_stream_perm_traps": "a CSR access or vset{i}vl{i} answers 119 cycles after acceptance",
    "random_stream_rq": "CSR accesses and vset{i}vl{i} answer up to 152 cycles after acceptance (2 responses)",
    "random_stream_traps": "a CSR access or vset{i}vl{i} answers 83 cycles after acceptance",
    "reduction_and_vl_zero": "CSR accesses and vset{i}vl{i} answer up to 85 cycles after acceptance (2 responses)",
    "region_sweep_lat40": "a store answers 16 cycles after its last source read",
    "soak_dense_buserr": "a CSR access or vset{i}vl{i} answers 14 cycles after acceptance",
    "soak_dense_interleave": "an instruction that updates no element answers 153 cycles after acceptance; CSR "
    "accesses and vset{i}vl{i} answer up to 31 cycles after acceptance (2 responses)",
    "soak_mixed_interleave": "an instruction that updates no element answers 24 cycles after acceptance",
    "store_element_order": "instructions that update no element answer up to 368 cycles after acceptance (6 "
    "responses); CSR accesses and vset{i}vl{i} answer up to 499 cycles after acceptance (6 responses)",
    "write_log_alu": "CSR accesses and vset{i}vl{i} answer up to 55 cycles after acceptance (5 responses); "
    "instructions that update no element answer up to 228 cycles after acceptance (2 responses)",
    "write_log_custom_mixed": "a CSR access or vset{i}vl{i} answers 92 cycles after acceptance",
    "write_log_mac_perm": "an instruction that updates no element answers 15 cycles after acceptance",
    "write_log_memory": "CSR accesses and vset{i}vl{i} answer up to 487 cycles after acceptance (5 responses); "
    "instructions that update no element answer up to 370 cycles after acceptance (3 responses)",
}

BUILD_ARGS = ["--assert", "--coverage-user", "--coverage-line", "--x-initial", "unique", "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style"]


def source_digest():
    """Hash of every source of the top-level simulator and of its build arguments."""
    digest = hashlib.sha256(" ".join(BUILD_ARGS).encode())
    sources = [ROOT / line.strip() for line in FILELIST.read_text().splitlines() if line.strip()]
    for path in [*sources, TB / "tb_top.sv"]:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


@pytest.fixture(scope="session")
def simulator():
    from cocotb_tools import runner as cocotb_runner

    if not FILELIST.is_file():
        pytest.fail(f"{FILELIST} is missing, so the top level cannot be built")
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("SCP_JOBS", "2"))
    sim = cocotb_runner.get_runner("verilator")

    # parallel workers share one build: the first one builds, the others wait on the lock and reuse it
    BUILD.mkdir(parents=True, exist_ok=True)
    stamp = BUILD / "sim" / "sources.sha256"
    with open(BUILD / "sim.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        digest = source_digest()
        if not stamp.is_file() or stamp.read_text() != digest:
            stamp.unlink(missing_ok=True)
            sim.build(
                sources=[TB / "tb_top.sv"],
                cwd=ROOT,
                hdl_toplevel="tb_top",
                build_dir=BUILD / "sim",
                build_args=["-f", str(FILELIST), *BUILD_ARGS],
                timescale=("1ns", "1ps"),
                always=True,
            )
            stamp.write_text(digest)
    return sim


@pytest.mark.parametrize(
    "module, case",
    [
        pytest.param(module, case, id=case, marks=pytest.mark.xfail(strict=True, reason=KNOWN_ISSUES[case]))
        if case in KNOWN_ISSUES
        else pytest.param(module, case, id=case)
        for module, case in CASES
    ],
)
def test_case(simulator, module, case):
    from cocotb_tools.runner import get_results

    # the mutant run builds each simulator on its own first, so that a build failure never reads as a kill
    if os.environ.get("SCP_BUILD_ONLY"):
        pytest.skip("simulator built, test not run")
    seed = zlib.crc32(case.encode()) & 0x7FFFFFFF
    results = RUNS / "results" / f"{case}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    misses = RUNS / "run" / case / "response_bound_misses.txt"
    misses.parent.mkdir(parents=True, exist_ok=True)
    misses.unlink(missing_ok=True)
    try:
        simulator.test(
            hdl_toplevel="tb_top",
            hdl_toplevel_lang="verilog",
            test_module=module,
            testcase=case,
            seed=seed,
            build_dir=BUILD / "sim",
            test_dir=RUNS / "run" / case,
            results_xml=str(results),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed % 1000000 + 1}"],
            extra_env={"SCP_TB_BUILD": str(BUILD), "SCP_BOUND_MISSES": str(misses)},
        )
    except SystemExit:
        pass
    if not results.is_file():
        pytest.fail(f"{case}: the simulation ended without results, see {RUNS / 'run' / case}")
    total, failed = get_results(results)
    assert total == 1, f"{case}: {total} cocotb tests ran"
    reasons = [node.get("message", "") for node in ElementTree.parse(results).iter() if node.tag in ("failure", "error")]
    assert failed == 0, f"{case} failed: {' '.join(reasons)[:400]}"

    # a response-bound miss fails the case only after every other check of the test has passed
    missed = misses.read_text() if misses.is_file() else ""
    if case in BOUND_MISSES:
        assert missed, f"{case} is listed as missing the response bound but met it"
        pytest.xfail(f"{BOUND_MISSES[case]} (seen: {missed[:300]})")
    assert not missed, f"{case} failed: {missed[:400]}"
