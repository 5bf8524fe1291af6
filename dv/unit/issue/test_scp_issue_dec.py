import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))
sys.path.insert(0, str(ROOT / "dv" / "model"))

from bench import build_and_run  # noqa: E402
from scpmodel import VLENB, VectorModel, asm, isa  # noqa: E402

SOURCES = ["rtl/scp_pkg.sv", "rtl/scp_issue_pkg.sv", "rtl/scp_issue_opv.sv", "rtl/scp_issue_mem.sv",
           "rtl/scp_issue_cls.sv", "rtl/scp_issue_dec.sv", "dv/unit/issue/tb_scp_issue_dec.sv"]
BUILD = ROOT / "build" / "unit" / "issue_dec"

NARROWING = [f"{op}.{form}" for op in ("vnsrl", "vnsra", "vnclipu", "vnclip") for form in ("wv", "wx", "wi")]
NARROWING_VTYPES = [(8, "mf4"), (8, "mf2"), (16, "mf2"), (8, "m1"), (16, "m1"), (32, "m1"), (8, "m2"),
                    (16, "m2"), (8, "m4"), (16, "m4"), (8, "m8"), (16, "m8")]
VRQ_VTYPES = [(32, "m1"), (32, "m2"), (32, "m4"), (32, "m8"), (16, "m4")]


def model_verdicts(cases):
    """Legality of each (sew, lmul, word) as the reference model decides it."""
    model = VectorModel()
    for register in range(32):
        model.set_vreg(register, bytes(VLENB))
    verdicts = []
    current = None
    for sew, lmul, word in cases:
        vtype = asm.vtype(sew, lmul)
        if vtype != current:
            response = model.step(asm.vsetvli(5, 10, vtype), opa=1)
            assert not response.trap and response.data == 1
            current = vtype
        response = model.step(word, opa=0x1000)
        illegal = response.trap and response.cause == isa.CAUSE_ILLEGAL
        assert illegal or not response.trap, f"{word:08x} trapped with cause {response.cause}"
        verdicts.append(not illegal)
    return verdicts


def run_cases(name, cases):
    verdicts = model_verdicts(cases)
    BUILD.mkdir(parents=True, exist_ok=True)
    case_file = BUILD / f"{name}.hex"
    with open(case_file, "w") as out:
        for (sew, lmul, word), legal in zip(cases, verdicts):
            out.write(f"{word:08x}0000{asm.vtype(sew, lmul):02x}{int(legal):02x}\n")
    run = build_and_run("tb_scp_issue_dec", SOURCES, [f"+cases={case_file}", f"+count={len(cases)}"])
    print(run.stdout)
    assert "PASS" in run.stdout
    # both verdicts must be exercised, or the comparison proves little
    assert any(verdicts) and not all(verdicts)


def narrowing_cases():
    cases = []
    for sew, lmul in NARROWING_VTYPES:
        for mnemonic in NARROWING:
            form = mnemonic.split(".")[1]
            for vs2 in (8, 9, 12, 16):
                for vd in range(32):
                    # masking changes the verdict only through a destination in v0
                    for vm in (1, 0) if vd in (0, 1, vs2) else (1,):
                        sources = sorted({4, vd, vs2 + 1}) if form == "wv" else [10]
                        for vs1 in sources:
                            cases.append((sew, lmul, asm.encode(mnemonic, vd, vs2, vs1, vm=vm)))
    return cases


def vrq_cases():
    cases = []
    for sew, lmul in VRQ_VTYPES:
        for vs2 in (0, 4, 8, 16, 24):
            for vs1 in (0, 8, 12, 16, 24):
                for vd in range(32):
                    for vm in (1, 0):
                        cases.append((sew, lmul, asm.vrq(vd, vs2, vs1, 3, vm=vm)))
    return cases


def test_narrowing_decode():
    run_cases("narrowing", narrowing_cases())


def test_vrq_decode():
    run_cases("vrq", vrq_cases())
