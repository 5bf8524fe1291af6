import argparse
import re
import resource
import sys
import time
import zlib
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TB = ROOT / "dv" / "tb"
MACRO_MODELS = sorted((ROOT / "rtl" / "ram" / "sim").glob("*.v"))

# the runner hands sys.path to the simulator's Python
for path in (ROOT / "dv" / "model", TB):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


INITIAL = re.compile(r"^\s*initial\b", re.MULTILINE)


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(1)


def peak_memory():
    return resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss / 1024 / 1024


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--cells", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--case", required=True)
    args = parser.parse_args()

    if not args.netlist.is_file():
        fail(f"no netlist at {args.netlist}, run make synth first or set NETLIST")
    cells = sorted(args.cells.glob("*RVT*.v"))
    if not cells or not (args.cells / "empty.v").is_file():
        fail(f"no ASAP7 cell models in {args.cells}")
    design = [args.netlist.resolve(), *cells, args.cells / "empty.v", *MACRO_MODELS]

    # every flop and RAM word of the unit must start at X, which an initial value would hide
    for path in design:
        if INITIAL.search(path.read_text(errors="replace")):
            fail(f"{path} sets an initial value")

    from cocotb_tools.runner import get_results, get_runner

    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    sim = get_runner("icarus")

    started = time.monotonic()
    try:
        sim.build(
            sources=[ROOT / "dv" / "gate" / "tb_netlist.v", *design],
            hdl_toplevel="tb_netlist",
            build_dir=build / "sim",
            timescale=("1ns", "1ps"),
        )
    except BaseException:
        # a compile that was stopped leaves a partial sim.vvp, which the runner would later take as
        # up to date
        (build / "sim" / "sim.vvp").unlink(missing_ok=True)
        raise
    print(f"netlist build: {time.monotonic() - started:.0f} s, peak memory {peak_memory():.1f} GB")

    started = time.monotonic()
    seed = zlib.crc32(args.case.encode()) & 0x7FFFFFFF
    results = build / "results" / f"{args.case}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    unmeasured = build / "run" / args.case / "response_bound_unmeasured.txt"
    unmeasured.parent.mkdir(parents=True, exist_ok=True)
    unmeasured.unlink(missing_ok=True)
    try:
        sim.test(
            hdl_toplevel="tb_netlist",
            hdl_toplevel_lang="verilog",
            test_module="top_tests_netlist",
            testcase=args.case,
            seed=seed,
            build_dir=build / "sim",
            test_dir=build / "run" / args.case,
            results_xml=str(results),
            extra_env={"SCP_TB_BUILD": str(build), "SCP_BOUND_UNMEASURED": str(unmeasured)},
        )
    except SystemExit:
        pass
    print(f"netlist simulation: {time.monotonic() - started:.0f} s, peak memory {peak_memory():.1f} GB")

    if not results.is_file():
        fail(f"{args.case}: the simulation ended without results, see {build / 'run' / args.case}")
    total, failed = get_results(results)
    if total != 1 or failed != 0:
        fail(f"{args.case} on {args.netlist}: {failed} of {total} cocotb tests failed")
    # the netlist has no register-file read probe, so the bound of every response counted from a read
    # is reported here as not measured
    if unmeasured.is_file():
        for line in unmeasured.read_text().splitlines():
            print(f"not measured: {line}")
    print(f"pass: {args.case} on {args.netlist}")


if __name__ == "__main__":
    main()
