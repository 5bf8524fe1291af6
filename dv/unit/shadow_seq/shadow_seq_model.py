from dataclasses import dataclass, field

NARCH = 32
NSLOT = 16
NPHYS = NARCH + NSLOT
EG_PER_REG = 4
NBANK = 4
NUNIT = 6
MAX_GRP = 8
PREG_W = 6
TAG_W = 6
TAG_MASK = (1 << TAG_W) - 1
WIN = 16

UNIT_ALU = 0
UNIT_LSU = 5
UNIT_NONE = 7

ALU_MVXS = 55

LSU_LOAD = 0
LSU_UNIT = 0
LSU_MASK = 4
LSU_WHOLE = 5
VTYPE_VTA = 1 << 6

CAUSE_ILLEGAL = 2

# packed struct layouts, most significant field first
UOP_FIELDS = [
    ("unit", 3), ("op", 6), ("vtype", 9), ("vl", 11), ("evl", 11), ("vstart", 11), ("vxrm", 2),
    ("rqsat_en", 1), ("dotovf_en", 1), ("vm", 1), ("vd", 5), ("vs1", 5), ("vs2", 5),
    ("src1_scalar", 1), ("scalar", 32), ("opb", 32), ("rd_vs1", 1), ("rd_vs2", 1), ("rd_vs3", 1),
    ("rd_vd", 1), ("wr_vd", 1), ("nreg_vd", 4), ("nreg_vs1", 4), ("nreg_vs2", 4), ("eew_vd", 3),
    ("eew_vs1", 3), ("eew_vs2", 3), ("vd_mask", 1), ("vs1_mask", 1), ("vs2_mask", 1),
    ("lsu_mode", 3), ("nf", 3), ("trappable", 1), ("result", 1), ("hold_vl", 1), ("ltrap", 1),
    ("lcause", 5), ("ldata", 32),
]
UOP_W = sum(width for _, width in UOP_FIELDS)
GRP_W = MAX_GRP * PREG_W
RUOP_FIELDS = [
    ("u", UOP_W), ("tag", TAG_W), ("pvd", GRP_W), ("pvd_old", GRP_W), ("pvs1", GRP_W),
    ("pvs2", GRP_W), ("pvs3", GRP_W), ("pv0", PREG_W),
]
CMT_FIELDS = [("valid", 1), ("trap", 1), ("cause", 5), ("data", 32), ("vl_valid", 1), ("vl", 11)]
ROLLBACK_FIELDS = [("valid", 1), ("vtype", 9), ("vl", 11), ("vstart", 11)]
RPT_FIELDS = [
    ("rdone_valid", 1), ("rdone_tag", TAG_W), ("done_valid", 1), ("done_tag", TAG_W),
    ("done_vxsat", 1), ("st_valid", 1), ("st_tag", TAG_W), ("st_trap", 1), ("st_cause", 5),
    ("st_elem", 11), ("st_data", 32), ("st_vl_valid", 1), ("st_vl", 11),
]
WR_FIELDS = [("valid", 1), ("preg", PREG_W), ("eg", 2), ("tag", TAG_W), ("data", 256)]
KILL_FIELDS = [("valid", 1), ("tag", TAG_W)]


def width_of(fields):
    return sum(width for _, width in fields)


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_array(items, width):
    word = 0
    for index, item in enumerate(items):
        word |= item << (index * width)
    return word


def unpack_array(word, count, width):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def tag_older(a, b):
    return ((a - b) & TAG_MASK) >> (TAG_W - 1) == 1


@dataclass
class Entry:
    tag: int
    uop: dict
    pvd: list
    pvd_old: list
    committed: bool = False
    status: dict | None = None
    status_cycle: int = -1
    rdone: bool = False
    done: bool = False
    vxsat: bool = False
    released: bool = False
    dispatched: bool = False
    known_cycle: int = -1
    ready_cycle: int = -1
    notes: dict = field(default_factory=dict)

    @property
    def local(self):
        return self.uop["unit"] == UNIT_NONE

    @property
    def quiet(self):
        """A contiguous, unmasked load from element 0 with an agnostic tail, which reads nothing once clear."""
        uop = self.uop
        contiguous = (uop["lsu_mode"] == LSU_UNIT and uop["nf"] == 0 and uop["vtype"] & VTYPE_VTA) or \
            uop["lsu_mode"] in (LSU_MASK, LSU_WHOLE)
        return bool(uop["unit"] == UNIT_LSU and uop["op"] == LSU_LOAD and uop["wr_vd"] and uop["vm"]
                    and uop["vstart"] == 0 and contiguous)

    def read_over(self):
        return self.rdone or (self.quiet and self.status is not None and not self.status["st_trap"])

    @property
    def waits_status(self):
        return not self.local and (self.uop["trappable"] or self.uop["result"])

    def response_known(self):
        return not self.waits_status or self.status is not None

    def expected_cmt(self):
        uop = self.uop
        if self.local:
            return {"trap": uop["ltrap"], "cause": uop["lcause"], "data": uop["ldata"], "vl_valid": 0, "vl": None}
        if not self.waits_status:
            return {"trap": 0, "cause": None, "data": 0, "vl_valid": 0, "vl": None}
        status = self.status
        return {
            "trap": status["st_trap"],
            "cause": status["st_cause"],
            "data": status["st_data"],
            "vl_valid": status["st_vl_valid"],
            "vl": status["st_vl"] if status["st_vl_valid"] else None,
        }

    def traps(self):
        return self.expected_cmt()["trap"] == 1


class ShadowModel:
    """Rename, commit, retirement and rollback of the window, in program order."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.spec = list(range(NARCH))
        self.committed = list(range(NARCH))
        self.pool = set(range(NARCH, NPHYS))
        self.pending = set()
        self.waited = set()
        self.passed = 0
        self.entries = []
        self.next_tag = 0
        self.eg_ready = [[True] * EG_PER_REG for _ in range(NARCH)] + [[None] * EG_PER_REG for _ in range(NSLOT)]
        self.vxsat_expected = 0

    # window status
    def head_unresponded(self):
        for entry in self.entries:
            if not entry.committed:
                return entry
        return None

    def cmt_tag(self):
        head = self.head_unresponded()
        return head.tag if head else self.next_tag

    def unresp(self):
        return self.head_unresponded() is not None

    def busy(self):
        return bool(self.entries)

    def find(self, tag):
        for entry in self.entries:
            if entry.tag == tag:
                return entry
        return None

    def owned(self):
        owners = set(self.spec) | set(self.committed)
        for entry in self.entries:
            owners |= set(entry.pvd) | set(entry.pvd_old)
        return owners

    # rename
    def lookup(self, base, count):
        return [self.spec[base + index] for index in range(count)]

    def expected_sources(self, uop):
        expected = {"pv0": [self.spec[0]]}
        if uop["rd_vs1"]:
            expected["pvs1"] = self.lookup(uop["vs1"], uop["nreg_vs1"])
            if uop["vs1"] + 2 * uop["nreg_vs1"] <= NARCH:
                expected["pvs3"] = self.lookup(uop["vs1"] + uop["nreg_vs1"], uop["nreg_vs1"])
        if uop["rd_vs2"]:
            expected["pvs2"] = self.lookup(uop["vs2"], uop["nreg_vs2"])
        if uop["wr_vd"] or uop["rd_vs3"] or uop["rd_vd"]:
            expected["pvd_old"] = self.lookup(uop["vd"], uop["nreg_vd"])
        return expected

    def rename(self, uop, pvd, cycle):
        """Check the allocation against the pool and enter the uop. Returns a list of errors."""
        errors = []
        count = uop["nreg_vd"] if uop["wr_vd"] else 0
        fresh = pvd[:count]
        available = self.pool
        for preg in fresh:
            if preg not in available:
                errors.append(f"allocated p{preg}, which is owned (free pool {sorted(self.pool)})")
        if len(set(fresh)) != len(fresh):
            errors.append(f"allocated one register twice: {fresh}")
        old = self.lookup(uop["vd"], uop["nreg_vd"])
        entry = Entry(tag=self.next_tag, uop=uop, pvd=fresh, pvd_old=old if uop["wr_vd"] else [])
        self.pool -= set(fresh)
        self.waited -= set(fresh)
        for index, preg in enumerate(fresh):
            self.spec[uop["vd"] + index] = preg
        entry.notes["cycle"] = cycle
        if entry.local:
            entry.rdone = entry.done = True
        self.entries.append(entry)
        self.next_tag = (self.next_tag + 1) & TAG_MASK
        return entry, errors

    # commit, and rollback on a trap
    def commit(self, entry):
        entry.committed = True
        for index, preg in enumerate(entry.pvd):
            self.committed[entry.uop["vd"] + index] = preg

    def rollback(self, entry):
        position = self.entries.index(entry)
        killed = self.entries[position + 1:]
        del self.entries[position + 1:]
        for victim in killed:
            self.pool |= set(victim.pvd)
        self.spec = list(self.committed)
        # tags after the trap are given again, so the reads-done pointer may not stay past it
        self.passed = min(self.passed, position + 1)
        self.next_tag = (entry.tag + 1) & TAG_MASK
        uop = entry.uop
        vstart = uop["vstart"] if entry.local else entry.status["st_elem"]
        return killed, {"vtype": uop["vtype"], "vl": uop["vl"], "vstart": vstart}

    # in-order retirement, which needs the reads-done pointer past the entry
    def retire(self, entry):
        assert self.entries[0] is entry
        self.entries.pop(0)
        self.passed -= 1
        if entry.vxsat:
            self.vxsat_expected += 1

    # reads-done pointer: passes at most one entry per cycle, one that reported rdone in an earlier cycle
    # or a quiet load whose clear status came in an earlier cycle
    def pointer_moves(self):
        return self.passed < len(self.entries) and self.entries[self.passed].read_over()

    def written(self, preg):
        return all(bit is True for bit in self.eg_ready[preg])

    def release(self, written_before):
        """End of a cycle: release committed entries the pointer has passed, and let a released register
        into the pool once its own writer had written all of its EGs at the start of the cycle."""
        for preg in sorted(self.pending):
            if written_before[preg]:
                self.pending.discard(preg)
                self.pool.add(preg)
                self.waited.add(preg)
        released = []
        for entry in self.entries[:self.passed]:
            if entry.committed and not entry.released:
                entry.released = True
                released += entry.pvd_old
        for preg in released:
            if written_before[preg]:
                self.pool.add(preg)
            else:
                self.pending.add(preg)
        return released

    # scoreboard
    def allocate_bits(self, pregs):
        for preg in pregs:
            self.eg_ready[preg] = [False] * EG_PER_REG

    def write_bit(self, preg, eg):
        self.eg_ready[preg][eg] = True
