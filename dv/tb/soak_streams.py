import streams
from cover_streams import data_lines
from top_tests_mixed import MIXED_LMULS, MixedStreamWriter

from scpmodel import asm, isa

ARENA_BYTES = 16384

# pointers into the arena, a4 and a5 off the element alignment so that wider accesses are misaligned
POINTERS = ["a0", "a1", "a2", "a3", "a4", "a5"]
GUARD_POINTERS = ["s0", "s3"]
STRIDES = ["s4", "s5", "s6", "s7"]
INDEX_MASK = "s8"
HOT_OR = "s9"
HOT_AND = "s10"
AVL_SHORT = "s11"
AVL_LONG = "t5"
VSTART_VALUE = "t6"

# arena ranges that answer reads, writes or both with an error, and the pointers aimed at them
READ_ERRORS = (5120, 5183)
WRITE_ERRORS = (6144, 6207)
BOTH_ERRORS = (7168, 7231)
# stores to this range get their B response 60 cycles late
HELD_WRITES = (4096, 6143)
ERROR_POINTERS = {"ra": READ_ERRORS[0] - 32, "gp": WRITE_ERRORS[0] - 32}

DENSE_LMULS = dict(MIXED_LMULS, mf4=0.25)

WIDE_FORMS = ("widen", "widen_w", "narrow", "widen_macc")
WIDE_ENTRIES = [e for e in isa.ENTRIES if e.form in WIDE_FORMS and e.opcode == isa.OPCODE_OPV]
MOVE_WHOLE = [e for e in isa.ENTRIES if e.form == "move_whole"]


class DenseStreamWriter(MixedStreamWriter):
    """The mixed stream with no scalar instruction between vector instructions.

    Every address, stride, AVL and accumulator pattern sits in a scalar register set up by the
    prologue, because the scalar core holds a scalar instruction until every older vector instruction
    has been answered. The window, the shadow slots and the issue queue then fill up, and a trap
    finds many younger instructions to discard. Loads read random data from the arena.
    """

    LMULS = DENSE_LMULS

    def __init__(self, seed, name, status=False):
        super().__init__(seed, name, custom=True, traps=True, status=status)
        self.setup = []
        rng = self.random
        self.arena = bytes(rng.getrandbits(8) for _ in range(ARENA_BYTES))
        self.avl_short = rng.randint(1, 300)
        self.strides = [0, rng.choice([4, 8, 12]), -rng.choice([4, 8, 16]), rng.choice([36, 68, 132])]
        self.vstart_value = rng.choice([33, 64, 100, 200, 511])

        # pointers in the middle of the arena, so a negative stride or a long access stays inside it
        offsets = [rng.randrange(4096, 8192, 4) for _ in POINTERS]
        offsets[4] += 2
        offsets[5] += 1
        self.setup += [f"li s2, {rng.randint(-20, 20)}"]
        self.setup += [f"li x{register}, {rng.randint(-(1 << 31), (1 << 31) - 1)}" for register in streams.SCALAR_SOURCES]
        for register, offset in [*zip(POINTERS, offsets), *ERROR_POINTERS.items()]:
            self.setup += [f"li {register}, {offset}", f"add {register}, s1, {register}"]
        self.setup += [f"li {register}, {stride}" for register, stride in zip(STRIDES, self.strides)]
        self.setup += [
            f"li s3, {-rng.randrange(64, 1024, 4)}",
            "add s3, s0, s3",
            f"li {INDEX_MASK}, 0x3fc",
            f"li {HOT_OR}, {rng.choice([0x7FFF0000, 0x7FF00000]):#x}",
            f"li {HOT_AND}, {rng.choice([0x8000FFFF, 0x800FFFFF]):#x}",
            f"li {AVL_SHORT}, {self.avl_short}",
            f"li {AVL_LONG}, 100000",
            f"li {VSTART_VALUE}, {self.vstart_value}",
            "li tp, 0",
        ]

    def vsetvli(self, lmuls=tuple(DENSE_LMULS), sew=None):
        rng = self.random
        lmul, vlmax = self.pick_vtype(lmuls, sew)
        chosen = self.sew
        tail, mask = rng.choice(["ta", "tu"]), rng.choice(["ma", "mu"])
        self.tail_agnostic = tail == "ta"
        self.vtype_text = f"e{chosen}, {lmul}, {tail}, {mask}"
        roll = rng.random()
        if roll < 0.45:
            self.vl = vlmax
            self.emit(f"vsetvli x0, {AVL_LONG}, {self.vtype_text}")
        elif roll < 0.8:
            avl = rng.choice([0, 1, rng.randint(2, 31), 31])
            self.vl = min(avl, vlmax)
            self.emit(f"vsetivli x0, {avl}, {self.vtype_text}")
        else:
            self.vl = min(self.avl_short, vlmax)
            self.emit(f"vsetvli x0, {AVL_SHORT}, {self.vtype_text}")

    def pointer(self, guard=False):
        if guard:
            return self.random.choice(GUARD_POINTERS)
        return self.random.choice(POINTERS if self.random.random() < 0.15 else POINTERS[:4])

    def producer(self):
        rng = self.random
        if rng.random() < 0.4:
            vd = self.register(max(1, self.lmul))
            self.emit(f"vle{self.sew}.v v{vd}, ({self.pointer()})")
            return vd
        return super().producer()

    def memory(self, guard=False, store=None):
        rng = self.random
        eew = rng.choice([8, 16, 32])
        emul = self.lmul * eew / self.sew
        if emul > 8 or emul < 0.125:
            return self.alu()
        group = max(1, int(emul))
        base = self.pointer(guard)
        if store is None:
            store = rng.random() < 0.4
        vm = 0 if rng.random() < 0.25 else 1
        roll = rng.random()
        if roll < 0.1 and not store:
            mnemonic = f"vle{eew}ff.v"
        elif roll < 0.2:
            group = rng.choice([1, 2, 4, 8])
            mnemonic = f"vs{group}r.v" if store else f"vl{group}re{eew}.v"
            vm = 1
        elif roll < 0.27:
            group = 1
            mnemonic = "vsm.v" if store else "vlm.v"
            vm = 1
        else:
            mnemonic = f"{'vse' if store else 'vle'}{eew}.v"
        register = self.register(group)
        self.emit(asm.mem_text(mnemonic, register, 0, vm=vm).replace("(x0)", f"({base})"))

    def memory_form(self, guard=False, store=None):
        rng = self.random
        sew, lmul = self.sew, self.lmul
        size = sew // 8
        single = max(1, int(lmul))
        suffix = ", v0.t" if rng.random() < 0.25 else ""
        kinds = ["strided", "strided_segment", "indexed", "indexed_segment", "segment"]
        forced = store
        if forced is None:
            store = rng.random() < 0.4
            kinds.append("fault_first")
        kind = rng.choice(kinds)
        if kind == "fault_first":
            store = False
        segmented = "segment" in kind or (kind == "fault_first" and rng.random() < 0.5)
        nf = rng.randint(2, max(2, min(8, 8 // single))) if segmented else 1
        if nf * single > 8 or nf * self.vl > 160:
            return self.memory(guard, forced)
        while True:
            vd = self.register(single)
            if vd + nf * single <= 32:
                break
        fields = f"seg{nf}" if nf > 1 else ""
        base = self.pointer(guard)
        if kind.startswith("strided"):
            choices = [register for register, stride in zip(STRIDES, self.strides) if abs(stride) * self.vl <= 3072]
            stride = rng.choice(choices)
            self.emit(f"{'vss' if store else 'vls'}{fields}e{sew}.v v{vd}, ({base}), {stride}{suffix}")
            return
        if kind == "fault_first":
            self.emit(f"vl{fields}e{sew}ff.v v{vd}, ({base}){suffix}")
            return
        if kind == "segment":
            self.emit(f"{'vs' if store else 'vl'}{fields}e{sew}.v v{vd}, ({base}){suffix}")
            return

        # offsets made just ahead of the access, at an index width of their own
        index_eew = rng.choice([8, 16, 32])
        index_lmul = index_eew / sew * lmul
        if index_lmul > 8 or index_lmul < 0.125:
            index_eew, index_lmul = sew, lmul
        index_width = max(1, int(index_lmul))
        index = self.register(index_width, avoid=[(vd, nf * single)])
        unordered_store = store and nf == 1 and rng.random() < 0.5 and self.vl * size <= 1 << index_eew
        if index_eew != sew:
            self.emit(f"vsetvli x0, x0, e{index_eew}, {streams.LMUL_TEXT[index_lmul]}, ta, ma")
        if unordered_store:
            # two unordered stores to one address may land in either order, so the offsets are distinct
            self.emit(f"vid.v v{index}")
            self.emit(f"vsll.vi v{index}, v{index}, {size.bit_length() - 1}")
        else:
            self.emit(f"vand.vx v{index}, v{self.register(index_width)}, {INDEX_MASK}")
        if index_eew != sew:
            self.emit(f"vsetvli x0, x0, {self.vtype_text}")
        if unordered_store:
            mnemonic = "vsuxei"
        elif store:
            mnemonic = f"vsox{fields}ei"
        else:
            mnemonic = f"vl{rng.choice('uo')}x{fields}ei"
        self.emit(f"{mnemonic}{index_eew}.v v{vd}, ({base}), v{index}{suffix}")

    def dot(self):
        rng = self.random
        self.wide_sew32()
        single = int(self.lmul)
        vd = self.register(single)
        if rng.random() < 0.4:
            self.emit(f"{rng.choice(['vor.vx', 'vand.vx'])} v{vd}, v{vd}, {rng.choice([HOT_OR, HOT_AND])}")
        operands = {"vd": vd, "vs2": self.register(single), "vs1": self.register(single), "rs1": rng.choice(streams.SCALAR_SOURCES)}
        entry = rng.choice([e for e in isa.ENTRIES if e.form == "qdot"])
        masked = rng.random() < 0.3
        self.emit(asm.text(entry.mnemonic, *[operands[name] for name in entry.syntax], vm=0 if masked else 1))

    def new_mask(self):
        if self.random.random() < 0.3:
            self.emit(f"vlm.v v0, ({self.pointer()})")
            return
        super().new_mask()

    def control(self):
        rng = self.random
        if rng.random() < 0.7:
            self.emit(f"csrwi SCP_CSR_SCPTRAP, {rng.choice([1, 2, 3, 3])}")
        else:
            self.emit(f"csrwi vxrm, {rng.randrange(4)}")

    def wide(self):
        """A widening instruction to eight registers or a narrowing one from eight."""
        rng = self.random
        if self.sew == 32 or self.lmul != 4:
            self.vsetvli(("m4",), sew=rng.choice([8, 16]))
        entry = rng.choice(WIDE_ENTRIES)
        wide = rng.choice([8, 16, 24])
        narrow = self.register(4, avoid=[(wide, 8)])
        second = self.register(4, avoid=[(wide, 8)])
        operands = {"rs1": rng.choice(streams.SCALAR_SOURCES), "imm": rng.randint(0, 15), "vs1": second}
        if entry.form == "narrow":
            operands.update(vd=narrow, vs2=wide)
        elif entry.form == "widen_w":
            operands.update(vd=wide, vs2=wide)
        else:
            operands.update(vd=wide, vs2=narrow)
        masked = entry.vm is None and rng.random() < 0.3
        self.emit(asm.text(entry.mnemonic, *[operands[name] for name in entry.syntax], vm=0 if masked else 1))

    def whole_move(self):
        entry = self.random.choice(MOVE_WHOLE)
        count = int(entry.mnemonic[3])
        self.emit(f"{entry.mnemonic} v{self.register(count)}, v{self.register(count)}")

    def scalar_result(self):
        rng = self.random
        if rng.random() < 0.5:
            self.emit(f"vmv.x.s t3, v{self.register(max(1, self.lmul))}")
        else:
            self.emit(f"{rng.choice(['vcpop.m', 'vfirst.m'])} t3, v{self.register(1)}{rng.choice(['', ', v0.t'])}")

    def bus_status(self):
        """A read or clear of the bus-error status, often right behind an access to an erroring range."""
        rng = self.random
        if rng.random() < 0.6:
            register = self.register(max(1, int(self.lmul)))
            self.emit(f"{rng.choice(['vle', 'vse'])}{self.sew}.v v{register}, ({rng.choice(list(ERROR_POINTERS))})")
        self.emit(rng.choice(["csrr t3, SCP_CSR_SCPBUSERR", "csrr t3, SCP_CSR_SCPBUSADDR", "csrrwi t3, SCP_CSR_SCPBUSERR, 1"]))

    def vstart(self):
        if self.random.random() < 0.6:
            self.emit(f"csrwi vstart, {self.random.randint(1, 31)}")
        else:
            self.emit(f"csrw vstart, {VSTART_VALUE}")

    def guarded_form(self):
        self.memory_form(guard=True)

    def step(self, guarded=True):
        rng = self.random
        if guarded and rng.random() < 0.08:
            return self.vsetvli()
        if rng.random() < 0.06:
            self.vstart()
        steps = [
            (0.17, self.alu),
            (0.08, self.multiply),
            (0.10, lambda: self.permutation(self.producer()) if rng.random() < 0.5 else self.permutation()),
            (0.05, self.new_mask),
            (0.12, self.memory),
            (0.12, self.memory_form),
            (0.09, self.dot),
            (0.06, self.requantize),
            (0.04, self.control),
            (0.04, self.wide),
            (0.02, self.whole_move),
            (0.02, self.scalar_result),
        ]
        if guarded:
            steps += [(0.07, self.guarded)]
        if self.status:
            steps += [(0.08, self.bus_status)]
        total = sum(weight for weight, _ in steps)
        roll = rng.random() * total
        for weight, action in steps:
            if roll < weight:
                return action()
            roll -= weight
        return steps[-1][1]()

    def source(self, handler=True):
        body = "\n".join(self.lines)
        text = ['#include "case.h"', "", "  .text", "  .globl _start", "_start:", "  install_handler", "  init_vregs"]
        text += ["  la s1, arena", "  la s0, guard"] + [f"  {line}" for line in self.setup]
        text += ["  csrwi SCP_CSR_SCPTRAP, 3", body, "", "  lw t3, 0(s1)", "  csrr t3, SCP_CSR_SCPTRAP"]
        # a scalar load waits for o_idle, so the status is read after the last erroring beat
        text += ["  csrr t3, SCP_CSR_SCPBUSERR", "  csrr t3, SCP_CSR_SCPBUSADDR", "  dump_and_exit", ""]
        text += [
            "handler:",
            "  csrr a6, mcause",
            "  li a7, 24",
            "  bgeu a6, a7, 2f",
            "  li a7, 5",
            "  beq a6, a7, 1f",
            "  li a7, 7",
            "  beq a6, a7, 1f",
            # illegal and misaligned accesses are skipped
            "4:",
            "  csrw vstart, x0",
            "  csrr a6, mepc",
            "  addi a6, a6, 4",
            "  csrw mepc, a6",
            "  mret",
            # an access fault in the closed guard page opens it and resumes from vstart, and any other
            # is skipped, because an element address past 2^32 (an index left below vstart) faults again
            "1:",
            "  csrr a6, SCP_CSR_SCPRPERM(2)",
            "  bnez a6, 4b",
            "  csrr a6, mtval",
            "  la a7, guard",
            "  sub a6, a6, a7",
            "  li a7, 4096",
            "  bgeu a6, a7, 4b",
            "  la a6, guard",
            "  csrw SCP_CSR_SCPRBASE(2), a6",
            "  li a7, 4096 - 32",
            "  add a6, a6, a7",
            "  csrw SCP_CSR_SCPRLIMIT(2), a6",
            "  li a6, SCP_SCPRPERM_R | SCP_SCPRPERM_W",
            "  csrw SCP_CSR_SCPRPERM(2), a6",
            "  mret",
            # every other overflow or saturation keeps the enables, so the resumed instruction traps again
            "2:",
            "  xori tp, tp, 1",
            "  bnez tp, 3f",
            "  csrw SCP_CSR_SCPTRAP, x0",
            "3:",
            "  mret",
            "",
            "  .data",
            "  .balign 64",
        ]
        text += data_lines("arena", self.arena)
        text += ["", "  case_data", ""]
        return "\n".join(text)


def dense_stream(seed, length=60, status=False):
    writer = DenseStreamWriter(seed, f"dense{'_buserr' if status else ''}_{seed:08x}", status)
    writer.vsetvli()
    for _ in range(length):
        writer.step()
    return writer.write(handler=True), writer.lines


# distances of the trimming pointer below the guard page, so that a fault-only-first load reaches the
# page past its element 0 and trims vl
TRIM_DISTANCES = [48, 96, 160, 400]
RESULT_REGISTERS = ["a7", "a7", "t3"]
SATURATING_NAMES = ("vsadd", "vsaddu", "vssub", "vssubu", "vsmul")
SATURATING = [e for e in isa.ENTRIES if e.mnemonic.split(".")[0] in SATURATING_NAMES]
CLIPS = [e for e in isa.ENTRIES if e.mnemonic.split(".")[0] in ("vnclip", "vnclipu")]
DIVIDES = [e for e in isa.ENTRIES if e.mnemonic.split(".")[0] in ("vdiv", "vdivu", "vrem", "vremu")]
WHOLE_GROUP_OPS = ["vadd.vv", "vmul.vv", "vsadd.vv", "vmacc.vv", "vxor.vv", "vssubu.vv"]
CHAINED_OPS = ["vadd.vv", "vaadd.vv", "vsadd.vv", "vssubu.vv", "vsmul.vv", "vor.vv", "vmulh.vv"]
CSR_ACCESSES = [
    (3, "csrr {rd}, vxsat"),
    (2, "csrwi vxsat, 0"),
    (1, "csrwi vxsat, 1"),
    (2, "csrr {rd}, vcsr"),
    (1, "csrwi vcsr, {field}"),
    (1, "csrrw {rd}, vcsr, t4"),
    (1, "csrrci {rd}, vxsat, 1"),
    (1, "csrrs {rd}, vcsr, x0"),
    (2, "csrr {rd}, vxrm"),
    (1, "csrwi vxrm, {mode}"),
    (1, "csrrwi {rd}, vxrm, {mode}"),
    (1, "csrr {rd}, vl"),
    (1, "csrr {rd}, vtype"),
    (1, "csrr {rd}, vstart"),
    (1, "vsetvli x0, x0, {vtype}"),
]


class BoundStreamWriter(DenseStreamWriter):
    """The dense stream weighted toward instructions whose response can wait on older ones.

    Fault-only-first loads trim vl at the guard page, often behind a divide or an LMUL 8 producer and
    ahead of instructions chained to that producer. Scalar results, vxsat, vxrm and vcsr accesses and
    stores of every kind follow them.
    """

    def __init__(self, seed, name):
        super().__init__(seed, name)
        at = next(index for index, line in enumerate(self.setup) if line.startswith("li s3,"))
        self.setup[at] = f"li s3, {-self.random.choice(TRIM_DISTANCES)}"
        self.guard_open = False

    def aligned(self, group, width):
        """group if it is a legal group of width registers, else a fresh one."""
        if group is not None and group % width == 0 and group + width <= 32:
            return group
        return self.register(width)

    def long_producer(self):
        """A divide, or an instruction that writes eight registers. Returns the destination if known."""
        rng = self.random
        roll = rng.random()
        if roll < 0.45:
            if self.lmul > 2 and rng.random() < 0.7:
                self.vsetvli(("m1", "m2"))
            single = max(1, int(self.lmul))
            vd = self.register(single)
            operands = {"vd": vd, "vs2": self.register(single), "vs1": self.register(single), "rs1": rng.choice(streams.SCALAR_SOURCES)}
            entry = rng.choice(DIVIDES)
            self.emit(asm.text(entry.mnemonic, *[operands[name] for name in entry.syntax], vm=0 if rng.random() < 0.2 else 1))
            return vd
        if roll < 0.8:
            if self.lmul != 8:
                self.vsetvli(("m8",))
            vd = self.register(8)
            self.emit(f"{rng.choice(WHOLE_GROUP_OPS)} v{vd}, v{self.register(8)}, v{self.register(8)}")
            return vd
        self.wide()
        return None

    def chained(self, source):
        """An ALU or multiply instruction that reads source. Returns its destination."""
        rng = self.random
        single = max(1, int(self.lmul))
        source = self.aligned(source, single)
        vd = self.register(single)
        suffix = ", v0.t" if rng.random() < 0.2 else ""
        first, second = (source, self.register(single)) if rng.random() < 0.7 else (self.register(single), source)
        self.emit(f"{rng.choice(CHAINED_OPS)} v{vd}, v{first}, v{second}{suffix}")
        return vd

    def trim(self):
        """A fault-only-first load that trims vl, then instructions chained to the producer ahead of it."""
        rng = self.random
        if self.guard_open:
            self.emit("csrw SCP_CSR_SCPRPERM(2), x0")
            self.guard_open = False
        producer = self.long_producer() if rng.random() < 0.5 else None
        if producer is None and rng.random() < 0.5:
            self.vsetvli()
        eew = rng.choice([8, 16, 32])
        emul = self.lmul * eew / self.sew
        if emul > 8 or emul < 0.125:
            eew, emul = self.sew, self.lmul
        group = max(1, int(emul))
        nf = rng.randint(2, max(2, 8 // group)) if rng.random() < 0.25 and group <= 4 else 1
        while True:
            vd = self.register(group)
            if vd + nf * group <= 32:
                break
        roll = rng.random()
        base = "s3" if roll < 0.85 else "s0" if roll < 0.9 else self.pointer()
        if base == "s0":
            self.guard_open = True
        fields = f"seg{nf}" if nf > 1 else ""
        self.emit(f"vl{fields}e{eew}ff.v v{vd}, ({base}){', v0.t' if rng.random() < 0.2 else ''}")
        last = producer if producer is not None else vd
        for _ in range(rng.randint(0, 3)):
            last = self.chained(last if rng.random() < 0.7 else producer)
        roll = rng.random()
        if roll < 0.55:
            self.scalar_result(last)
        elif roll < 0.8:
            self.csr_access()

    def scalar_result(self, source=None):
        rng = self.random
        rd = rng.choice(RESULT_REGISTERS)
        if rng.random() < 0.5:
            self.emit(f"vmv.x.s {rd}, v{self.aligned(source, 1)}")
            return
        mask = source if source is not None and rng.random() < 0.5 else self.register(1)
        self.emit(f"{rng.choice(['vcpop.m', 'vfirst.m'])} {rd}, v{mask}{rng.choice(['', ', v0.t'])}")

    def csr_access(self):
        rng = self.random
        weights = [weight for weight, _ in CSR_ACCESSES]
        text = rng.choices([access for _, access in CSR_ACCESSES], weights)[0]
        self.emit(text.format(rd=rng.choice(RESULT_REGISTERS), field=rng.randrange(8), mode=rng.randrange(4), vtype=self.vtype_text))

    def saturating(self, source=None):
        """A saturating add, subtract, multiply, clip or requantize. Returns the destination if known."""
        rng = self.random
        roll = rng.random()
        if roll < 0.15:
            self.requantize()
            return None
        single = max(1, int(self.lmul))
        masked = rng.random() < 0.25
        if roll < 0.35 and self.sew < 32 and self.lmul <= 4:
            entry = rng.choice(CLIPS)
            wide = max(1, int(2 * self.lmul))
            vs2 = self.aligned(source, wide)
            vd = self.register(single, avoid=[(vs2, wide)])
            operands = {"vd": vd, "vs2": vs2, "vs1": self.register(single), "rs1": rng.choice(streams.SCALAR_SOURCES),
                        "imm": rng.randint(0, 31)}
        else:
            entry = rng.choice(SATURATING)
            vd = self.register(single)
            operands = {"vd": vd, "vs2": self.aligned(source, single), "vs1": self.register(single),
                        "rs1": rng.choice(streams.SCALAR_SOURCES), "imm": rng.randint(-16, 15)}
        self.emit(asm.text(entry.mnemonic, *[operands[name] for name in entry.syntax], vm=0 if masked else 1))
        return vd

    def store(self):
        """A store of any kind, often of a long producer's result, then a vxsat or vcsr access or a scalar result."""
        rng = self.random
        if rng.random() < 0.3:
            self.long_producer()
        guard = rng.random() < 0.1
        if guard:
            self.guard_open = True
        if rng.random() < 0.5:
            self.memory(guard, store=True)
        else:
            self.memory_form(guard, store=True)
        for _ in range(rng.randint(0, 2)):
            self.saturating() if rng.random() < 0.5 else self.alu()
        roll = rng.random()
        if roll < 0.6:
            self.csr_access()
        elif roll < 0.8:
            self.scalar_result()

    def step(self, guarded=True):
        rng = self.random
        if guarded and rng.random() < 0.07:
            return self.vsetvli()
        if rng.random() < 0.03:
            self.vstart()
        steps = [
            (0.15, self.trim),
            (0.09, self.scalar_result),
            (0.10, self.csr_access),
            (0.10, self.saturating),
            (0.14, self.store),
            (0.07, self.long_producer),
            (0.08, self.alu),
            (0.04, self.multiply),
            (0.04, lambda: self.permutation(self.producer()) if rng.random() < 0.5 else self.permutation()),
            (0.03, self.new_mask),
            (0.05, self.memory),
            (0.03, self.dot),
            (0.02, self.control),
        ]
        if guarded:
            steps += [(0.04, self.guarded)]
        return self.take_step(steps)


def bound_stream(seed, length=60):
    writer = BoundStreamWriter(seed, f"bound_{seed:08x}")
    writer.vsetvli()
    for _ in range(length):
        writer.step()
    return writer.write(handler=True), writer.lines


EPISODE_LMULS = {"m1": 0.45, "m2": 0.3, "m4": 0.25}
LONG_MULTIPLIES = ["vmul.vv", "vmulh.vv", "vmulhu.vv", "vmulhsu.vv", "vsmul.vv", "vmacc.vv", "vmadd.vv", "vnmsac.vv"]
LONG_WIDENING = ["vwmul.vv", "vwmulu.vv", "vwmulsu.vv", "vwmacc.vv", "vwmaccu.vv", "vwmaccsu.vv"]
LONG_PERMUTATIONS = ["vslideup.vi", "vslidedown.vx", "vrgather.vv", "vrgather.vi", "vcompress.vm"]
PLAIN_OPS = ["vadd.vi", "vadd.vv", "vsub.vx", "vxor.vv", "vand.vi", "vsll.vi", "vsrl.vx", "vmaxu.vv", "vmin.vx", "vsadd.vv",
             "vssubu.vx", "vaadd.vv", "vor.vv"]
NARROW_OPS = ["vnsrl.wi", "vnsra.wi", "vnclipu.wi", "vnclip.wi", "vnsrl.wv", "vnclip.wx", "vnsra.wx", "vnclipu.wv"]
WIDEN_OPS = ["vwadd.vv", "vwaddu.vx", "vwsub.vv", "vwsubu.vv", "vwadd.vx"]
WIDEN_W_OPS = ["vwadd.wv", "vwaddu.wx", "vwsub.wv", "vwsubu.wx"]
COMPARE_OPS = ["vmseq.vi", "vmsne.vv", "vmslt.vx", "vmsleu.vi", "vmsgtu.vx", "vmsgt.vi", "vmsle.vv", "vmsltu.vv"]
CHAINED_MULTIPLIES = ["vmul.vv", "vmulhu.vx", "vmacc.vv"]


class ScalarStreamWriter(BoundStreamWriter):
    """The dense stream built from episodes in which a scalar result waits in a busy ALU.

    An episode starts most often behind an instruction that writes eight registers for many cycles (a
    multiply or requantize at LMUL 8, a widening multiply from LMUL 4 or a permutation at LMUL 8), so
    the register-file write banks stay busy. It then sets a vtype at LMUL 1, 2 or 4, makes a load or ALU
    result, and issues a scalar result of that group ahead of, between or behind two to six consumers
    chained to it: narrowing ones where the group is twice as wide, widening ones, compares and plain
    operations. Some episodes end in a scalar result of a consumer. Trap enables are cleared in three
    programs of four, so that a trap seldom discards an episode.
    """

    def __init__(self, seed, name):
        super().__init__(seed, name)
        self.busy = []
        self.trap_enables = self.random.random() < 0.25

    def set_vtype(self, lmul, sew, length=None):
        """Emit a vtype change and keep the writer's vtype, vl and policies. length is "long" for VLMAX,
        a number for vsetivli, "short" for the AVL of the prologue, or None to draw one."""
        rng = self.random
        self.lmul, self.sew = DENSE_LMULS[lmul], sew
        vlmax = int(1024 * self.lmul // sew)
        tail, mask = rng.choice(["ta", "tu"]), rng.choice(["ma", "mu"])
        self.tail_agnostic = tail == "ta"
        self.vtype_text = f"e{sew}, {lmul}, {tail}, {mask}"
        if length is None:
            roll = rng.random()
            length = "long" if roll < 0.55 else rng.randint(1, 31) if roll < 0.9 else "short"
        if length == "long":
            self.vl = vlmax
            self.emit(f"vsetvli x0, {AVL_LONG}, {self.vtype_text}")
        elif length == "short":
            self.vl = min(self.avl_short, vlmax)
            self.emit(f"vsetvli x0, {AVL_SHORT}, {self.vtype_text}")
        else:
            self.vl = min(length, vlmax)
            self.emit(f"vsetivli x0, {length}, {self.vtype_text}")

    def pick(self, width, hard=(), soft=()):
        """A group of width registers clear of the groups in hard, and of those in soft where there is room."""
        step = max(1, int(width))
        for groups in ([*hard, *soft], list(hard)):
            bases = [base for base in range(step, 32, step)
                     if not any(set(range(base, base + step)) & set(range(other, other + size)) for other, size in groups)]
            if bases:
                return self.random.choice(bases)
        raise ValueError(f"no group of {step} registers clear of {hard}")

    def emit_entry(self, mnemonic, operands, masked=False):
        entry = isa.BY_MNEMONIC[mnemonic]
        self.emit(asm.text(mnemonic, *[operands[name] for name in entry.syntax], vm=0 if masked else 1))

    def scalar_operands(self, **vectors):
        return {"rs1": self.random.choice(streams.SCALAR_SOURCES), "imm": self.random.randint(0, 15), **vectors}

    def pressure(self):
        """An instruction that keeps the write banks busy for many cycles, then sometimes a second one."""
        rng = self.random
        self.busy = []
        for _ in range(2 if rng.random() < 0.3 else 1):
            roll = rng.random()
            if roll < 0.5:
                self.set_vtype("m8", rng.choice([8, 16, 32]), "long")
                vd = self.pick(8, soft=self.busy)
                operands = self.scalar_operands(vd=vd, vs2=self.pick(8), vs1=self.pick(8))
                self.emit_entry(rng.choice(LONG_MULTIPLIES), operands, masked=rng.random() < 0.15)
                self.busy.append((vd, 8))
            elif roll < 0.65:
                self.set_vtype("m4", rng.choice([8, 16]), "long")
                vd = self.pick(8, soft=self.busy)
                operands = self.scalar_operands(vd=vd, vs2=self.pick(4, hard=[(vd, 8)]), vs1=self.pick(4, hard=[(vd, 8)]))
                self.emit_entry(rng.choice(LONG_WIDENING), operands)
                self.busy.append((vd, 8))
            elif roll < 0.8:
                self.set_vtype("m8", 32, "long")
                self.requantize()
            else:
                self.set_vtype("m8", rng.choice([8, 16, 32]), "long")
                mnemonic = rng.choice(LONG_PERMUTATIONS)
                data = self.pick(8)
                vd = self.pick(8, hard=[(data, 8)], soft=self.busy)
                index = self.pick(8, hard=[(data, 8), (vd, 8)]) if mnemonic == "vrgather.vv" else self.pick(1, hard=[(data, 8), (vd, 8)])
                operands = {"vd": vd, "vs2": data, "vs1": index, "rs1": rng.choice(streams.SCALAR_SOURCES), "imm": rng.randint(0, 31)}
                if mnemonic == "vcompress.vm":
                    self.emit(f"vcompress.vm v{vd}, v{data}, v{index}")
                else:
                    self.emit_entry(mnemonic, operands, masked=rng.random() < 0.2)
                self.busy.append((vd, 8))

    def result_of(self, group, width, mask=None):
        """vmv.x.s of a register of the group, or vcpop.m or vfirst.m of it."""
        rng = self.random
        rd = rng.choice(RESULT_REGISTERS)
        roll = rng.random()
        if mask is not None and roll < 0.6 or mask is None and roll >= 0.7:
            source = mask if mask is not None else group
            self.emit(f"{rng.choice(['vcpop.m', 'vfirst.m'])} {rd}, v{source}{', v0.t' if rng.random() < 0.3 else ''}")
            return
        offset = rng.randrange(width) if width > 1 and rng.random() < 0.35 else 0
        self.emit(f"vmv.x.s {rd}, v{group + offset}")

    def make_producer(self, wide):
        """A load or ALU result for the episode, twice LMUL wide if wide. Returns its group."""
        rng = self.random
        single = int(self.lmul)
        width = 2 * single if wide else single
        eew = 2 * self.sew if wide else self.sew
        group = self.pick(width, soft=self.busy)
        if rng.random() < (0.65 if wide else 0.5):
            self.emit(f"vle{eew}.v v{group}, ({rng.choice(POINTERS[:4])})")
            return group

        # an ALU result, often chained to a load of its own
        first = self.pick(single, hard=[(group, width)], soft=self.busy)
        if rng.random() < 0.5:
            self.emit(f"vle{self.sew}.v v{first}, ({rng.choice(POINTERS[:4])})")
        second = self.pick(single, hard=[(group, width)])
        if wide:
            mnemonic = rng.choice(WIDEN_OPS + ["vwmul.vv", "vwmulu.vx"])
        else:
            mnemonic = rng.choice(PLAIN_OPS)
        self.emit_entry(mnemonic, self.scalar_operands(vd=group, vs2=first, vs1=second))
        return group

    def consumer(self, group, wide, last, earlier, run=None):
        """An instruction chained to the producer's group or to the last consumer, writing clear of the
        group and, where there is room, of the earlier consumers. Returns (destination, width, is a mask)."""
        rng = self.random
        single = int(self.lmul)
        width = 2 * single if wide else single
        widening = self.sew < 32 and single <= 4
        masked = rng.random() < 0.2
        hard = [(group, width)]
        soft = [*earlier, *self.busy]
        if wide:
            kinds = {"narrow": 45, "widen_w": 10, "compare": 15, "widen": 10, "plain": 20}
        else:
            kinds = {"compare": 25, "widen": 25 if widening else 0, "plain": 50}
        kind = run or rng.choices(list(kinds), list(kinds.values()))[0]
        if kind == "narrow":
            vd = self.pick(single, hard=hard, soft=soft)
            operands = self.scalar_operands(vd=vd, vs2=group, vs1=self.pick(single, hard=hard))
            self.emit_entry(rng.choice(NARROW_OPS), operands, masked)
            return vd, single, False
        if kind == "widen_w":
            vd = self.pick(width, hard=hard, soft=soft)
            operands = self.scalar_operands(vd=vd, vs2=group, vs1=self.pick(single, hard=[*hard, (vd, width)]))
            self.emit_entry(rng.choice(WIDEN_W_OPS), operands, masked)
            return vd, width, False

        # a source of one LMUL, from the producer or from the last consumer
        source = group + single * rng.randrange(width // single)
        if last is not None and last[1] == single and not last[2] and rng.random() < 0.35:
            source = last[0]
        if kind == "compare":
            vd = self.pick(1, hard=[*hard, (source, single)], soft=soft)
            operands = self.scalar_operands(vd=vd, vs2=source, vs1=self.pick(single, hard=[(vd, 1)]))
            self.emit_entry(rng.choice(COMPARE_OPS), operands, masked)
            return vd, 1, True
        if kind == "widen":
            vd = self.pick(2 * single, hard=[*hard, (source, single)], soft=soft)
            other = self.pick(single, hard=[(vd, 2 * single)])
            operands = self.scalar_operands(vd=vd, vs2=source, vs1=other)
            self.emit_entry(rng.choice(WIDEN_OPS), operands, masked)
            return vd, 2 * single, False
        vd = self.pick(single, hard=hard, soft=soft)
        mnemonic = rng.choice(CHAINED_MULTIPLIES) if rng.random() < 0.15 else rng.choice(PLAIN_OPS)
        first, second = (source, self.pick(single)) if rng.random() < 0.75 else (self.pick(single), source)
        self.emit_entry(mnemonic, self.scalar_operands(vd=vd, vs2=first, vs1=second), masked)
        return vd, single, False

    def episode(self):
        rng = self.random
        if rng.random() < 0.75:
            self.pressure()
        else:
            self.busy = []
        lmul = rng.choices(list(EPISODE_LMULS), list(EPISODE_LMULS.values()))[0]
        self.set_vtype(lmul, rng.choice([8, 16, 32]))
        single = int(self.lmul)
        wide = self.sew < 32 and rng.random() < 0.55
        width = 2 * single if wide else single
        group = self.make_producer(wide)
        if rng.random() < 0.1:
            self.set_vtype(lmul, self.sew, rng.randint(1, 31))

        # a run of one kind makes every consumer ready at the same producer EG
        count = rng.randint(2, 6)
        place = 0 if rng.random() < 0.6 else rng.randint(1, count)
        run = None
        if rng.random() < 0.5:
            run = "narrow" if wide and rng.random() < 0.7 else rng.choice(["compare", "plain"])
        earlier = []
        last = None
        for index in range(count + 1):
            if index == place:
                self.result_of(group, width)
            if index < count:
                last = self.consumer(group, wide, last, earlier, run)
                earlier.append(last[:2])
        if rng.random() < 0.35:
            vd, span, mask = last
            self.result_of(vd, span, mask=vd if mask else None)

    def step(self, guarded=False):
        rng = self.random
        steps = [
            (0.62, self.episode),
            (0.06, self.pressure),
            (0.04, self.trim),
            (0.05, self.store),
            (0.04, self.csr_access),
            (0.05, self.alu),
            (0.04, self.memory),
            (0.04, lambda: self.permutation(self.producer())),
            (0.03, self.new_mask),
            (0.03, self.scalar_result),
        ]
        return self.take_step(steps)


def scalar_stream(seed, length=24):
    writer = ScalarStreamWriter(seed, f"scalar_{seed:08x}")
    if not writer.trap_enables:
        writer.emit("csrwi SCP_CSR_SCPTRAP, 0")
    writer.set_vtype("m1", 16)
    for _ in range(length):
        writer.step()
    return writer.write(handler=True), writer.lines
