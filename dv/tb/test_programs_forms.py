import sys
from pathlib import Path

import pytest

TB = Path(__file__).resolve().parent
for path in (TB.parent / "model", TB):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import cover_streams  # noqa: E402
import env  # noqa: E402
import program  # noqa: E402
import streams  # noqa: E402
import top_tests_mem  # noqa: E402
from core import ReferenceRun  # noqa: E402
from program import SparseMemory  # noqa: E402


class RecordingMemory(SparseMemory):
    """Keeps the address and size of every access of four bytes or fewer, which are element accesses."""

    def __init__(self):
        super().__init__()
        self.accesses = []

    def read(self, addr, n):
        if n <= 4:
            self.accesses.append((addr, n))
        return super().read(addr, n)

    def write(self, addr, data):
        if len(data) <= 4:
            self.accesses.append((addr, len(data)))
        super().write(addr, data)


def full_reference(elf, regions=env.WHOLE_MEMORY):
    """The reference model run of a program, with the regions set before it starts."""
    from scpmodel import VectorModel

    memory = SparseMemory()
    elf.load(memory)
    run = ReferenceRun(elf, VectorModel(memory=memory), memory, env.region_preamble(regions))
    return run.run(), run


def matches_qemu(elf, traps_allowed=False):
    iss, run = full_reference(elf)
    code, output = program.run_qemu(elf)
    assert iss.exit_code == 0 and code == 0
    assert bytes(iss.stdout) == output, env.first_difference(output, bytes(iss.stdout))
    if not traps_allowed:
        trapped = [(hex(pc), hex(insn), str(response)) for pc, insn, response in run.responses if response.trap]
        assert not trapped, f"the program is meant to be trap-free: {trapped[:4]}"
    return run


@pytest.mark.parametrize("kind", sorted(cover_streams.LSU_FORM_SEEDS))
def test_lsu_forms_match_qemu(kind):
    path, _ = cover_streams.lsu_forms_stream(kind, cover_streams.LSU_FORM_SEEDS[kind])
    matches_qemu(program.build(str(path)))


@pytest.mark.parametrize("sew", [8, 16, 32])
def test_perm_and_mask_cover_match_qemu(sew):
    for group, seeds in (("perm", cover_streams.PERM_COVER_SEEDS), ("mask", cover_streams.MASK_COVER_SEEDS)):
        path, _ = cover_streams.perm_cover_stream(sew, seeds[sew], group)
        matches_qemu(program.build(str(path)))


def traps_of(elf, regions=env.WHOLE_MEMORY):
    iss, _ = full_reference(elf, regions)
    return [(pc, cause, tval) for pc, cause, tval in iss.traps]


@pytest.mark.parametrize(
    "seed", streams.PERM_STREAM_SEEDS + streams.MASK_STREAM_SEEDS + streams.FORMS_STREAM_SEEDS + streams.FORMS_FULL_STREAM_SEEDS
)
def test_perm_and_forms_streams_match_qemu(seed):
    if seed in streams.PERM_STREAM_SEEDS:
        maker = streams.perm_stream
    elif seed in streams.MASK_STREAM_SEEDS:
        maker = streams.mask_stream
    elif seed in streams.FORMS_FULL_STREAM_SEEDS:
        maker = streams.memory_forms_full_stream
    else:
        maker = streams.memory_forms_stream
    matches_qemu(program.build(str(maker(seed))))


def test_rate_programs_match_qemu():
    for group in ("perm", "mask"):
        path, _ = cover_streams.perm_rate_stream(group)
        matches_qemu(program.build(str(path)))
    matches_qemu(program.build(str(cover_streams.strided_load_stream())))
    matches_qemu(program.build(str(cover_streams.split_load_stream())))
    for defines in ((), ("INDEXED",)):
        matches_qemu(program.build("lsu_element_rate", defines))


def test_perm_programs_trap_as_specified():
    for defines in ((), ("VSTART_RULE",), ("MASK_RULES",)):
        elf = program.build("perm_legality", defines)
        labels = [name for name in sorted(elf.symbols, key=elf.symbols.get) if name.startswith("illegal_")]
        assert [(pc, cause) for pc, cause, _ in traps_of(elf)] == [(elf.symbols[name], 2) for name in labels]
        assert 0 < len(labels) <= 16
    elf = program.build("perm_chain")
    guard, after = elf.symbols["guard"], elf.symbols["after_guard"]
    regions = [(0, 0, guard - 32, 3), (1, after, 0xFFFFFFE0, 3)]
    assert traps_of(elf, regions) == [(elf.symbols["trap_load"], 5, guard)]
    matches_qemu(program.build("perm_chain", ["MASK_ONLY"]))


@pytest.mark.parametrize("name", ["perm-chain-larch", "perm-chain-maple"])
def test_model_permutation_chains_match_qemu(name):
    import zlib

    from scpmodel import qemu, randgen

    vtypes = [(sew, lmul, ta, ma) for sew in (8, 16, 32) for lmul in randgen.LMULS_FOR_SEW[sew] for ta in (False, True) for ma in (False, True)]
    generator = randgen.StreamGenerator(zlib.crc32(name.encode()), vtypes)
    outcome = qemu.run(generator.generate(100, memory_share=0.2, permutation_share=0.4))
    model = generator.model
    assert not model.compare_vregs(outcome.registers)
    assert (outcome.vl, outcome.vtype, outcome.vstart) == (model.vl, model.vtype, model.vstart)
    assert outcome.results == [value & 0xFFFFFFFF for value in generator.expected_results]
    assert model.memory.read(qemu.MEMORY, qemu.MEMORY_SIZE) == outcome.memory
    permutations = set(randgen.permutation_and_mask())
    assert sum(count for label, count in generator.accepted.items() if label in permutations) >= 15


def test_lsu_programs_trap_as_specified():
    elf = program.build("lsu_legality")
    labels = [name for name in sorted(elf.symbols, key=elf.symbols.get) if name.startswith("illegal_")]
    assert [(pc, cause) for pc, cause, _ in traps_of(elf)] == [(elf.symbols[name], 2) for name in labels]
    elf = program.build("lsu_fault_forms")
    guard, after = elf.symbols["guard"], elf.symbols["after_guard"]
    regions = [(0, elf.symbols["_start"] & ~0xFFF, guard - 32, 3), (1, after, 0xFFFFFFE0, 3)]
    assert [cause for _, cause, _ in traps_of(elf, regions)] == [5, 5, 7, 5, 7, 4, 7, 5, 5, 7, 7, 5, 4, 4, 6, 5]
    elf = program.build("lsu_reset_strided")
    assert traps_of(elf, []) == [(elf.symbols["first_load"], 5, elf.symbols["guard"])]
    for defines, offset in ((("INDEXED",), 12), ((), 0)):
        elf = program.build("lsu_reset_forms", defines)
        assert traps_of(elf, []) == [(elf.symbols["first_access"], 5, elf.symbols["guard"] + offset)]


@pytest.mark.parametrize("store", [False, True], ids=["load", "store"])
@pytest.mark.parametrize("part", sorted(top_tests_mem.ADDRESS_RANGE_FAULTS))
def test_address_range_program_traps_as_specified(part, store):
    elf = program.build("lsu_address_range", top_tests_mem.address_range_defines(part, store))
    expected = top_tests_mem.address_range_traps(part, store)
    iss, run = full_reference(elf)
    assert iss.exit_code == 0
    assert [(pc, cause, tval) for pc, cause, tval in iss.traps] == [(elf.symbols[label], cause, tval) for label, cause, tval, _ in expected]
    # no element the model reads or writes lies where the testbench looks for wrapped transfers
    memory = RecordingMemory()
    elf.load(memory)
    memory.accesses.clear()
    from scpmodel import VectorModel

    ReferenceRun(elf, VectorModel(memory=memory), memory, env.region_preamble(env.WHOLE_MEMORY)).run()
    touched = [(address, size) for address, size in memory.accesses if top_tests_mem.in_wrap_window(address, address + size - 1)]
    assert not touched and memory.accesses

    log = elf.symbols["traplog"]
    vstarts = [int.from_bytes(iss.memory.read(log + 16 + 16 * index, 4), "little") for index in range(len(expected))]
    assert vstarts == [vstart for *_, vstart in expected]
    if part and not store:
        words = [int.from_bytes(iss.memory.read(elf.symbols["buffer"] + 4 * index, 4), "little") for index in range(3)]
        assert words == top_tests_mem.ADDRESS_RANGE_FF_VL
