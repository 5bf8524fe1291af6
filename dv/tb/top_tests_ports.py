import cocotb
from cocotb.triggers import RisingEdge

import port_programs
import program
from axi_memory import PROFILES, RESP_DECERR, RESP_SLVERR, MemoryProfile
from bus_status import use_status_model
from core import CheckFailure
from env import VXSAT_CSRS
from top_tests import RW, expect_traps, guarded, read_words, start

RESPONSE_BOUND = 12
OPCODE_LOAD = 0x07
OPCODE_STORE = 0x27
FAULT_READ_SEED = 0xFA170001
STATUS_ERR = 1
CAUSE_STORE_ACCESS = 7

# vfadd.vv v1, v2, v3, a floating-point form, so illegal
ILLEGAL_WORD = (1 << 25) | (2 << 20) | (3 << 15) | (1 << 12) | (1 << 7) | 0x57


def locate(history, elf, label):
    """Index and entry of the last accepted instruction at label."""
    address = elf.symbols[label]
    found = [index for index, entry in enumerate(history) if entry.pc == address]
    if not found:
        raise CheckFailure(f"no instruction at {label} was accepted")
    return found[-1], history[found[-1]]


# reader, the load that writes its source right ahead of it, and the EGs of that load it must read
# (None for every EG the load wrote)
SCALAR_READERS = [
    ("idle_store_unit", None, None),
    ("idle_store_strided", None, None),
    ("idle_store_segment", None, None),
    ("idle_move", None, None),
    ("idle_count", None, None),
    ("idle_first", None, None),
    ("idle_csr_read", None, None),
    ("idle_csr_write", None, None),
    ("idle_vxsat_read", None, None),
    ("idle_vcsr_write", None, None),
    ("idle_region_write", None, None),
    ("busy_store_unit", "busy_load_data", None),
    ("busy_store_strided", "busy_load_strided", None),
    ("busy_store_indexed", "busy_load_index", None),
    ("busy_store_segment", "busy_load_segment", None),
    ("busy_move", "busy_load_move", {0}),
    ("busy_count", "busy_load_mask", None),
    ("busy_first", "busy_load_mask", None),
    ("late_store_unit", None, None),
    ("late_store_strided", None, None),
    ("late_store_indexed", None, None),
    ("late_store_segment", None, None),
    ("late_move", None, None),
    ("late_count", None, None),
    ("late_first", None, None),
    ("late_csr_read", None, None),
    ("late_csr_write", None, None),
    ("late_region_write", None, None),
]

VXSAT_READERS = [("busy_vxsat_read", "busy_add", None), ("busy_vcsr_write", "busy_saturating_add", None)]


def scalar_response_bound(env, core, elf, readers, late_sources=True):
    """A store or scalar result counts from its last granted register-file read, a scalar result that
    takes its source off the write bus from that write, a store without a read from its acceptance, a
    vxsat or vcsr access from the later of its acceptance and the last register-file access of every
    older instruction, and any other CSR access from its acceptance."""
    require_read_probe(env)
    failures = []
    worst = None
    for label, producer, groups in readers:
        index, entry = locate(core.history, elf, label)
        previous = core.history[index - 1]
        source = entry.accepted
        if producer is not None:
            writes = [write[0] for write in locate(core.history, elf, producer)[1].writes if groups is None or write[1] in groups]
            if not writes:
                raise CheckFailure(f"{producer} wrote none of the EGs that {label} reads")
            source = max(source, max(writes))
            # the case is only reached when the source is written well after the reader is accepted
            if late_sources and source <= entry.accepted + RESPONSE_BOUND:
                raise CheckFailure(f"{label}: source written at cycle {source}, too soon after acceptance at {entry.accepted}")
        if label.startswith("late_") and previous.responded <= entry.accepted + RESPONSE_BOUND:
            raise CheckFailure(f"{label}: previous response taken at cycle {previous.responded}, too soon after acceptance at {entry.accepted}")

        decoded = entry.decoded
        last_read = max((read[0] for read in entry.reads), default=None)
        if decoded.is_csr and (decoded.insn >> 20) in VXSAT_CSRS:
            kind = "older access"
            accesses = [event[0] for older in core.history[:index] for event in older.writes + older.reads]
            reference = max([entry.accepted, *accesses])
        elif decoded.is_csr:
            kind, reference = "acceptance", entry.accepted
        elif decoded.opcode != OPCODE_STORE and producer is not None and (last_read is None or last_read < source):
            # a scalar result may take its source EG off the write bus, which counts as its read
            kind, reference = "source capture", source
        else:
            kind = "last read"
            if producer is not None and (last_read is None or last_read < source):
                failures.append(f"{label}: no register-file read at or after the write of its source at cycle {source}")
                continue
            if last_read is None and decoded.opcode != OPCODE_STORE:
                failures.append(f"{label}: no register-file read seen")
                continue
            reference = entry.accepted if last_read is None else last_read
        start = max(reference, previous.responded)
        delta = entry.rose - start
        worst = delta if worst is None else max(worst, delta)
        env.log.info(
            "%s: accepted %d, source %d, %s %d, previous taken %d, response rose %d, %+d cycles",
            label, entry.accepted, source, kind, reference, previous.responded, entry.rose, delta,
        )
        if delta > RESPONSE_BOUND:
            failures.append(f"{label} rose {delta} cycles after cycle {start}")
    env.measure("response_without_destination", worst)
    if failures:
        raise CheckFailure(f"response bound of {RESPONSE_BOUND}: " + "; ".join(failures))


@cocotb.test()
async def response_bound_scalar_results(dut):
    env = await start(dut, "response_bound_scalar_results", profile="lat40")
    elf = program.build("response_scalar")
    core = await env.run_program(elf)
    scalar_response_bound(env, core, elf, SCALAR_READERS)

    # again on a fast memory with the core holding back responses
    await env.reset()
    env.axi.apply_profile(PROFILES["fast"])
    env.resp_ready_pause = 0.3
    core = await env.run_program(elf)
    scalar_response_bound(env, core, elf, SCALAR_READERS, late_sources=False)


def require_read_probe(env):
    if not env.probe.reads_available:
        raise CheckFailure("the register-file read probe is missing, so no source read can be seen")


INDEX_HOLE = 4096
INDEX_HOLE_SIZE = 1024
FAULT_INDEX = 4096 + 64
WORDS_PER_EG = 8

# store, the load that writes its indices, the loads that write its data fields, its vl and the element
# whose index points into the hole (None for a store that does not fault)
INDEXED_STORES = {
    "idle": [
        ("idle_unordered", "index_one", ["data_one"], 32, None),
        ("idle_unordered_fault", "index_one_fault", ["data_one"], 32, 27),
        ("idle_ordered", "index_one", ["data_one"], 32, None),
        ("idle_ordered_fault", "index_one_fault", ["data_one"], 32, 27),
        ("idle_segment", "index_one", ["data_two", "data_three"], 32, None),
        ("idle_segment_fault", "index_one_fault", ["data_two", "data_three"], 32, 27),
        ("idle_group", "index_group", ["data_group"], 128, None),
        ("idle_group_fault", "index_group_fault", ["data_group"], 128, 121),
    ],
    "busy": [
        ("busy_unordered", "busy_index_unordered", ["data_one"], 32, None),
        ("busy_unordered_fault", "busy_index_unordered_fault", ["data_one"], 32, 27),
        ("busy_ordered", "busy_index_ordered", ["data_one"], 32, None),
        ("busy_ordered_fault", "busy_index_ordered_fault", ["data_one"], 32, 27),
        ("busy_segment", "busy_index_segment", ["data_two", "data_three"], 32, None),
        ("busy_segment_fault", "busy_index_segment_fault", ["data_two", "data_three"], 32, 27),
        ("busy_group", "busy_index_group", ["data_group"], 128, None),
        ("busy_group_fault", "busy_index_group_fault", ["data_group"], 128, 121),
    ],
}


def index_hole_regions(elf):
    """Every address but a hole 4 KB past the buffer, into which the faulting indices point."""
    hole = elf.symbols["buffer"] + INDEX_HOLE
    return [(0, 0, hole - 32, RW), (1, hole + INDEX_HOLE_SIZE, 0xFFFFFFE0, RW)]


def group_egs(core, elf, label):
    """(preg, EG) of each EG of the group that a load writes, in group order."""
    writes = sorted(locate(core.history, elf, label)[1].writes)
    egs = [(preg, eg) for _, eg, preg in writes]
    if not egs or any(eg != position % 4 for position, (_, eg) in enumerate(egs)):
        raise CheckFailure(f"{label} wrote {egs}, expected its EGs in increasing order")
    return egs


def indexed_store_bound(env, core, elf, stores, busy):
    """The reference event of a store is the read of its last source EG, seen on the LSU read ports.

    Every index EG up to the faulting element and every data EG below it must be read there, because a
    source taken any other way would leave the reference event unseen."""
    failures = []
    worst = None
    for label, index_load, data_loads, vl, fault in stores:
        position, entry = locate(core.history, elf, label)
        previous = core.history[position - 1]
        if entry.expected.trap != (fault is not None):
            raise CheckFailure(f"{label}: the model {'traps' if entry.expected.trap else 'does not trap'}, the indices say otherwise")

        index = group_egs(core, elf, index_load)
        fields = [group_egs(core, elf, load) for load in data_loads]
        last_index = (vl - 1 if fault is None else fault) // WORDS_PER_EG
        needed = set(index[: last_index + 1])
        stored = vl if fault is None else fault
        if stored:
            for field in fields:
                needed.update(field[: (stored - 1) // WORDS_PER_EG + 1])
        sources = set(index).union(*fields)

        reads = entry.reads
        seen = {(preg, eg) for _, _, preg, eg in reads}
        missing = sorted(needed - seen)
        if missing:
            failures.append(f"{label}: source EGs {missing} were never read on a register-file port")
            continue
        others = sorted(seen - sources)
        if others:
            env.log.info("%s: reads of (preg, EG) %s that are not its sources", label, others)
        last_read = max(cycle for cycle, _, preg, eg in reads if (preg, eg) in sources)
        indices_read = max(min(cycle for cycle, _, preg, eg in reads if (preg, eg) == source) for source in index[: last_index + 1])

        index_written = max(write[0] for write in locate(core.history, elf, index_load)[1].writes)
        if busy and index_written <= entry.accepted + RESPONSE_BOUND:
            raise CheckFailure(f"{label}: indices written at cycle {index_written}, too soon after acceptance at {entry.accepted}")
        start = max(last_read, previous.responded)
        delta = entry.rose - start
        worst = delta if worst is None else max(worst, delta)
        env.log.info(
            "%s: accepted %d, indices written %d, each needed index EG first read by %d, %d source reads "
            "from %d to %d, previous taken %d, response rose %d (%s), %+d cycles",
            label, entry.accepted, index_written, indices_read, len(reads), min(read[0] for read in reads), last_read,
            previous.responded, entry.rose, entry.seen, delta,
        )
        offending = []
        if fault is not None:
            offending = [cycle for cycle, _, preg, eg in reads if (preg, eg) == index[fault // WORDS_PER_EG] and cycle <= entry.rose]
        if offending:
            env.log.info("%s: response rose %d cycles after the last read of the index EG of element %d before it",
                         label, entry.rose - max(offending), fault)
        if delta > RESPONSE_BOUND:
            failures.append(f"{label} rose {delta} cycles after its last source read at cycle {last_read}")
    if worst is not None:
        env.measure("response_after_last_source_read", worst)
    if failures:
        raise CheckFailure(f"response bound of {RESPONSE_BOUND}: " + "; ".join(failures))


async def response_bound_indexed_store(dut, name, busy):
    env = await start(dut, name, profile="lat40")
    require_read_probe(env)
    elf = program.build("response_indexed", ["BEHIND_LOAD"] if busy else [])
    core = await env.run_program(elf, regions=index_hole_regions(elf))
    stores = INDEXED_STORES["busy" if busy else "idle"]
    tval = elf.symbols["buffer"] + FAULT_INDEX
    expect_traps(env, elf, [(label, CAUSE_STORE_ACCESS, tval, element) for label, _, _, _, element in stores if element is not None])
    indexed_store_bound(env, core, elf, stores, busy)


@cocotb.test()
async def response_bound_indexed_store_idle(dut):
    await response_bound_indexed_store(dut, "response_bound_indexed_store_idle", busy=False)


@cocotb.test()
async def response_bound_indexed_store_busy(dut):
    await response_bound_indexed_store(dut, "response_bound_indexed_store_busy", busy=True)


# masked stores whose inactive elements reach into the closed guard page
@cocotb.test()
async def store_inactive_outside(dut):
    env = await start(dut, "store_inactive_outside")
    elf = program.build("store_inactive_outside")
    core = await env.run_program(elf, regions=guarded(elf))
    if core.iss.traps:
        raise CheckFailure(f"no store may trap, the handler saw {core.iss.traps}")


@cocotb.test()
async def response_bound_vxsat_busy(dut):
    env = await start(dut, "response_bound_vxsat_busy")
    elf = program.build("response_vxsat")
    core = await env.run_program(elf, qemu=True)
    scalar_response_bound(env, core, elf, VXSAT_READERS)


def watch_reads(env):
    """Every AR handshake as (cycle, address, length, size)."""
    reads = []

    async def watch():
        dut = env.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rst_n.value) and int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                reads.append((env.cycle, int(dut.axi_araddr.value), int(dut.axi_arlen.value), int(dut.axi_arsize.value)))

    cocotb.start_soon(watch())
    return reads


def check_fault_reads(env, core, elf, cases, regions, reads):
    """Each load runs alone, so every AR between its acceptance and the next load's is its own."""
    arena = elf.symbols["arena"]
    failures = []
    faulted = 0
    for case in cases:
        index, entry = locate(core.history, elf, case.label)
        following = next((later.accepted for later in core.history[index + 1 :] if later.decoded.opcode == OPCODE_LOAD), None)
        bursts = [read for read in reads if entry.accepted < read[0] and (following is None or read[0] < following)]
        fault, beats = case.expect(arena, regions)
        count, width = case.elements()
        size = width // 8
        base = arena + case.offset

        # the region rule applied here and the model must agree on the outcome
        trap = fault is not None and (case.kind != "first" or fault == 0)
        expected = entry.expected
        if expected.trap != trap:
            raise CheckFailure(f"{case.label}: the model {'traps' if expected.trap else 'does not trap'}, the region rule says otherwise")
        if trap and (entry.notes.get("vstart") != fault or expected.data != (base + fault * size) & 0xFFFFFFFF):
            raise CheckFailure(f"{case.label}: the model traps at element {entry.notes.get('vstart')} tval {expected.data:#x}, "
                               f"the region rule at {fault}")
        if case.kind == "first":
            trimmed = locate(core.history, elf, f"vl_{case.number}")[1].expected.data
            if trimmed != (case.vl if fault is None or fault == 0 else fault):
                raise CheckFailure(f"{case.label}: the model trims vl to {trimmed}, the region rule faults at {fault}")

        faulted += fault is not None and fault > case.vstart
        wrong = []
        for cycle, address, length, beat_size in bursts:
            if beat_size != 5:
                wrong.append(f"AR of size {1 << beat_size} at {address:#x} in cycle {cycle}")
                continue
            for beat in range(length + 1):
                beat_address = (address & ~31) + 32 * beat
                if beat_address not in beats:
                    where = "at or past the first fault" if fault is not None and beat_address >= base + fault * size else "without a body element"
                    wrong.append(f"beat {beat_address:#x} {where} in cycle {cycle}")
        env.log.info(
            "%s: %s e%d from %s e%d %s vl %d vstart %d at arena %+#x, %s, fault %s, %d bursts",
            case.label, case.instruction(), case.eew, case.edge, case.sew, case.lmul, case.vl, case.vstart, case.offset,
            "masked" if case.mask is not None else "unmasked", fault, len(bursts),
        )
        if wrong:
            failures.append(f"{case.label} ({case.instruction()}, vl {case.vl}, vstart {case.vstart}, fault {fault}): {', '.join(wrong[:4])}")
    env.log.info("%d loads, %d fault past vstart", len(cases), faulted)
    if failures:
        raise CheckFailure("reads at or past the first fault or outside the body: " + "; ".join(failures[:6]))


async def fault_reads(dut, name, profile):
    env = await start(dut, name, profile=profile)
    reads = watch_reads(env)
    cases = port_programs.fault_read_cases(FAULT_READ_SEED)
    elf = program.build(str(port_programs.fault_read_program(name, cases)))
    regions = port_programs.fault_read_regions(elf.symbols["arena"])
    core = await env.run_program(elf, regions=regions)
    check_fault_reads(env, core, elf, cases, regions, reads)


@cocotb.test()
async def load_fault_reads_lat0(dut):
    await fault_reads(dut, "load_fault_reads_lat0", "fast")


@cocotb.test()
async def load_fault_reads_lat40(dut):
    await fault_reads(dut, "load_fault_reads_lat40", "lat40")


# episodes whose store must never reach AW or W, because an older instruction traps
STORE_NEVER = ["mask_fault", "index_fault", "dot_overflow", "illegal_late", "illegal", "store_fault", "load_fault", "strided_fault"]

# episodes whose store may go only after an older instruction is decided, which needs the EGs of the
# producer written first (None for every EG it wrote)
STORE_AFTER = {"mask_clear": {0}, "index_clear": None, "dot_clear": None}


def watch_write_channels(env):
    """AWVALID and WVALID levels, and AW and W handshakes, by cycle."""
    record = {"valid": [], "aw": [], "w": []}

    async def watch():
        dut = env.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            cycle = env.cycle
            if int(dut.axi_awvalid.value) or int(dut.axi_wvalid.value):
                record["valid"].append(cycle)
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                record["aw"].append((cycle, int(dut.axi_awaddr.value), int(dut.axi_awlen.value), int(dut.axi_awsize.value)))
            if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
                record["w"].append(cycle)

    cocotb.start_soon(watch())
    return record


def episode_window(core, elf, name):
    """From the acceptance of the episode's first instruction to that of the first one past its end."""
    start = locate(core.history, elf, name)[1].accepted
    end_address, handler = elf.symbols[f"{name}_end"], elf.symbols["handler"]
    following = [entry.accepted for entry in core.history if entry.pc is not None and end_address <= entry.pc < handler]
    if not following or following[0] <= start:
        raise CheckFailure(f"{name}: nothing accepted after the episode")
    return start, following[0]


def check_store_gate(env, core, elf, record):
    failures = []
    store_fault_first = elf.symbols["guard"] - 64
    for name in STORE_NEVER:
        start, end = episode_window(core, elf, name)
        store = elf.symbols[f"{name}_store"]
        discarded = [entry for entry in core.discarded if entry.pc == store]
        if not discarded or [entry for entry in core.history if entry.pc == store]:
            raise CheckFailure(f"{name}: the store was not accepted and discarded, so the case was not reached")
        accepted = discarded[-1].accepted
        if name == "store_fault":
            # the older store's own writes below its fault, and nothing else
            bursts = [aw for aw in record["aw"] if start < aw[0] < end]
            beats = [cycle for cycle in record["w"] if start < cycle < end]
            outside = [f"{address:#x}" for _, address, _, _ in bursts if not store_fault_first <= address < store_fault_first + 64]
            if outside or len(beats) != sum(length + 1 for _, _, length, _ in bursts):
                failures.append(f"{name}: AW at {outside or 'the faulting store'} with {len(beats)} W beats")
            seen = f"{len(bursts)} bursts of the faulting store"
        else:
            valid = [cycle for cycle in record["valid"] if start < cycle < end]
            if valid:
                failures.append(f"{name}: AWVALID or WVALID in cycles {valid[:4]} after the store was accepted in {accepted}")
            seen = "no AW or W"
        env.log.info("%s: store accepted %d and discarded, %s from %d to %d", name, accepted, seen, start, end)

    for name, groups in STORE_AFTER.items():
        start, end = episode_window(core, elf, name)
        producer = locate(core.history, elf, name)[1]
        writes = [write[0] for write in producer.writes if groups is None or write[1] in groups]
        decided = max(writes)
        store = locate(core.history, elf, f"{name}_store")[1]
        if store.accepted >= decided:
            raise CheckFailure(f"{name}: the store was accepted at cycle {store.accepted}, after the source of the older load at {decided}")
        valid = [cycle for cycle in record["valid"] if start < cycle < end]
        if not valid:
            failures.append(f"{name}: the store sent nothing")
            continue
        env.log.info("%s: store accepted %d, older instruction's source written %d, first AW or W valid %d",
                     name, store.accepted, decided, valid[0])
        if valid[0] <= decided:
            failures.append(f"{name}: AWVALID or WVALID in cycle {valid[0]}, before the older instruction could be decided after cycle {decided}")
    if failures:
        raise CheckFailure("store sent ahead of an older decision: " + "; ".join(failures))


@cocotb.test()
async def store_waits_for_older(dut):
    env = await start(dut, "store_waits_for_older", profile="lat40")
    record = watch_write_channels(env)
    elf = program.build("store_gate")
    core = await env.run_program(elf, regions=guarded(elf))
    guard = elf.symbols["guard"]
    expect_traps(env, elf, [
        ("mask_fault_trap", 5, guard + 16, 20),
        ("index_fault_trap", 5, guard + 64, 25),
        ("dot_overflow_trap", 25, 0, 20),
        ("illegal_late_trap", 2, ILLEGAL_WORD, 0),
        ("illegal_trap", 2, ILLEGAL_WORD, 0),
        ("store_fault_trap", 7, guard, 16),
        ("load_fault_trap", 5, guard, 16),
        ("strided_fault_trap", 5, guard, 8),
    ])
    check_store_gate(env, core, elf, record)


async def bus_error_clear_sweep(dut, name, write, latencies):
    """An erring beat whose handshake moves one cycle at a time across a clearing write of scpbuserr.

    The error must be in exactly one of the value the clear reads and the status after it, and an
    error captured in the cycle of the clear must survive it."""
    env = await start(dut, name, profile="fast")
    use_status_model(env)
    elf = program.build("bus_error_clear", ["WRITE_ERROR"] if write else [])
    address = elf.symbols["buffer"] + (2048 if write else 1024)
    resp = RESP_DECERR if write else RESP_SLVERR
    status = STATUS_ERR | int(write) << 1 | resp << 2
    sides = {}
    for latency in latencies:
        env.axi.apply_profile(MemoryProfile(latency=latency, reorder=False))
        env.axi.errors.clear()
        env.axi.inject_error(address, address + 31, resp, on_read=not write, on_write=write)
        first = len(env.axi.error_responses)
        core = await env.run_program(elf)
        env.model.check_irq()

        errors = env.axi.error_responses[first:]
        if len(errors) != 1 or errors[0].write != write:
            raise CheckFailure(f"latency {latency}: error responses {errors}, expected one {'B' if write else 'R'} error")
        offset = errors[0].cycle - locate(core.history, elf, "clear")[1].accepted
        cleared, after, captured = read_words(env, elf.symbols["results"], 3)
        if captured != address:
            raise CheckFailure(f"latency {latency}: scpbusaddr {captured:#x}, expected {address:#x}")
        if (cleared, after) == (status, 0):
            sides[offset] = "before"
        elif (cleared, after) == (0, status):
            sides[offset] = "after"
        else:
            raise CheckFailure(f"latency {latency}: error handshaken {offset:+d} cycles from the clear's acceptance, "
                               f"the clear read {cleared:#x} and the status after it is {after:#x}, expected the error in one of them")
        env.log.info("latency %d: error handshaken %+d cycles from the clear's acceptance, captured %s the clear",
                     latency, offset, sides[offset])
        await env.reset()

    offsets = sorted(sides)
    if offsets != list(range(offsets[0], offsets[-1] + 1)):
        raise CheckFailure(f"handshake offsets {offsets} leave gaps")
    if set(sides.values()) != {"before", "after"}:
        raise CheckFailure(f"every error was captured {sides[offsets[0]]} the clear, so the sweep did not cross it")


@cocotb.test()
async def bus_error_clear_read(dut):
    await bus_error_clear_sweep(dut, "bus_error_clear_read", False, range(26, 34))


@cocotb.test()
async def bus_error_clear_write(dut):
    await bus_error_clear_sweep(dut, "bus_error_clear_write", True, range(22, 30))
