import random
from dataclasses import dataclass

from cover_streams import data_lines
from program import BUILD

MASK32 = 0xFFFFFFFF
BEAT_BYTES = 32
ARENA_BYTES = 4096
PERM_R = 1
PERM_W = 2

# regions inside the arena as (index, first granule offset, last granule offset, permission)
ARENA_REGIONS = [
    (2, 0x000, 0x1C0, PERM_R),
    (3, 0x200, 0x3E0, PERM_R),
    (4, 0x400, 0x5E0, PERM_R),
    (5, 0x600, 0x7E0, PERM_W),
    (6, 0x800, 0xBE0, PERM_R | PERM_W),
    (7, 0xC00, 0xBE0, PERM_R),
]

# arena offsets that loads cross: a one-granule gap, a write-only region, the end of every region,
# and two adjacent readable regions, which must not fault
EDGES = {"gap": 0x1E0, "write_only": 0x600, "end": 0xC00, "adjacent": 0x400}

# the span below an edge stays inside the readable run that leads up to it
SPAN_BELOW = 480

LMUL_EIGHTHS = {"mf4": 2, "mf2": 4, "m1": 8, "m2": 16, "m4": 32, "m8": 64}
EEW_WIDTH = {8: "8", 16: "16", 32: "32"}


def fault_read_regions(arena):
    """Region preamble: everything outside the arena, then the arena's own regions."""
    regions = [(0, 0, arena - 32, PERM_R | PERM_W), (1, arena + ARENA_BYTES, 0xFFFFFFE0, PERM_R | PERM_W)]
    regions += [(index, arena + first, arena + last, perm) for index, first, last, perm in ARENA_REGIONS]
    return regions


def readable(regions, address, size):
    """One enabled region permits a read of every byte, by the rule of the interface specification."""
    for _, first, last, perm in regions:
        base, limit = first & ~0x1F, (last & ~0x1F) | 0x1F
        if perm & PERM_R and base <= address and address + size - 1 <= limit:
            return True
    return False


@dataclass
class FaultRead:
    number: int
    kind: str
    edge: str
    eew: int
    sew: int
    lmul: str
    vl: int
    vstart: int
    offset: int
    mask: bytes = None
    tail: str = "ta"
    inactive: str = "ma"
    registers: int = 1

    @property
    def label(self):
        return f"fault_read_{self.number}"

    def elements(self):
        """Element count and width of the access."""
        if self.kind == "whole":
            return self.registers * 1024 // self.eew, self.eew
        if self.kind == "mask":
            return (self.vl + 7) // 8, 8
        return self.vl, self.eew

    def active(self, index):
        if self.mask is None:
            return True
        return bool(self.mask[index // 8] >> (index % 8) & 1)

    def expect(self, arena, regions):
        """First faulting element (None without one), and the beats the load may read."""
        count, width = self.elements()
        size = width // 8
        base = arena + self.offset
        fault = None
        for index in range(self.vstart, count):
            if self.active(index) and not readable(regions, base + index * size, size):
                fault = index
                break
        limit = None if fault is None else (base + fault * size) & ~(BEAT_BYTES - 1)
        beats = set()
        for index in range(self.vstart, count):
            for address in (base + index * size, base + index * size + size - 1):
                beat = address & ~(BEAT_BYTES - 1)
                if limit is None or beat < limit:
                    beats.add(beat)
        return fault, beats

    def instruction(self):
        masked = ", v0.t" if self.mask is not None else ""
        if self.kind == "whole":
            return f"vl{self.registers}re{self.eew}.v v8, (a0)"
        if self.kind == "mask":
            return "vlm.v v8, (a0)"
        suffix = "ff" if self.kind == "first" else ""
        return f"vle{self.eew}{suffix}.v v8, (a0){masked}"


def legal_shapes(eew):
    """SEW and LMUL settings at which a load of this EEW is legal, with VLMAX."""
    shapes = []
    for sew in (8, 16, 32):
        for lmul, eighths in LMUL_EIGHTHS.items():
            if eighths < 8 and sew > eighths * 4:
                continue
            emul = eew * eighths / sew
            if not 1 <= emul <= 64:
                continue
            shapes.append((sew, lmul, eighths * 128 // sew))
    return shapes


def fault_read_cases(seed):
    rng = random.Random(seed)
    cases = []

    def add(**fields):
        cases.append(FaultRead(number=len(cases), **fields))

    for edge, edge_offset in EDGES.items():
        for eew in (8, 16, 32):
            size = eew // 8
            shapes = legal_shapes(eew)
            for variant in ("plain", "mid", "past", "first"):
                while True:
                    sew, lmul, vlmax = rng.choice(shapes)
                    vl = rng.randint(3, min(vlmax, 256))
                    below = rng.randint(1, min(vl - 2, SPAN_BELOW // size))
                    if variant == "mid" and below < 2:
                        continue
                    break
                vstart = 0
                if variant == "mid":
                    vstart = rng.randint(1, below - 1)
                elif variant == "past":
                    vstart = rng.randint(below + 1, vl - 1)
                mask = None
                if variant in ("mid", "first") and rng.random() < 0.6:
                    mask = bytes(rng.getrandbits(8) for _ in range((vl + 7) // 8))
                add(
                    kind="first" if variant == "first" else "unit",
                    edge=edge,
                    eew=eew,
                    sew=sew,
                    lmul=lmul,
                    vl=vl,
                    vstart=vstart,
                    offset=edge_offset - below * size,
                    mask=mask,
                    tail=rng.choice(("ta", "tu")),
                    inactive=rng.choice(("ma", "mu")),
                )

    # whole-register and mask loads, whose element counts ignore or rescale vl
    add(kind="whole", edge="write_only", eew=32, sew=32, lmul="m1", vl=8, vstart=0, offset=0x600 - 96, registers=2)
    add(kind="whole", edge="end", eew=16, sew=32, lmul="m1", vl=8, vstart=37, offset=0xC00 - 200, registers=4)
    add(kind="whole", edge="gap", eew=8, sew=8, lmul="m1", vl=8, vstart=10, offset=0x1E0 - 50, registers=1)
    add(kind="mask", edge="gap", eew=8, sew=8, lmul="m8", vl=1024, vstart=0, offset=0x1E0 - 40)
    add(kind="mask", edge="end", eew=8, sew=8, lmul="m4", vl=500, vstart=3, offset=0xC00 - 20)
    return cases


def fault_read_program(name, cases):
    """One load at a time, each between two scalar loads, which wait for the unit to be idle."""
    lines = []
    data = []
    for case in cases:
        lines += [
            f"  li t1, {case.vl}",
            f"  vsetvli t0, t1, e{case.sew}, {case.lmul}, {case.tail}, {case.inactive}",
        ]
        if case.mask is not None:
            data.append((f"mask_{case.number}", case.mask))
            lines += [f"  la a1, mask_{case.number}", "  vlm.v v0, (a1)"]
        lines += [f"  li t2, {case.offset}", "  add a0, s10, t2", f"  li t2, {case.vstart}", "  lw t3, 0(s11)"]
        if case.vstart:
            lines.append("  csrw vstart, t2")
        lines += [f"{case.label}:", f"  {case.instruction()}"]
        if case.kind == "first":
            lines += [f"vl_{case.number}:", "  csrr a2, vl"]
        lines += ["  lw t3, 0(s11)", ""]

    text = ['#include "case.h"', "", "  .text", "  .globl _start", "_start:", "  install_handler", "  init_vregs"]
    text += ["  la s10, arena", "  la s11, arena", ""]
    text += lines
    text += ["  dump_and_exit", "", "handler:", "  log_trap", "  skip_trapped", "  mret", "", "  .data"]
    for label, mask in data:
        text += data_lines(label, mask)
    text += ["  .balign 4096", "arena:", "  .set lfsr, 0x6b8b4567", f"  .rept {ARENA_BYTES // 4}",
             "  .set lfsr, (lfsr * 1103515245 + 12345) & 0x7fffffff", "  .word lfsr", "  .endr", "", "  case_data", ""]
    directory = BUILD / "streams"
    directory.mkdir(parents=True, exist_ok=True)
    path = directory / f"{name}.S"
    path.write_text("\n".join(text))
    return path
