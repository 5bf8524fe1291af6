import random

from program import BUILD
from top_tests_corner import RESERVED_WORD

# csrrwi vl, 3, a write of a read-only CSR
WRITE_VL = (0xC20 << 20) | (3 << 15) | (5 << 12) | 0x73

# the load and store bases reach the guard page at element 12 of a 32-bit access
FAULT_ELEMENT = 12

# no scalar instruction sits between the vector instructions, so they reach the unit one a cycle
STEPS = [
    (3, [f".word {RESERVED_WORD:#x}"]),
    (1, [f".word {WRITE_VL:#x}"]),
    (3, ["vredsum.vs v1, v2, v3"]),
    (2, ["vcpop.m a7, v5"]),
    (4, ["csrwi vstart, {small}"]),
    (2, ["csrwi vxrm, {rounding}"]),
    (5, ["vsetvli x0, {avl}, {sew}, {lmul}, ta, ma"]),
    (8, ["vadd.vv v10, v12, v14"]),
    (3, ["vsadd.vv v12, v14, v14"]),
    (2, ["vaadd.vv v14, v10, v12"]),
    (2, ["vdivu.vv v12, v10, v14"]),
    (2, ["vmv.x.s a7, v10"]),
    (3, ["vle32.v v16, (s3)"]),
    (3, ["vle32.v v20, (s2)"]),
    (2, ["vle32ff.v v24, (s2)"]),
    (2, ["vsse32.v v8, (s2), s4"]),
    (2, ["csrr a7, vxsat"]),
    (1, ["csrwi vxsat, 0"]),
]

HANDLER = """
  # an illegal word is skipped with vstart kept, any other trap with vstart cleared
handler:
  log_trap
  csrr t3, mcause
  li t0, 2
  beq t3, t0, keep_vstart
  csrw vstart, x0
keep_vstart:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
"""


def illegal_stream(seed, length=64):
    """Illegal words among CSR writes, vsetvli, slow and faulting instructions, all offered back to back."""
    rng = random.Random(seed)
    weights = [weight for weight, _ in STEPS]
    lines = [
        "  la s2, guard",
        f"  addi s2, s2, -{4 * FAULT_ELEMENT}",
        "  la s3, buffer",
        "  li s4, 4",
        "  li a5, 32",
        "  li a6, 8",
        "  vsetvli x0, a5, e32, m1, ta, ma",
    ]
    for _ in range(length):
        _, body = rng.choices(STEPS, weights)[0]
        for line in body:
            lines.append("  " + line.format(
                small=rng.randrange(0, 8),
                rounding=rng.randrange(0, 4),
                avl=rng.choice(["a5", "a6", "x0"]),
                sew=rng.choice(["e8", "e16", "e32", "e32"]),
                lmul=rng.choice(["m1", "m1", "m2"]),
            ))
    text = '#include "case.h"\n\n  .text\n  .globl _start\n_start:\n  install_handler\n  init_vregs\n'
    text += "\n".join(lines) + "\n\n  dump_and_exit\n" + HANDLER + "\n  case_data\n"
    directory = BUILD / "streams"
    directory.mkdir(parents=True, exist_ok=True)
    path = directory / f"illegal_{seed:08x}.S"
    path.write_text(text)
    return path
