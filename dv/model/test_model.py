import random
import time
import zlib

import numpy as np
import pytest

from scpmodel import VLENB, VectorModel, asm, isa, qemu, randgen, requantize

ALL_VTYPES = [
    (sew, lmul, ta, ma)
    for sew in (8, 16, 32)
    for lmul in randgen.LMULS_FOR_SEW[sew]
    for ta in (False, True)
    for ma in (False, True)
]

SINGLE_VTYPE_STREAMS = {
    "e8-mf4-tu-mu": (8, "mf4", False, False),
    "e8-m1-ta-ma": (8, "m1", True, True),
    "e8-m8-tu-ma": (8, "m8", False, True),
    "e16-mf2-ta-mu": (16, "mf2", True, False),
    "e16-m2-tu-mu": (16, "m2", False, False),
    "e16-m4-ta-ma": (16, "m4", True, True),
    "e32-m1-tu-ma": (32, "m1", False, True),
    "e32-m2-ta-mu": (32, "m2", True, False),
    "e32-m8-tu-mu": (32, "m8", False, False),
}
MIXED_STREAMS = ["mixed-alder", "mixed-birch", "mixed-cedar", "mixed-dogwood"]

# vf8 needs a source EEW of SEW/8, which ELEN 32 never allows
NEVER_LEGAL = {"vzext.vf8", "vsext.vf8"}

REGION_ALL = (0, 0xFFFFFFE0, 3)


def seed_of(name):
    return zlib.crc32(name.encode())


def csr_write(model, number, value):
    response = model.step(asm.csr("csrrw", 0, number, 1), opa=value)
    assert not response.trap
    return response


def set_region(model, index, base, limit, perm):
    csr_write(model, isa.CSR_SCPRBASE + index, base)
    csr_write(model, isa.CSR_SCPRLIMIT + index, limit)
    csr_write(model, isa.CSR_SCPRPERM + index, perm)


def configure(model, sew, lmul="m1", vl=None, ta=True, ma=True):
    avl = 0xFFFFFFFF if vl is None else vl
    response = model.step(asm.vsetvli(5, 10, asm.vtype(sew, lmul, ta, ma)), opa=avl)
    assert not response.trap
    return response.data


def fresh_model(seed=1):
    """Model with every register written from a seeded pattern and all memory open."""
    model = VectorModel()
    generator = random.Random(seed)
    for reg in range(32):
        model.set_vreg(reg, bytes(generator.getrandbits(8) for _ in range(VLENB)))
    set_region(model, 0, *REGION_ALL)
    return model


def loaded_model(registers, vxrm):
    """Model holding the register file of a QEMU program and its rounding mode."""
    model = VectorModel()
    for reg in range(32):
        model.set_vreg(reg, registers[reg * VLENB : (reg + 1) * VLENB])
    model.step(asm.csr("csrrwi", 0, isa.CSR_VXRM, vxrm))
    return model


def elements(model, reg, eew, count, signed=False):
    raw = b"".join(model.vreg_bytes(r) for r in range(reg, min(32, reg + 8)))
    dtype = {8: "<i1", 16: "<i2", 32: "<i4"}[eew] if signed else {8: "<u1", 16: "<u2", 32: "<u4"}[eew]
    return np.frombuffer(raw, dtype=dtype)[:count].astype(np.int64)


def compare_outcome(generator, outcome):
    model = generator.model
    mismatches = model.compare_vregs(outcome.registers)
    assert not mismatches, f"vector registers differ (reg, byte, model, qemu): {mismatches[:8]}"
    assert outcome.vl == model.vl
    assert outcome.vtype == model.vtype
    assert outcome.vxsat == model.vxsat
    assert outcome.vstart == model.vstart
    assert outcome.results == [value & 0xFFFFFFFF for value in generator.expected_results]
    memory = model.memory.read(qemu.MEMORY, qemu.MEMORY_SIZE)
    differing = [k for k in range(len(memory)) if memory[k] != outcome.memory[k]]
    assert not differing, f"memory differs at buffer offsets {differing[:8]}"


# encoder against the GNU assembler

def _encoder_cases():
    cases = []
    for entry in isa.ENTRIES:
        if entry.opcode != isa.OPCODE_OPV:
            continue
        values = {"vd": 8, "vs2": 16, "vs1": 24, "rs1": 10, "rd": 11, "imm": 29 if entry.unsigned_imm else -3}
        operands = [values[name] for name in entry.syntax]
        for vm in (1, 0) if entry.vm is None else (entry.vm,):
            cases.append((asm.encode(entry.mnemonic, *operands, vm=vm), asm.text(entry.mnemonic, *operands, vm=vm)))
    for name, (store, eew, mop, lumop, nf, kind) in asm.MEMORY.items():
        if kind == "whole":
            vd = 8
        else:
            vd = 8 if nf <= 3 else 0
        for vm in (1, 0) if kind not in ("whole", "mask") else (1,):
            second = 12 if kind == "strided" else 24
            cases.append((asm.mem(name, vd, 10, second, vm=vm), asm.mem_text(name, vd, 10, second, vm=vm)))
    cases.append((asm.vsetvli(5, 10, asm.vtype(16, "mf2", False, True)), "vsetvli x5, x10, e16, mf2, tu, ma"))
    cases.append((asm.vsetivli(5, 17, asm.vtype(32, "m4", True, False)), "vsetivli x5, 17, e32, m4, ta, mu"))
    cases.append((asm.vsetvl(5, 10, 11), "vsetvl x5, x10, x11"))
    for mnemonic in asm.CSR_FUNCT3:
        cases.append((asm.csr(mnemonic, 5, isa.CSR_VXRM, 3), f"{mnemonic} x5, vxrm, {3 if mnemonic.endswith('i') else 'x3'}"))
    return cases


def test_encoder_matches_assembler():
    cases = _encoder_cases()
    words = qemu.assemble_words([text for _, text in cases])
    assert len(words) == len(cases)
    wrong = [(text, f"{word:#010x}", f"{ours:#010x}") for (ours, text), word in zip(cases, words) if ours != word]
    assert not wrong, f"encoder differs from the assembler: {wrong[:8]}"


def test_custom_encodings():
    assert asm.scp_vqdot_vv(4, 8, 12) == 0x5B | (4 << 7) | (12 << 15) | (8 << 20) | (1 << 25)
    assert asm.scp_vqdotus_vx(4, 8, 11, vm=0) == 0x5B | (4 << 7) | (4 << 12) | (11 << 15) | (8 << 20) | (1 << 26)
    assert asm.scp_vqdotu_vv(4, 8, 12) >> 26 == 0b000010
    word = asm.vrq(2, 8, 16, 13, vm=0)
    assert word == 0x5B | (2 << 7) | (1 << 12) | (16 << 15) | (8 << 20) | (13 << 27)


# standard instructions against QEMU

@pytest.mark.parametrize("name", sorted(SINGLE_VTYPE_STREAMS))
def test_qemu_single_vtype_stream(name):
    generator = randgen.StreamGenerator(seed_of(name), [SINGLE_VTYPE_STREAMS[name]])
    program = generator.generate(80)
    compare_outcome(generator, qemu.run(program))


@pytest.mark.parametrize("name", MIXED_STREAMS)
def test_qemu_mixed_stream(name):
    generator = randgen.StreamGenerator(seed_of(name), ALL_VTYPES)
    program = generator.generate(100, memory_share=0.3)
    compare_outcome(generator, qemu.run(program))


def _sweep(name, mnemonics, emit):
    """Stream that tries every mnemonic under random vtypes until it is legal once."""
    generator = randgen.StreamGenerator(seed_of(name), ALL_VTYPES)
    missing = []
    for mnemonic in mnemonics:
        for _ in range(60):
            generator.vset()
            if emit(generator, mnemonic):
                break
        else:
            missing.append(mnemonic)
    return generator, missing


@pytest.mark.parametrize("part", range(4))
def test_qemu_every_arithmetic_mnemonic(part):
    names = [name for name in randgen.standard_arithmetic() if name not in NEVER_LEGAL]
    chunk = names[part::4]
    generator, missing = _sweep(f"sweep-arith-{part}", chunk, lambda g, m: g.arithmetic_op(m))
    assert not missing, f"never legal in the sweep: {missing}"
    compare_outcome(generator, qemu.run(generator.program))


@pytest.mark.parametrize("part", range(3))
def test_qemu_every_memory_mnemonic(part):
    chunk = randgen.standard_memory()[part::3]
    generator, missing = _sweep(f"sweep-memory-{part}", chunk, lambda g, m: g.memory_op(m))
    assert not missing, f"never legal in the sweep: {missing}"
    compare_outcome(generator, qemu.run(generator.program))


# custom instructions

QDOT_SIGNS = {"vqdot": (True, True), "vqdotus": (True, False), "vqdotu": (False, False)}


def _numpy_qdot(accumulators, a_bytes, b_bytes, a_signed, b_signed):
    a = a_bytes.astype(np.int8 if a_signed else np.uint8).astype(np.int64).reshape(-1, 4)
    b = b_bytes.astype(np.int8 if b_signed else np.uint8).astype(np.int64).reshape(-1, 4)
    exact = accumulators.astype(np.int64) + (a * b).sum(axis=1)
    return exact, exact.astype(np.int32)


@pytest.mark.parametrize("op", sorted(QDOT_SIGNS))
@pytest.mark.parametrize("form", ["vv", "vx"])
@pytest.mark.parametrize("lmul,masked", [("m1", False), ("m2", True), ("m8", False), ("m4", True)])
def test_qdot_against_numpy(op, form, lmul, masked):
    model = fresh_model(seed_of(f"qdot-{op}-{form}-{lmul}"))
    vl = configure(model, 32, lmul, vl=77 if lmul != "m1" else 25, ta=False, ma=masked)
    groups = {"m1": 1, "m2": 2, "m4": 4, "m8": 8}[lmul]
    vs2, vs1 = 8, 16
    vd = (24 if groups == 8 else groups) if masked else 0
    old = elements(model, vd, 32, vl, signed=True)
    old_register = b"".join(model.vreg_bytes(r) for r in range(vd, vd + groups))
    a_bytes = elements(model, vs2, 8, 4 * vl)
    scalar = 0x80FF017F
    if form == "vv":
        b_bytes = elements(model, vs1, 8, 4 * vl)
        word = asm.encode(f"scp.{op}.vv", vd, vs2, vs1, vm=0 if masked else 1)
    else:
        b_bytes = np.tile(np.frombuffer(scalar.to_bytes(4, "little"), dtype=np.uint8).astype(np.int64), vl)
        word = asm.encode(f"scp.{op}.vx", vd, vs2, 11, vm=0 if masked else 1)
    mask = elements(model, 0, 8, VLENB)
    active = np.array([(mask[i // 8] >> (i % 8)) & 1 if masked else 1 for i in range(vl)], dtype=bool)

    exact, wrapped = _numpy_qdot(old, a_bytes, b_bytes, *QDOT_SIGNS[op])
    overflowing = [i for i in range(vl) if active[i] and not -(1 << 31) <= exact[i] < (1 << 31)]

    # with the trap enabled the first active overflow, if any, must trap
    csr_write(model, isa.CSR_SCPTRAP, isa.SCPTRAP_DOTOVF)
    response = model.step(word, opa=scalar)
    if overflowing:
        assert response == (True, isa.CAUSE_DOTOVF, 0, True)
        assert model.vstart == overflowing[0]
        csr_write(model, isa.CSR_SCPTRAP, 0)
        response = model.step(word, opa=scalar)
    assert response == (False, 0, 0, True)
    expected = np.where(active, wrapped, -1 if masked else old)
    assert np.array_equal(elements(model, vd, 32, vl, signed=True), expected)
    new_register = b"".join(model.vreg_bytes(r) for r in range(vd, vd + groups))
    assert new_register[4 * vl :] == old_register[4 * vl :], "tail must stay undisturbed under tu"
    assert model.vxsat == 0


def _overflow_setup(first, masked_overflow=None):
    model = fresh_model(seed_of("qdot-overflow"))
    vl = configure(model, 32, "m1", vl=32)
    for reg, fill in ((8, 0x7F), (16, 0x7F)):
        model.set_vreg(reg, bytes([fill]) * VLENB)
    accumulators = [i * 1000 for i in range(32)]
    accumulators[first] = 0x7FFFFFFF - 100
    accumulators[first + 3] = 0x7FFFFFFF - 5
    if masked_overflow is not None:
        accumulators[masked_overflow] = 0x7FFFFFFF
    model.set_vreg(4, b"".join((value & 0xFFFFFFFF).to_bytes(4, "little") for value in accumulators))
    return model, vl, accumulators


def test_qdot_overflow_wraps_when_trap_disabled():
    model, vl, accumulators = _overflow_setup(5)
    response = model.step(asm.scp_vqdot_vv(4, 8, 16))
    assert not response.trap
    exact, wrapped = _numpy_qdot(
        np.array(accumulators), elements(model, 8, 8, 4 * vl), elements(model, 16, 8, 4 * vl), True, True
    )
    assert exact[5] > 0x7FFFFFFF
    assert np.array_equal(elements(model, 4, 32, vl, signed=True), wrapped)
    assert model.vxsat == 0


def test_qdot_overflow_traps_at_first_element_and_resumes():
    model, vl, accumulators = _overflow_setup(5)
    before = elements(model, 4, 32, vl, signed=True)
    csr_write(model, isa.CSR_SCPTRAP, isa.SCPTRAP_DOTOVF)
    word = asm.scp_vqdot_vv(4, 8, 16)
    response = model.step(word)
    assert response == (True, isa.CAUSE_DOTOVF, 0, True)
    assert model.vstart == 5
    exact, wrapped = _numpy_qdot(
        np.array(accumulators), elements(model, 8, 8, 4 * vl), elements(model, 16, 8, 4 * vl), True, True
    )
    after = elements(model, 4, 32, vl, signed=True)
    assert np.array_equal(after[:5], wrapped[:5])
    assert np.array_equal(after[5:], before[5:])

    # handler clears the enable and resumes from vstart
    csr_write(model, isa.CSR_SCPTRAP, 0)
    assert not model.step(word).trap
    assert model.vstart == 0
    assert np.array_equal(elements(model, 4, 32, vl, signed=True), wrapped)


@pytest.mark.parametrize("position", [0, 31])
def test_qdot_overflow_at_first_and_last_element(position):
    model = fresh_model()
    configure(model, 32, "m1", vl=32)
    model.set_vreg(8, bytes([0x80]) * VLENB)
    model.set_vreg(16, bytes([0x80]) * VLENB)
    accumulators = [-(1 << 31)] * 32
    accumulators[position] = (1 << 31) - 0x10000
    model.set_vreg(4, _pack32(accumulators, VLENB))
    csr_write(model, isa.CSR_SCPTRAP, isa.SCPTRAP_DOTOVF)
    assert model.step(asm.scp_vqdot_vv(4, 8, 16)) == (True, isa.CAUSE_DOTOVF, 0, True)
    assert model.vstart == position
    values = elements(model, 4, 32, 32, signed=True)
    assert list(values[:position]) == [-(1 << 31) + 0x10000] * position
    assert values[position] == (1 << 31) - 0x10000


def test_qdot_masked_off_element_never_traps():
    model, vl, _ = _overflow_setup(20, masked_overflow=2)
    mask = bytearray(VLENB)
    for i in range(vl):
        if i not in (2, 20):
            mask[i // 8] |= 1 << (i % 8)
    model.set_vreg(0, bytes(mask))
    csr_write(model, isa.CSR_SCPTRAP, isa.SCPTRAP_DOTOVF)
    configure(model, 32, "m1", vl=32, ma=False)
    response = model.step(asm.scp_vqdot_vv(4, 8, 16, vm=0))
    assert response == (True, isa.CAUSE_DOTOVF, 0, True)
    assert model.vstart == 23


def _vrq_inputs(generator, count):
    values, multipliers, shifts = [], [], []
    for _ in range(count):
        roll = generator.random()
        if roll < 0.1:
            values.append(0x80000000)
            multipliers.append(0x80000000)
        elif roll < 0.4:
            values.append(generator.randrange(-(1 << 18), 1 << 18) & 0xFFFFFFFF)
            multipliers.append(generator.randrange(1 << 29, 1 << 31))
        else:
            values.append(generator.getrandbits(32))
            multipliers.append(generator.getrandbits(32))
        shifts.append(generator.choice([0, 1, 2, 5, 8, 15, 31, generator.getrandbits(32)]))
    return values, multipliers, shifts


def _pack32(values, total):
    data = b"".join((value & 0xFFFFFFFF).to_bytes(4, "little") for value in values)
    return data.ljust(total, b"\xa5")


@pytest.mark.parametrize("vxrm", range(4))
@pytest.mark.parametrize("lmul,masked,ta,ma", [(1, False, True, True), (2, True, False, False), (4, True, True, False), (8, False, False, True)])
def test_vrq_matches_unfused_sequence_on_qemu(vxrm, lmul, masked, ta, ma):
    name = f"vrq-{vxrm}-{lmul}-{int(masked)}"
    generator = random.Random(seed_of(name))
    vl = 128 * lmul // 4 - generator.randrange(4)
    vs2, vs1, shift, vd, narrow = 8, 16, 16 + lmul, 2, 4
    values, multipliers, shifts = _vrq_inputs(generator, 32 * lmul)
    registers = bytearray(generator.getrandbits(8) for _ in range(32 * VLENB))
    registers[vs2 * VLENB : (vs2 + lmul) * VLENB] = _pack32(values, lmul * VLENB)
    registers[vs1 * VLENB : (vs1 + lmul) * VLENB] = _pack32(multipliers, lmul * VLENB)
    registers[shift * VLENB : (shift + lmul) * VLENB] = _pack32(shifts, lmul * VLENB)
    zero_point = generator.choice([0, 3, -128, 0x7FFFFF00, -(1 << 31) + 7]) & 0xFFFFFFFF

    program = qemu.Program(bytes(registers), bytes(qemu.MEMORY_SIZE), {13: zero_point, 14: vl}, vxrm=vxrm)
    policy = f"{'ta' if ta else 'tu'}, {'ma' if ma else 'mu'}"
    suffix = ", v0.t" if masked else ""
    wide = {1: "m1", 2: "m2", 4: "m4", 8: "m8"}[lmul]
    half = {1: "mf2", 2: "m1", 4: "m2", 8: "m4"}[lmul]
    quarter = {1: "mf4", 2: "mf2", 4: "m1", 8: "m2"}[lmul]
    for line in (
        f"vsetvli x5, x14, e32, {wide}, {policy}",
        f"vsmul.vv v{vs2}, v{vs2}, v{vs1}{suffix}",
        f"vssra.vv v{vs2}, v{vs2}, v{shift}{suffix}",
        f"vsadd.vx v{vs2}, v{vs2}, x13{suffix}",
        f"vsetvli x5, x14, e16, {half}, {policy}",
        f"vnclip.wi v{narrow}, v{vs2}, 0{suffix}",
        f"vsetvli x5, x14, e8, {quarter}, {policy}",
        f"vnclip.wi v{vd}, v{narrow}, 0{suffix}",
    ):
        program.add(line)
    outcome = qemu.run(program)

    model = loaded_model(registers, vxrm)
    assert configure(model, 32, wide, vl=vl, ta=ta, ma=ma) == vl
    response = model.step(asm.vrq(vd, vs2, vs1, 13, vm=0 if masked else 1), opa=zero_point)
    assert response == (False, 0, 0, True)
    for reg in range(vd, vd + max(1, lmul // 4)):
        assert model.vreg_bytes(reg) == outcome.registers[reg], f"v{reg} differs from the unfused sequence"
    assert model.vxsat == outcome.vxsat
    assert outcome.vxsat == 1, "the inputs are chosen to saturate somewhere"


def test_vrq_saturation_trap_is_precise():
    generator = random.Random(seed_of("vrq-trap"))
    model = fresh_model(seed_of("vrq-trap"))
    configure(model, 32, "m2", vl=60)
    values = [generator.randrange(-250, 250) & 0xFFFFFFFF for _ in range(64)]
    multipliers = [0x40000000] * 64
    values[37] = 0x7FFFFFFF
    model.set_vreg(8, _pack32(values[:32], VLENB))
    model.set_vreg(9, _pack32(values[32:], VLENB))
    for reg in (16, 17):
        model.set_vreg(reg, _pack32(multipliers, VLENB))
    for reg in (18, 19):
        model.set_vreg(reg, bytes(VLENB))
    reference = [requantize(values[i], multipliers[i], 0, 0, 0)[0] for i in range(64)]
    assert not any(requantize(values[i], multipliers[i], 0, 0, 0)[1] for i in range(37))
    old = model.vreg_bytes(2)

    csr_write(model, isa.CSR_SCPTRAP, isa.SCPTRAP_RQSAT)
    word = asm.vrq(2, 8, 16, 0)
    assert model.step(word) == (True, isa.CAUSE_RQSAT, 0, True)
    assert model.vstart == 37
    assert model.vxsat == 0
    assert model.vreg_bytes(2)[:37] == bytes(reference[:37])
    assert model.vreg_bytes(2)[37:] == old[37:]

    csr_write(model, isa.CSR_SCPTRAP, 0)
    assert not model.step(word).trap
    assert model.vreg_bytes(2)[:60] == bytes(reference[:60])
    assert model.vxsat == 1


@pytest.mark.parametrize("position", [0, 63])
def test_vrq_trap_at_first_and_last_element(position):
    model = fresh_model()
    configure(model, 32, "m2", vl=64)
    values = [100] * 64
    values[position] = 1 << 20
    model.set_vreg(8, _pack32(values[:32], VLENB))
    model.set_vreg(9, _pack32(values[32:], VLENB))
    for reg in (16, 17):
        model.set_vreg(reg, _pack32([0x7FFFFFFF] * 32, VLENB))
    for reg in (18, 19):
        model.set_vreg(reg, bytes(VLENB))
    old = model.vreg_bytes(2)
    csr_write(model, isa.CSR_SCPTRAP, isa.SCPTRAP_RQSAT)
    assert model.step(asm.vrq(2, 8, 16, 0)) == (True, isa.CAUSE_RQSAT, 0, True)
    assert model.vstart == position
    assert model.vreg_bytes(2)[:position] == bytes([100]) * position
    assert model.vreg_bytes(2)[position:] == old[position:]


@pytest.mark.parametrize("sew", [8, 16, 32])
def test_vsmul_most_negative_squared_saturates(sew):
    model = fresh_model()
    configure(model, sew, "m1", vl=4)
    most_negative = 1 << (sew - 1)
    assert not model.step(asm.vmv_v_x(1, 10), opa=most_negative).trap
    for vxrm in range(4):
        csr_write(model, isa.CSR_VXSAT, 0)
        csr_write(model, isa.CSR_VXRM, vxrm)
        assert not model.step(asm.vsmul_vv(2, 1, 1)).trap
        assert list(elements(model, 2, sew, 4)) == [most_negative - 1] * 4
        assert model.vxsat == 1


# legality

def _illegal(model, word, opa=0, opb=0):
    response = model.step(word, opa, opb)
    return response.trap and response.cause == isa.CAUSE_ILLEGAL and response.data == word


LEGALITY = [
    # (name, sew, lmul, word, illegal)
    ("vadd aligned m2", 8, "m2", asm.vadd_vv(2, 4, 6), False),
    ("vadd vd misaligned m2", 8, "m2", asm.vadd_vv(1, 4, 6), True),
    ("vadd vs1 misaligned m4", 8, "m4", asm.vadd_vv(0, 4, 6), True),
    ("masked vadd into v0", 8, "m1", asm.vadd_vv(0, 4, 6, vm=0), True),
    ("masked compare into v0", 8, "m1", asm.vmseq_vv(0, 4, 6, vm=0), False),
    ("compare into lowest source register", 8, "m4", asm.vmseq_vv(4, 4, 8), False),
    ("compare into upper source register", 8, "m4", asm.vmseq_vv(5, 4, 8), True),
    ("vadc into v0", 8, "m1", asm.vadc_vvm(0, 4, 6), True),
    ("widening at sew 32", 32, "m1", asm.vwadd_vv(2, 4, 6), True),
    ("widening at lmul 8", 8, "m8", asm.vwadd_vv(0, 8, 16), True),
    ("widening source in high half", 8, "m2", asm.vwadd_vv(4, 6, 8), False),
    ("widening source in low half", 8, "m2", asm.vwadd_vv(4, 4, 8), True),
    ("widening fractional source overlap", 8, "mf2", asm.vwadd_vv(4, 4, 8), True),
    ("narrowing into low half", 8, "m2", asm.vnsrl_wv(4, 4, 8), False),
    ("narrowing into high half", 8, "m2", asm.vnsrl_wv(6, 4, 8), True),
    ("narrowing at sew 32", 32, "m1", asm.vnsrl_wv(1, 2, 4), True),
    ("vzext.vf4 at sew 16", 16, "m1", asm.vzext_vf4(1, 2), True),
    ("vzext.vf4 at sew 32", 32, "m1", asm.vzext_vf4(1, 2), False),
    ("vsext.vf2 at mf2 sew 16", 16, "mf2", asm.vsext_vf2(1, 2), False),
    ("vzext.vf8", 32, "m8", asm.vzext_vf8(0, 8), True),
    ("vrgather overlap", 8, "m1", asm.vrgather_vv(2, 2, 4), True),
    ("vrgatherei16 index emul 16", 8, "m8", asm.vrgatherei16_vv(0, 8, 16), True),
    ("vslideup overlap", 8, "m1", asm.vslideup_vx(2, 2, 10), True),
    ("vslidedown overlap", 8, "m1", asm.vslidedown_vx(2, 2, 10), False),
    ("vmsbf in place", 8, "m1", asm.vmsbf_m(2, 2), True),
    ("viota over source", 8, "m2", asm.viota_m(2, 2), True),
    ("vcompress masked", 8, "m1", asm.vcompress_vm(2, 4, 6) & ~(1 << 25), True),
    ("vmv.v.v with vs2", 8, "m1", asm.vmv_v_v(2, 4) | (3 << 20), True),
    ("vmv2r odd", 8, "m1", asm.vmv2r_v(3, 4), True),
    ("vmv3r", 8, "m1", asm.vmv2r_v(2, 4) | (2 << 15), True),
    ("opfvv", 8, "m1", asm.vadd_vv(2, 4, 6) | (1 << 12), True),
    ("scalar addi", 8, "m1", 0x00100093, True),
    ("system ecall", 8, "m1", 0x00000073, True),
    ("system funct3 4", 8, "m1", (asm.csr("csrrw", 0, isa.CSR_VXRM, 1) & ~(7 << 12)) | (4 << 12), True),
    ("unknown csr", 8, "m1", asm.csr("csrrs", 5, 0x7C0, 0), True),
    ("write vl", 8, "m1", asm.csr("csrrw", 0, isa.CSR_VL, 1), True),
    ("read vl", 8, "m1", asm.csr("csrrs", 5, isa.CSR_VL, 0), False),
    ("set vlenb with zero", 8, "m1", asm.csr("csrrsi", 5, isa.CSR_VLENB, 0), False),
    ("set vlenb with bits", 8, "m1", asm.csr("csrrsi", 5, isa.CSR_VLENB, 1), True),
    ("write scpbusaddr", 8, "m1", asm.csr("csrrwi", 0, isa.CSR_SCPBUSADDR, 0), True),
    ("vle64", 8, "m1", asm.vle64_v(2, 10), True),
    ("vle32 emul 16", 8, "m4", asm.vle32_v(0, 10), True),
    ("vle8 emul 1/8 is legal", 32, "m1", asm.vle8_v(1, 10), False),
    ("mew set", 8, "m1", asm.vle8_v(2, 10) | (1 << 28), True),
    ("scalar flw width", 8, "m1", asm.vle8_v(2, 10) | (2 << 12), True),
    ("reserved lumop", 8, "m1", asm.memory(False, 8, 2, 10, field2=0b00001), True),
    ("whole register masked", 8, "m1", asm.vl1re8_v(2, 10) & ~(1 << 25), True),
    ("whole register count 3", 8, "m1", asm.memory(False, 8, 3, 10, field2=isa.LUMOP_WHOLE, nf=3), True),
    ("whole register store width 16", 8, "m1", asm.memory(True, 16, 2, 10, field2=isa.LUMOP_WHOLE), True),
    ("vlm masked", 8, "m1", asm.vlm_v(2, 10) & ~(1 << 25), True),
    ("vlm width 16", 8, "m1", asm.memory(False, 16, 2, 10, field2=isa.LUMOP_MASK), True),
    ("segment past v31", 8, "m2", asm.vlseg4e8_v(26, 10), True),
    ("segment over 8 registers", 8, "m4", asm.vlseg3e8_v(0, 10), True),
    ("fault-only-first store", 8, "m1", asm.memory(True, 8, 2, 10, field2=isa.LUMOP_FAULT_FIRST), True),
    ("indexed load in low index half", 8, "m1", asm.vluxei16_v(2, 10, 2), False),
    ("indexed load in high index half", 8, "m1", asm.vluxei16_v(3, 10, 2), True),
    ("indexed segment over index", 8, "m1", asm.vluxseg2ei8_v(2, 10, 3), True),
    ("vqdot at sew 16", 16, "m1", asm.scp_vqdot_vv(2, 4, 6), True),
    ("vqdot at sew 32", 32, "m1", asm.scp_vqdot_vv(2, 4, 6), False),
    ("vqdot masked into v0", 32, "m1", asm.scp_vqdot_vv(0, 4, 6, vm=0), True),
    ("vqdot unassigned funct6", 32, "m1", asm.scp_vqdot_vv(2, 4, 6) | (3 << 26), True),
    ("custom funct3 010", 32, "m1", asm.scp_vqdot_vv(2, 4, 6) | (2 << 12), True),
    ("vrq at sew 16", 16, "m1", asm.vrq(2, 8, 16, 1), True),
    ("vrq legal", 32, "m4", asm.vrq(2, 8, 16, 1), False),
    ("vrq bit 26", 32, "m4", asm.vrq(2, 8, 16, 1) | (1 << 26), True),
    ("vrq into lowest vs2 register", 32, "m4", asm.vrq(8, 8, 16, 1), False),
    ("vrq into upper vs2 register", 32, "m4", asm.vrq(9, 8, 16, 1), True),
    ("vrq lmul 8 into lowest vs2 pair", 32, "m8", asm.vrq(8, 8, 16, 1), False),
    ("vrq lmul 8 into upper vs2 pair", 32, "m8", asm.vrq(10, 8, 16, 1), True),
    ("vrq lmul 2 into lowest vs2 register", 32, "m2", asm.vrq(8, 8, 16, 1), False),
    ("vrq lmul 2 into upper vs2 register", 32, "m2", asm.vrq(9, 8, 16, 1), True),
    ("vrq lmul 8 odd vd", 32, "m8", asm.vrq(3, 8, 16, 1), True),
    ("vrq into shift group", 32, "m4", asm.vrq(20, 8, 16, 1), True),
    ("vrq shift group past v31", 32, "m4", asm.vrq(2, 8, 28, 1), True),
    ("vrq masked into v0", 32, "m1", asm.vrq(0, 8, 16, 1, vm=0), True),
]


@pytest.mark.parametrize("name,sew,lmul,word,illegal", LEGALITY, ids=[case[0] for case in LEGALITY])
def test_legality(name, sew, lmul, word, illegal):
    model = fresh_model()
    configure(model, sew, lmul, vl=8)
    assert _illegal(model, word, opa=0x1000) == illegal


# register group overlap of narrowing destinations

NARROWING = [f"{base}.{form}" for base in ("vnsrl", "vnsra", "vnclipu", "vnclip") for form in ("wv", "wx", "wi")]
LMUL_EIGHTHS = {"mf4": 2, "mf2": 4, "m1": 8, "m2": 16, "m4": 32, "m8": 64}
NARROW_VTYPES = [(8, "mf4"), (8, "mf2"), (8, "m1"), (8, "m2"), (8, "m4"), (8, "m8"), (16, "mf2"), (16, "m1"), (16, "m2"), (16, "m4"), (16, "m8")]
IN_PLACE_VTYPES = [(sew, lmul) for sew, lmul in NARROW_VTYPES if lmul != "m8"]


def narrowing_legal(vd, vs2, lmul8):
    """Section 5.2 for a destination of half the source EEW: a source EMUL of at most 8, vd aligned, and
    an overlap with vs2 only where vd starts the source group."""
    destination = max(1, lmul8 // 8)
    source = max(1, lmul8 // 4)
    if lmul8 > 32 or vd % destination:
        return False
    return vd == vs2 or vd + destination <= vs2 or vs2 + source <= vd


def requantize_legal(vd, vs2, vs1, lmul):
    """The same rule for scp.vrq with its destination at EMUL LMUL/4, clear of vs1 and the shift group."""
    destination = max(1, lmul // 4)

    def meets(first, count):
        return vd < first + count and first < vd + destination

    if vd % destination or meets(vs1, 2 * lmul):
        return False
    return vd == vs2 or not meets(vs2, lmul)


@pytest.mark.parametrize("sew,lmul", NARROW_VTYPES, ids=[f"e{sew}-{lmul}" for sew, lmul in NARROW_VTYPES])
@pytest.mark.parametrize("mnemonic", NARROWING)
def test_narrowing_overlap_rule(mnemonic, sew, lmul):
    model = fresh_model()
    configure(model, sew, lmul, vl=8)
    entry = isa.BY_MNEMONIC[mnemonic]
    operands = {"vs2": 16, "vs1": 4, "rs1": 10, "imm": 3}
    wrong = []
    for vd in range(32):
        operands["vd"] = vd
        word = asm.encode(mnemonic, *[operands[name] for name in entry.syntax])
        if _illegal(model, word, opa=5) == narrowing_legal(vd, 16, LMUL_EIGHTHS[lmul]):
            wrong.append(vd)
    assert not wrong, f"{mnemonic} at e{sew} {lmul} with vs2 v16: legality differs from section 5.2 for vd {wrong}"


@pytest.mark.parametrize("lmul", [1, 2, 4, 8])
def test_vrq_overlap_rule(lmul):
    model = fresh_model()
    configure(model, 32, f"m{lmul}", vl=8)
    vs2, vs1 = (16, 0) if lmul == 8 else (8, 16)
    wrong = [vd for vd in range(32) if _illegal(model, asm.vrq(vd, vs2, vs1, 13)) == requantize_legal(vd, vs2, vs1, lmul)]
    assert not wrong, f"scp.vrq at m{lmul} with vs2 v{vs2} and vs1 v{vs1}: legality differs for vd {wrong}"


@pytest.mark.parametrize("sew,lmul", IN_PLACE_VTYPES, ids=[f"e{sew}-{lmul}" for sew, lmul in IN_PLACE_VTYPES])
def test_narrowing_in_place_matches_qemu(sew, lmul):
    generator = random.Random(seed_of(f"narrow-in-place-{sew}-{lmul}"))
    registers = bytes(generator.getrandbits(8) for _ in range(32 * VLENB))
    vlmax = LMUL_EIGHTHS[lmul] * VLENB // sew
    vl = generator.choice([vlmax, generator.randint(1, vlmax)])
    ta, ma = generator.random() < 0.5, generator.random() < 0.5
    vxrm = generator.randrange(4)
    shift = generator.getrandbits(32)
    program = qemu.Program(registers, bytes(qemu.MEMORY_SIZE), {10: vl, 11: shift}, vxrm=vxrm)
    program.add(f"vsetvli x5, x10, e{sew}, {lmul}, {'ta' if ta else 'tu'}, {'ma' if ma else 'mu'}")

    model = loaded_model(registers, vxrm)
    assert configure(model, sew, lmul, vl=vl, ta=ta, ma=ma) == vl

    # the destination is the lowest part of vs2 in every instruction, and vs1 and v0 stay clear of vs2
    for index, mnemonic in enumerate(NARROWING):
        group = (8, 16, 24)[index % 3]
        entry = isa.BY_MNEMONIC[mnemonic]
        operands = {"vd": group, "vs2": group, "vs1": 4, "rs1": 11, "imm": generator.randrange(32)}
        vm = 0 if index % 4 == 1 else 1
        values = [operands[name] for name in entry.syntax]
        program.add(asm.text(mnemonic, *values, vm=vm))
        assert model.step(asm.encode(mnemonic, *values, vm=vm), opa=shift) == (False, 0, 0, True), mnemonic
    outcome = qemu.run(program)

    mismatches = model.compare_vregs(outcome.registers)
    assert not mismatches, f"vector registers differ (reg, byte, model, qemu): {mismatches[:8]}"
    assert outcome.vxsat == model.vxsat


def _vrq_in_place_inputs(lmul, fault):
    values = [(i * 7 - 500) & 0xFFFFFFFF for i in range(32 * lmul)]
    values[fault] = 0x7FFFFFFF
    return values


@pytest.mark.parametrize("lmul,fault", [(2, 13), (4, 21), (8, 45)])
def test_vrq_in_place_trap_and_resume(lmul, fault):
    model = fresh_model(seed_of(f"vrq-in-place-{lmul}"))
    vl = 32 * lmul
    configure(model, 32, f"m{lmul}", vl=vl, ta=False, ma=False)
    values = _vrq_in_place_inputs(lmul, fault)
    for offset in range(lmul):
        model.set_vreg(8 + offset, _pack32(values[32 * offset : 32 * offset + 32], VLENB))
        model.set_vreg(16 + offset, _pack32([0x40000000] * 32, VLENB))
        model.set_vreg(16 + lmul + offset, _pack32([4] * 32, VLENB))
    reference = [requantize(value, 0x40000000, 4, 3, 0) for value in values]
    assert [i for i, (_, saturated) in enumerate(reference) if saturated] == [fault]
    original = b"".join(model.vreg_bytes(reg) for reg in range(8, 8 + lmul))

    # the trap leaves the outputs below the fault and the untouched accumulators above it
    csr_write(model, isa.CSR_SCPTRAP, isa.SCPTRAP_RQSAT)
    word = asm.vrq(8, 8, 16, 13)
    assert model.step(word, opa=3) == (True, isa.CAUSE_RQSAT, 0, True)
    assert model.vstart == fault
    assert model.vxsat == 0
    after = b"".join(model.vreg_bytes(reg) for reg in range(8, 8 + lmul))
    assert after[:fault] == bytes(value for value, _ in reference[:fault])
    assert after[fault:] == original[fault:]

    # every accumulator the resume reads lies at or above byte 4 x vstart, so it is still intact
    csr_write(model, isa.CSR_SCPTRAP, 0)
    assert model.step(word, opa=3) == (False, 0, 0, True)
    assert model.vstart == 0
    assert model.vxsat == 1
    result = b"".join(model.vreg_bytes(reg) for reg in range(8, 8 + lmul))
    assert result[:vl] == bytes(value for value, _ in reference)
    assert result[vl:] == original[vl:]


@pytest.mark.parametrize("lmul", [1, 2, 4, 8])
def test_vrq_in_place_matches_unfused_sequence_on_qemu(lmul):
    generator = random.Random(seed_of(f"vrq-in-place-qemu-{lmul}"))
    vl = 32 * lmul - generator.randrange(4)
    vxrm = generator.randrange(4)
    values, multipliers, shifts = _vrq_inputs(generator, 32 * lmul)
    registers = bytearray(generator.getrandbits(8) for _ in range(32 * VLENB))
    registers[8 * VLENB : (8 + lmul) * VLENB] = _pack32(values, lmul * VLENB)
    registers[16 * VLENB : (16 + lmul) * VLENB] = _pack32(multipliers, lmul * VLENB)
    registers[(16 + lmul) * VLENB : (16 + 2 * lmul) * VLENB] = _pack32(shifts, lmul * VLENB)
    zero_point = generator.choice([0, 3, -128, 0x7FFFFF00]) & 0xFFFFFFFF

    program = qemu.Program(bytes(registers), bytes(qemu.MEMORY_SIZE), {13: zero_point, 14: vl}, vxrm=vxrm)
    wide = f"m{lmul}"
    half = {1: "mf2", 2: "m1", 4: "m2", 8: "m4"}[lmul]
    quarter = {1: "mf4", 2: "mf2", 4: "m1", 8: "m2"}[lmul]
    for line in (
        f"vsetvli x5, x14, e32, {wide}, ta, ma",
        "vsmul.vv v8, v8, v16",
        f"vssra.vv v8, v8, v{16 + lmul}",
        "vsadd.vx v8, v8, x13",
        f"vsetvli x5, x14, e16, {half}, ta, ma",
        "vnclip.wi v8, v8, 0",
        f"vsetvli x5, x14, e8, {quarter}, ta, ma",
        "vnclip.wi v8, v8, 0",
    ):
        program.add(line)
    outcome = qemu.run(program)

    model = loaded_model(registers, vxrm)
    assert configure(model, 32, wide, vl=vl) == vl
    assert model.step(asm.vrq(8, 8, 16, 13), opa=zero_point) == (False, 0, 0, True)
    for reg in range(8, 8 + max(1, lmul // 4)):
        assert model.vreg_bytes(reg) == outcome.registers[reg], f"v{reg} differs from the unfused sequence"
    assert model.vxsat == outcome.vxsat == 1


def test_vill_blocks_vtype_dependent_instructions():
    model = fresh_model()
    assert model.vill and model.vl == 0
    assert _illegal(model, asm.vadd_vv(1, 2, 3))
    assert _illegal(model, asm.vmv_x_s(5, 2))
    assert _illegal(model, asm.vle8_v(1, 10), opa=0x1000)
    assert not model.step(asm.vmv2r_v(2, 4)).trap
    assert model.vreg_bytes(2) == model.vreg_bytes(4)
    assert not model.step(asm.vl1re32_v(6, 10), opa=0x1000).trap
    assert not model.step(asm.vs1r_v(6, 10), opa=0x2000).trap
    assert model.memory.read(0x2000, VLENB) == model.vreg_bytes(6)


def test_reduction_with_vstart_is_illegal():
    model = fresh_model()
    configure(model, 8, "m1", vl=16)
    csr_write(model, isa.CSR_VSTART, 3)
    for word in (asm.vredsum_vs(1, 2, 3), asm.vcpop_m(5, 2), asm.vfirst_m(5, 2), asm.viota_m(1, 2), asm.vcompress_vm(1, 2, 3)):
        assert _illegal(model, word)
        assert model.vstart == 3, "an illegal instruction must leave vstart alone"
    assert not model.step(asm.vadd_vv(1, 2, 3)).trap
    assert model.vstart == 0


def test_illegal_instruction_changes_nothing():
    model = fresh_model()
    configure(model, 16, "m2", vl=20)
    csr_write(model, isa.CSR_VSTART, 7)
    registers = [model.vreg_bytes(reg) for reg in range(32)]
    assert _illegal(model, asm.vadd_vv(1, 2, 4))
    assert model.vstart == 7 and model.vl == 20
    assert [model.vreg_bytes(reg) for reg in range(32)] == registers


# configuration

@pytest.mark.parametrize(
    "sew,lmul,legal",
    [(8, "mf4", True), (8, "mf8", False), (16, "mf4", False), (16, "mf2", True), (32, "mf2", False), (32, "m8", True), (64, "m1", False)],
)
def test_vsetvli_vill(sew, lmul, legal):
    model = fresh_model()
    response = model.step(asm.vsetvli(5, 0, asm.vtype(sew, lmul)))
    assert not response.trap
    if legal:
        vlmax = 1024 * {"mf4": 2, "mf2": 4, "m1": 8, "m8": 64}[lmul] // 8 // sew
        assert response.data == vlmax == model.vl
        assert not model.vill
    else:
        assert response.data == 0 and model.vl == 0 and model.vtype == 0x80000000


def test_vset_avl_rules():
    model = fresh_model()
    e8m1 = asm.vtype(8, "m1")
    assert model.step(asm.vsetvli(5, 10, e8m1), opa=77).data == 77
    assert model.step(asm.vsetvli(5, 10, e8m1), opa=1000).data == 128
    assert model.step(asm.vsetvli(0, 0, asm.vtype(16, "m1"))).data == 64, "x0/x0 keeps vl up to VLMAX"
    assert model.step(asm.vsetvli(5, 0, asm.vtype(8, "m2"))).data == 256
    assert model.step(asm.vsetivli(5, 31, asm.vtype(32, "m4"))).data == 31
    assert model.step(asm.vsetvl(5, 10, 11), opa=9, opb=asm.vtype(16, "mf2")).data == 9
    assert model.step(asm.vsetvl(5, 10, 11), opa=9, opb=1 << 8).data == 0
    assert model.vill
    assert model.step(asm.vsetvli(5, 10, e8m1 | (1 << 8)), opa=9).data == 0
    csr_write(model, isa.CSR_VSTART, 5)
    model.step(asm.vsetvli(5, 10, e8m1), opa=4)
    assert model.vstart == 0


# csrs

def test_csr_reset_values_and_fields():
    model = VectorModel()
    reads = {
        number: model.step(asm.csr("csrrs", 5, number, 0)).data
        for number in (isa.CSR_VSTART, isa.CSR_VXSAT, isa.CSR_VXRM, isa.CSR_VCSR, isa.CSR_VL, isa.CSR_VTYPE, isa.CSR_VLENB)
    }
    assert reads == {0x008: 0, 0x009: 0, 0x00A: 0, 0x00F: 0, 0xC20: 0, 0xC21: 0x80000000, 0xC22: 128}
    for number in [isa.CSR_SCPTRAP, isa.CSR_SCPBUSERR, isa.CSR_SCPBUSADDR] + [isa.CSR_SCPRBASE + i for i in range(24)]:
        assert model.step(asm.csr("csrrs", 5, number, 0)).data == 0

    assert csr_write(model, isa.CSR_VCSR, 0xFF).data == 0
    assert (model.vxrm, model.vxsat) == (3, 1)
    assert model.step(asm.csr("csrrci", 5, isa.CSR_VCSR, 1)).data == 7
    assert model.csr_value(isa.CSR_VXSAT) == 0
    csr_write(model, isa.CSR_VSTART, 0xFFFF)
    assert model.vstart == 1023
    csr_write(model, isa.CSR_SCPTRAP, 0xFF)
    assert model.scptrap == 3
    csr_write(model, isa.CSR_SCPRBASE + 3, 0x12345678)
    csr_write(model, isa.CSR_SCPRLIMIT + 3, 0x1234567F)
    csr_write(model, isa.CSR_SCPRPERM + 3, 0xFF)
    assert model.csr_value(isa.CSR_SCPRBASE + 3) == 0x12345660
    assert model.csr_value(isa.CSR_SCPRLIMIT + 3) == 0x12345660
    assert model.csr_value(isa.CSR_SCPRPERM + 3) == 3


def test_csr_access_leaves_vstart():
    model = fresh_model()
    configure(model, 8, "m1", vl=16)
    csr_write(model, isa.CSR_VSTART, 9)
    assert model.step(asm.csr("csrrs", 5, isa.CSR_VL, 0)).data == 16
    assert model.step(asm.csr("csrrs", 5, isa.CSR_VSTART, 0)).data == 9
    assert model.vstart == 9


def test_bus_error_status_is_sticky_and_write_one_clears():
    model = VectorModel()
    model.bus_error(False, 2, 0x4020)
    model.bus_error(True, 3, 0x8000)
    assert model.csr_value(isa.CSR_SCPBUSERR) == 0b1001
    assert model.csr_value(isa.CSR_SCPBUSADDR) == 0x4020
    # csrrci with bit 0 clear computes W = old & ~2, whose bit 0 is set
    assert model.step(asm.csr("csrrci", 5, isa.CSR_SCPBUSERR, 2)).data == 0b1001
    assert model.csr_value(isa.CSR_SCPBUSERR) == 0
    assert model.csr_value(isa.CSR_SCPBUSADDR) == 0x4020

    model.bus_error(False, 2, 0x4040)
    assert model.step(asm.csr("csrrci", 5, isa.CSR_SCPBUSERR, 1)).data == 0b1001
    assert model.csr_value(isa.CSR_SCPBUSERR) == 0b1001
    assert model.step(asm.csr("csrrwi", 5, isa.CSR_SCPBUSERR, 0)).data == 0b1001
    assert model.csr_value(isa.CSR_SCPBUSERR) == 0b1001
    model.step(asm.csr("csrrwi", 0, isa.CSR_SCPBUSERR, 1))
    assert model.csr_value(isa.CSR_SCPBUSERR) == 0
    model.bus_error(True, 3, 0x8000)
    assert model.csr_value(isa.CSR_SCPBUSERR) == 0b1111
    assert model.csr_value(isa.CSR_SCPBUSADDR) == 0x8000


# element policy, vl and vstart

def test_vl_zero_and_vstart_past_vl_write_nothing():
    model = fresh_model()
    configure(model, 8, "m1", vl=0, ta=True)
    registers = [model.vreg_bytes(reg) for reg in range(32)]
    for word in (asm.vadd_vv(1, 2, 3), asm.vmseq_vv(1, 2, 3), asm.vredsum_vs(1, 2, 3), asm.vmv_s_x(1, 10)):
        assert not model.step(word).trap
    assert [model.vreg_bytes(reg) for reg in range(32)] == registers
    assert model.step(asm.vmv_x_s(5, 2)).data == (registers[2][0] ^ 0x80) - 0x80
    assert model.step(asm.vcpop_m(5, 2)).data == 0
    assert model.step(asm.vfirst_m(5, 2)).data == 0xFFFFFFFF

    configure(model, 8, "m1", vl=10, ta=True)
    csr_write(model, isa.CSR_VSTART, 10)
    assert not model.step(asm.vadd_vv(1, 2, 3)).trap
    assert model.vreg_bytes(1) == registers[1]
    assert model.vstart == 0


def test_resume_from_vstart_inside_element_group():
    model = fresh_model()
    configure(model, 16, "m2", vl=100, ta=False, ma=False)
    old = model.vreg_bytes(4) + model.vreg_bytes(5)
    csr_write(model, isa.CSR_VSTART, 21)
    assert not model.step(asm.vadd_vi(4, 8, 1)).trap
    new = model.vreg_bytes(4) + model.vreg_bytes(5)
    source = model.vreg_bytes(8) + model.vreg_bytes(9)
    assert new[:42] == old[:42]
    for i in range(21, 100):
        assert int.from_bytes(new[2 * i : 2 * i + 2], "little") == (int.from_bytes(source[2 * i : 2 * i + 2], "little") + 1) & 0xFFFF
    assert new[200:] == old[200:]


def test_tail_and_mask_agnostic_write_ones():
    model = fresh_model()
    configure(model, 32, "m1", vl=5, ta=True, ma=True)
    model.set_vreg(0, bytes([0b10101]) + bytes(VLENB - 1))
    assert not model.step(asm.vadd_vi(1, 2, 0, vm=0)).trap
    values = elements(model, 1, 32, 32)
    source = elements(model, 2, 32, 32)
    assert list(values[:5]) == [source[0], 0xFFFFFFFF, source[2], 0xFFFFFFFF, source[4]]
    assert all(values[5:] == 0xFFFFFFFF)
    configure(model, 8, "m1", vl=5)
    assert not model.step(asm.vmseq_vv(3, 2, 2)).trap
    assert model.vreg_bytes(3) == bytes([0xFF]) * VLENB


def test_fractional_lmul_tail_runs_to_end_of_register():
    model = fresh_model()
    configure(model, 8, "mf4", vl=7, ta=True)
    assert not model.step(asm.vmv_v_i(1, 3)).trap
    assert model.vreg_bytes(1) == bytes([3] * 7) + bytes([0xFF]) * (VLENB - 7)


# memory

def test_all_regions_disabled_after_reset():
    model = VectorModel()
    configure(model, 8, "m1", vl=4)
    assert model.step(asm.vle8_v(1, 10), opa=0x100) == (True, isa.CAUSE_LOAD_ACCESS, 0x100, True)
    assert model.step(asm.vse8_v(1, 10), opa=0x100) == (True, isa.CAUSE_STORE_ACCESS, 0x100, True)


def _memory_model():
    model = fresh_model(seed_of("memory"))
    model.step(asm.csr("csrrwi", 0, isa.CSR_SCPRPERM, 0))
    set_region(model, 1, 0x1000, 0x10E0, 3)
    set_region(model, 2, 0x3000, 0x30E0, 1)
    model.memory.write(0x1000, bytes(range(256)))
    model.memory.write(0x1100, bytes([0xEE]) * 256)
    return model


def test_load_fault_is_precise_and_resumes():
    model = _memory_model()
    configure(model, 32, "m4", vl=128, ta=True)
    old = b"".join(model.vreg_bytes(r) for r in range(8, 12))
    word = asm.vle32_v(8, 10)
    assert model.step(word, opa=0x1000) == (True, isa.CAUSE_LOAD_ACCESS, 0x1100, True)
    assert model.vstart == 64 and model.vl == 128
    new = b"".join(model.vreg_bytes(r) for r in range(8, 12))
    assert new[:256] == bytes(range(256))
    assert new[256:] == old[256:], "elements from the fault on, tail included, keep old values"

    # memory below vstart changes, so a resume that reloaded it would show
    model.memory.write(0x1000, bytes(256))
    set_region(model, 3, 0x1100, 0x11E0, 1)
    assert not model.step(word, opa=0x1000).trap
    new = b"".join(model.vreg_bytes(r) for r in range(8, 12))
    assert new[:256] == bytes(range(256))
    assert new[256:512] == bytes([0xEE]) * 256
    assert model.vstart == 0


def test_store_fault_writes_elements_below():
    model = _memory_model()
    configure(model, 16, "m2", vl=100)
    data = model.vreg_bytes(4) + model.vreg_bytes(5)
    response = model.step(asm.vse16_v(4, 10), opa=0x10C0)
    assert response == (True, isa.CAUSE_STORE_ACCESS, 0x1100, True)
    assert model.vstart == 32
    assert model.memory.read(0x10C0, 64) == data[:64]
    assert model.memory.read(0x1100, 8) == bytes([0xEE]) * 8


def test_read_only_region_and_misalignment_first():
    model = _memory_model()
    configure(model, 32, "m1", vl=4)
    assert not model.step(asm.vle32_v(1, 10), opa=0x3000).trap
    assert model.step(asm.vse32_v(1, 10), opa=0x3000) == (True, isa.CAUSE_STORE_ACCESS, 0x3000, True)
    assert model.step(asm.vle32_v(1, 10), opa=0x5002) == (True, isa.CAUSE_LOAD_MISALIGNED, 0x5002, True)
    assert model.step(asm.vse32_v(1, 10), opa=0x3002) == (True, isa.CAUSE_STORE_MISALIGNED, 0x3002, True)
    configure(model, 16, "m1", vl=4)
    assert model.step(asm.vlse16_v(1, 10, 11), opa=0x1000, opb=3) == (True, isa.CAUSE_LOAD_MISALIGNED, 0x1003, True)
    assert model.vstart == 1


def test_masked_off_elements_never_fault():
    model = _memory_model()
    assert configure(model, 8, "m4", vl=300, ma=False) == 300
    model.set_vreg(0, bytes([0xFF] * 32) + bytes(VLENB - 32))
    assert not model.step(asm.vle8_v(4, 10, vm=0), opa=0x1000).trap
    model.set_vreg(0, bytes([0xFF] * 32) + bytes([0b100]) + bytes(VLENB - 33))
    assert model.step(asm.vle8_v(4, 10, vm=0), opa=0x1000) == (True, isa.CAUSE_LOAD_ACCESS, 0x1102, True)
    assert model.vstart == 258


def test_fault_only_first_trims_vl():
    model = _memory_model()
    configure(model, 8, "m2", vl=200, ta=True)
    response = model.step(asm.vle8ff_v(2, 10), opa=0x10F0)
    assert response == (False, 0, 0, True)
    assert model.vl == 16 and model.vstart == 0
    assert model.vreg_bytes(2)[:16] == bytes(range(0xF0, 0x100))
    assert model.vreg_bytes(2)[16:] + model.vreg_bytes(3) == bytes([0xFF]) * (2 * VLENB - 16)
    assert model.step(asm.vle8ff_v(2, 10), opa=0x2000) == (True, isa.CAUSE_LOAD_ACCESS, 0x2000, True)
    configure(model, 32, "m1", vl=20)
    assert model.step(asm.vle32ff_v(2, 10), opa=0x10FC) == (False, 0, 0, True)
    assert model.vl == 1


def test_segment_fault_leaves_whole_segments():
    model = _memory_model()
    configure(model, 8, "m1", vl=100, ta=False)
    old = [model.vreg_bytes(r) for r in (4, 5, 6)]
    # segment 85 spans 0x10FF..0x1101, so its second field faults
    response = model.step(asm.vlseg3e8_v(4, 10), opa=0x1000)
    assert response == (True, isa.CAUSE_LOAD_ACCESS, 0x1100, True)
    assert model.vstart == 85
    for field in range(3):
        register = model.vreg_bytes(4 + field)
        assert register[:85] == bytes(range(field, 255, 3))[:85]
        assert register[85:] == old[field][85:]


def test_mask_load_and_whole_register_counts():
    model = _memory_model()
    configure(model, 32, "m1", vl=20)
    assert not model.step(asm.vlm_v(1, 10), opa=0x1000).trap
    assert model.vreg_bytes(1) == bytes([0, 1, 2]) + bytes([0xFF]) * (VLENB - 3)
    assert model.step(asm.vl4re16_v(4, 10), opa=0x1000) == (True, isa.CAUSE_LOAD_ACCESS, 0x1100, True)
    assert model.vstart == 128
    assert model.vreg_bytes(4) + model.vreg_bytes(5) == bytes(range(256))


@pytest.mark.parametrize("store", [False, True])
def test_address_outside_32_bits_faults(store):
    access = isa.CAUSE_STORE_ACCESS if store else isa.CAUSE_LOAD_ACCESS
    misaligned = isa.CAUSE_STORE_MISALIGNED if store else isa.CAUSE_LOAD_MISALIGNED
    load_or_store = (lambda name: name.replace("vl", "vs", 1)) if store else (lambda name: name)

    def run(mnemonic, opa, opb=0, second=11, vm=1):
        model.vstart = 0
        word = asm.mem(load_or_store(mnemonic), 8, 10, second, vm=vm)
        return model.step(word, opa=opa, opb=opb)

    model = fresh_model(seed_of("wrap"))
    configure(model, 32, "m1", vl=8)

    # unit-stride end crossing 2^32, with every byte permitted by the region
    assert run("vle32.v", 0xFFFFFFF0, second=None) == (True, access, 0, True)
    assert model.vstart == 4

    # strided up past 2^32 and down below 0
    assert run("vlse32.v", 0xFFFFFF00, 0x40) == (True, access, 0, True)
    assert model.vstart == 4
    assert run("vlse32.v", 0x10, -8 & 0xFFFFFFFF) == (True, access, 0xFFFFFFF8, True)
    assert model.vstart == 3

    # misalignment is found first, on the address modulo 2^32
    configure(model, 16, "m1", vl=8)
    assert run("vlse16.v", 0x4, -5 & 0xFFFFFFFF) == (True, misaligned, 0xFFFFFFFF, True)
    assert model.vstart == 1
    assert run("vlse16.v", 0xFFFFFFFE, 0x3) == (True, misaligned, 0x1, True)
    assert model.vstart == 1

    # indexed with an index that carries the element past 2^32
    configure(model, 32, "m1", vl=8)
    model.set_vreg(11, b"".join(value.to_bytes(4, "little") for value in [0, 4, 8, 0xFFFFFF00, 16, 20, 24, 28]))
    assert run("vluxei32.v", 0x200, second=11) == (True, access, 0x100, True)
    assert model.vstart == 3

    # segment whose last field crosses 2^32 faults whole
    configure(model, 8, "m1", vl=4)
    assert run("vlseg3e8.v", 0xFFFFFFFB, second=None) == (True, access, 0, True)
    assert model.vstart == 1

    # an inactive element outside the range never faults
    configure(model, 32, "m1", vl=8, ma=False)
    model.set_vreg(0, bytes([0b11101111]) + bytes(VLENB - 1))
    response = run("vlse32.v", 0xFFFFFF00, 0x40, vm=0)
    assert response == (True, access, 0x40, True) and model.vstart == 5
    model.set_vreg(0, bytes([0b00001111]) + bytes(VLENB - 1))
    assert not run("vlse32.v", 0xFFFFFF00, 0x40, vm=0).trap


def test_fault_only_first_trims_at_top_of_address_space():
    model = fresh_model(seed_of("wrap-ff"))
    configure(model, 32, "m1", vl=8)
    assert model.step(asm.vle32ff_v(8, 10), opa=0xFFFFFFF4) == (False, 0, 0, True)
    assert model.vl == 3 and model.vstart == 0
    assert model.step(asm.vle32ff_v(8, 10), opa=0xFFFFFFFE) == (True, isa.CAUSE_LOAD_MISALIGNED, 0xFFFFFFFE, True)
    configure(model, 8, "m1", vl=8)
    assert model.step(asm.vle32ff_v(8, 10), opa=0xFFFFFFFC) == (False, 0, 0, True)
    assert model.vl == 1


def test_mask_and_whole_register_stop_at_top_of_address_space():
    model = fresh_model(seed_of("wrap-whole"))
    configure(model, 8, "m1", vl=64)
    assert model.step(asm.vsm_v(1, 10), opa=0xFFFFFFFA) == (True, isa.CAUSE_STORE_ACCESS, 0, True)
    assert model.vstart == 6
    model.vstart = 0
    assert model.step(asm.vl1re32_v(4, 10), opa=0xFFFFFFC0) == (True, isa.CAUSE_LOAD_ACCESS, 0, True)
    assert model.vstart == 16


# unknown register contents

def test_unknown_bytes_propagate_and_are_skipped():
    model = VectorModel()
    set_region(model, 0, *REGION_ALL)
    configure(model, 8, "m1", vl=16, ta=False, ma=False)
    assert not any(model.vreg_known(1))
    assert not model.step(asm.vadd_vv(1, 2, 3)).trap
    assert not any(model.vreg_known(1))
    assert not model.step(asm.vmv_v_i(2, 1)).trap
    assert model.vreg_known(2)[:16] == [True] * 16 and not any(model.vreg_known(2)[16:])
    assert model.step(asm.vmv_x_s(5, 3)).known is False
    assert model.step(asm.vmv_x_s(5, 2)) == (False, 0, 1, True)
    actual = [bytes(VLENB)] * 32
    mismatches = model.compare_vregs(actual)
    assert {reg for reg, *_ in mismatches} == {2}
    assert len(mismatches) == 16


def test_few_hundred_instructions_run_quickly():
    generator = randgen.StreamGenerator(seed_of("speed"), [(32, "m1", True, False), (16, "m2", False, True)])
    start = time.process_time()
    generator.generate(300, memory_share=0.1)
    assert time.process_time() - start < 1.0


@pytest.mark.parametrize("sew", [8, 16, 32])
def test_divide_corner_cases(sew):
    model = fresh_model()
    configure(model, sew, "m1", vl=2)
    most_negative = 1 << (sew - 1)
    all_ones = (1 << sew) - 1
    model.step(asm.vmv_v_x(1, 10), opa=most_negative)
    model.step(asm.vmv_v_x(2, 10), opa=all_ones)
    model.step(asm.vmv_v_i(3, 0))
    model.step(asm.vmv_v_i(4, 7))
    # (dividend, divisor) -> divu, div, remu, rem, from the table of section 11.11
    cases = {
        (4, 3): (all_ones, all_ones, 7, 7),
        (1, 2): (0, most_negative, most_negative, 0),
    }
    for (dividend, divisor), expected in cases.items():
        results = []
        for builder in (asm.vdivu_vv, asm.vdiv_vv, asm.vremu_vv, asm.vrem_vv):
            assert not model.step(builder(5, dividend, divisor)).trap
            results.append(int(elements(model, 5, sew, 1)[0]))
        assert tuple(results) == expected
