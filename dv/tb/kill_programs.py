from dataclasses import dataclass, field

from program import BUILD
from scpmodel import asm

EPISODES_MAX = 16
LATE_STRIDE = 256

LMUL_NAMES = {0.25: "mf4", 0.5: "mf2", 1: "m1", 2: "m2", 4: "m4", 8: "m8"}
# base registers of the younger loads, which the handler leaves alone
YOUNG_BASES = ["a2", "a3", "a4", "a5", "s0", "s1"]
# base registers of the loads between the late load and the trap, only used before it
MIDDLE_BASES = ["t4", "t5", "t6"]
TRAP_ENABLE = {"dot": "SCP_SCPTRAP_DOTOVF", "rq": "SCP_SCPTRAP_RQSAT"}


def vtype_bits(sew, lmul, policy):
    code = {0.25: 6, 0.5: 7, 1: 0, 2: 1, 4: 2, 8: 3}[lmul]
    ta, ma = policy.split(", ")
    return code | ({8: 0, 16: 1, 32: 2}[sew] << 3) | (int(ta == "ta") << 6) | (int(ma == "ma") << 7)


@dataclass
class Load:
    """A load under its own vtype. avl is 'a6' (VLMAX) or 'a7' (the episode's short AVL). A load with
    fields above one is a unit-stride segment load, and a strided one reads every element from its base
    (stride x0). Both move one element per transfer."""

    eew: int
    sew: int
    lmul: float
    vd: int
    offset: int
    policy: str = "ta, ma"
    avl: str = "a6"
    masked: bool = False
    fields: int = 1
    strided: bool = False

    def lines(self, base, label=None):
        lines = [f"vsetvli x0, {self.avl}, e{self.sew}, {LMUL_NAMES[self.lmul]}, {self.policy}"]
        if label:
            lines.append(f"{label}:")
        mask = ", v0.t" if self.masked else ""
        if self.strided:
            lines.append(f"vlse{self.eew}.v v{self.vd}, ({base}), x0{mask}")
        elif self.fields > 1:
            lines.append(f"vlseg{self.fields}e{self.eew}.v v{self.vd}, ({base}){mask}")
        else:
            lines.append(f"vle{self.eew}.v v{self.vd}, ({base}){mask}")
        return lines


@dataclass
class Episode:
    """kind is dot (scp.vqdot.vx overflow), rq (scp.vrq saturation), load (unit-stride access fault) or
    strided (strided access fault). fault is the offending element, or None for none."""

    kind: str = "dot"
    lmul: int = 8
    avl: int = 256
    policy: str = "ta, ma"
    masked: bool = False
    fault: int = None
    stride: int = 4
    late: Load = None
    late_after: bool = False
    hold: int = 80
    delay: int = 0
    fillers: list = field(default_factory=list)
    young: list = field(default_factory=list)
    middle: list = field(default_factory=list)
    followers: list = field(default_factory=list)
    short_avl: int = 17
    second: int = None

    def vtype(self):
        return vtype_bits(32, self.lmul, self.policy)


def trap_line(episode):
    mask = 0 if episode.masked else 1
    if episode.kind == "dot":
        return f"SCP_VQDOT_VX(8, 16, s2, {mask})"
    if episode.kind == "rq":
        # accumulators in v8, multipliers in v20 and shifts in the group after, zero point x0
        return f".word {asm.vrq(12, 8, 20, 0, vm=mask):#010x}"
    mask_text = ", v0.t" if episode.masked else ""
    if episode.kind == "load":
        return f"vle32.v v8, (s3){mask_text}"
    return f"vlse32.v v8, (s3), s5{mask_text}"


def episode_text(index, episode):
    text = [f"  # episode {index}"]

    def emit(*lines):
        text.extend(f"  {line}" if not line.endswith(":") else line for line in lines)

    # setup, all before the barrier
    enable = TRAP_ENABLE.get(episode.kind, "0")
    emit(f"li t0, {enable}", "csrw SCP_CSR_SCPTRAP, t0", "csrw SCP_CSR_SCPRPERM(2), x0")
    emit(f"li s7, {episode.avl}", f"li s8, {episode.vtype():#x}", "vsetvl x0, s7, s8")
    if episode.kind in ("dot", "rq"):
        emit(f"la a0, accumulators_{index}", "vle32.v v8, (a0)")
    elif episode.kind == "load":
        emit("la s3, guard", f"li t0, {4 * (episode.fault if episode.fault is not None else 4096)}", "sub s3, s3, t0")
    else:
        reach = episode.fault if episode.fault is not None else 4096 // episode.stride
        emit("la s3, guard", f"li t0, {episode.stride * reach}", "sub s3, s3, t0", f"li s5, {episode.stride}")
    emit(f"li s9, {1 if episode.second is None else 2}")
    emit(f"la s6, snapshot_{index}", f"li a7, {episode.short_avl}", f"la a1, late_area + {LATE_STRIDE * index}", "la s10, store_area")
    emit(*(f"la {YOUNG_BASES[number]}, young_area + {load.offset}" for number, load in enumerate(episode.young)))
    emit(*(f"la {MIDDLE_BASES[number]}, young_area + {load.offset}" for number, load in enumerate(episode.middle)))

    # The vxsat read waits for every older instruction, so each episode starts from an empty unit.
    emit("kill_barrier")

    late = episode.late.lines("a1", f"late_{index}")
    if not episode.late_after:
        emit(*late)
    for number, load in enumerate(episode.middle):
        emit(*load.lines(MIDDLE_BASES[number], f"middle_{index}_{number}"))
    if episode.delay:
        emit("vsetvli x0, s11, e32, m1, ta, ma", *["vmul.vx v1, v16, s2"] * episode.delay)
    emit("vsetvl x0, s7, s8", f"trap_{index}:", trap_line(episode))
    if episode.late_after:
        emit(*late)
    emit(*episode.fillers)
    for number, load in enumerate(episode.young):
        emit(*load.lines(YOUNG_BASES[number], f"young_{index}_{number}"))
    emit(*episode.followers)

    emit("kill_snapshot")
    return text


def program_text(episodes, handler="late"):
    if len(episodes) > EPISODES_MAX:
        raise ValueError(f"{len(episodes)} episodes, the trap log holds {EPISODES_MAX}")
    lines = ['#include "kill_ahead.h"', "", "  .text", "  .globl _start", "_start:", "  kill_prologue", ""]
    for index, episode in enumerate(episodes):
        lines += episode_text(index, episode) + [""]
    handler_line = "  kill_handler_reuse" if handler == "reuse" else f"  kill_handler {int(handler == 'early')}"
    lines += ["  dump_and_exit", "", handler_line, "", f"  kill_data {len(episodes)}, {int(handler == 'reuse')}"]
    for index, episode in enumerate(episodes):
        if episode.kind in ("dot", "rq"):
            second = "" if episode.second is None else f", {episode.second}"
            lines.append(f"  {episode.kind}_accumulators accumulators_{index}, {-1 if episode.fault is None else episode.fault}{second}")
    lines += ["", "  case_data", "  .bss", "  .balign 64"]
    for index in range(len(episodes)):
        lines += [f"snapshot_{index}:", "  .space KILL_SNAPSHOT_BYTES"]
    return "\n".join(lines) + "\n"


def write_program(name, episodes, handler="late"):
    directory = BUILD / "kill"
    directory.mkdir(parents=True, exist_ok=True)
    path = directory / f"{name}.S"
    path.write_text(program_text(episodes, handler))
    return path


# random episodes

POLICIES = ["ta, ma"] * 5 + ["ta, mu", "tu, ma", "tu, mu"]
# (sew, lmul) pairs that are legal with ELEN 32
VTYPES = [(8, 0.25), (8, 0.5), (16, 0.5), (8, 1), (16, 1), (32, 1), (8, 2), (16, 2), (32, 2), (16, 4), (32, 4), (32, 8)]


def random_load(rng, offset_limit, late=False, forms=False):
    """A load into v24 to v31 with EMUL of at most 2, mostly a unit-stride one that can drain out of
    order. With forms, more than half are segment or strided loads."""
    while True:
        sew, lmul = rng.choice(VTYPES)
        eew = rng.choice([8, 16, 32])
        emul = lmul * eew / sew
        if 0.125 <= emul <= 2:
            break
    registers = max(1, int(emul))
    vd = rng.randrange(24, 32, registers)
    avl = "a6" if rng.random() < 0.8 else "a7"
    policy = "ta, ma" if rng.random() < 0.75 else rng.choice(POLICIES)
    masked = rng.random() < 0.15
    size = int(emul * 128)
    offset = 0 if late else rng.randrange(0, offset_limit - size + 1, eew // 8)
    load = Load(eew, sew, lmul, vd, offset, policy, avl, masked)
    if forms and rng.random() < 0.6:
        if rng.random() < 0.3:
            load.strided = True
        else:
            load.fields = rng.randint(2, 8 // registers)
            load.vd = rng.randrange(24, 33 - load.fields * registers, registers)
            load.offset = rng.randrange(0, offset_limit - load.fields * size + 1, eew // 8)
    return load


def random_middle(rng, number):
    """A load between the late load and the trap, into v2 to v7 and mostly one that can drain out of order."""
    load = random_load(rng, 4096)
    registers = max(1, int(load.lmul * load.eew / load.sew))
    load.vd = 2 + 2 * number if registers > 1 else rng.randint(2 + 2 * number, 3 + 2 * number)
    load.masked = False
    return load


def random_episode(rng, middle=False, forms=False):
    kind = rng.choices(["dot", "rq", "load", "strided"], weights=[6, 2, 1, 1])[0]
    lmul = rng.choice({"dot": [1, 2, 4, 8], "rq": [1, 2], "load": [1, 2, 4, 8], "strided": [1, 2]}[kind])
    vlmax = 32 * lmul
    avl = rng.choice([vlmax, vlmax, rng.randint(1, vlmax)])
    episode = Episode(kind=kind, lmul=lmul, avl=avl, policy=rng.choice(POLICIES), masked=rng.random() < 0.2)
    episode.fault = rng.randrange(min(avl, vlmax)) if rng.random() < 0.85 else None
    if kind == "dot" and episode.fault is not None and episode.fault + 1 < min(avl, vlmax) and rng.random() < 0.3:
        episode.second = rng.randrange(episode.fault + 1, min(avl, vlmax))
    episode.stride = rng.choice([4, 8, 12])
    episode.late = random_load(rng, 256, late=True)
    episode.late_after = rng.random() < 0.25
    episode.hold = rng.randint(0, 150)
    episode.delay = rng.choice([0, 1, 2, 3]) if kind in ("dot", "rq") else 0
    episode.short_avl = rng.randint(1, 64)
    fillers = [
        ["vsetvl x0, s7, s8"],
        ["vsetvli x0, s11, e32, m1, ta, ma", f"vadd.vv v{rng.randint(2, 7)}, v{rng.randint(2, 7)}, v{rng.randint(2, 7)}"],
        ["vsetvli x0, s11, e32, m1, ta, ma", "vmul.vx v1, v16, s2"],
    ]
    for _ in range(rng.choice([0, 0, 1, 2, 4])):
        episode.fillers += rng.choice(fillers)
    episode.young = [random_load(rng, 4096, forms=forms) for _ in range(rng.randint(1, 4))]
    for _ in range(rng.choice([0, 0, 1, 2])):
        source = rng.choice(episode.young).vd
        if rng.random() < 0.6:
            episode.followers += ["vsetvli x0, s11, e8, m1, ta, ma", f"vadd.vv v{rng.randint(2, 7)}, v{source}, v{source}"]
        else:
            episode.followers += ["vsetvli x0, s11, e32, m1, ta, ma", f"vse32.v v{source}, (s10)"]
    if middle:
        episode.middle = [random_middle(rng, number) for number in range(rng.choice([0, 1, 1, 2, 3]))]
    return episode
