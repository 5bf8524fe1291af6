import os
import subprocess
import tempfile
from dataclasses import dataclass, field

from .model import VLENB

GCC = "riscv64-unknown-elf-gcc"
OBJCOPY = "riscv64-unknown-elf-objcopy"
QEMU = "qemu-riscv32"
QEMU_CPU = "rv32,v=true,vlen=1024,rvv_ta_all_1s=true,rvv_ma_all_1s=true"
GCC_FLAGS = ["-march=rv32imv", "-mabi=ilp32", "-nostdlib", "-static"]

TEXT_BASE = 0x10000
DATA_BASE = 0x100000
MEMORY_SIZE = 0x5000
RESULT_SLOTS = 1024

# data layout behind DATA_BASE
REGISTER_IMAGE = DATA_BASE
DUMP = REGISTER_IMAGE + 32 * VLENB
STATUS = DUMP + 32 * VLENB
RESULTS = STATUS + 16
MEMORY = RESULTS + 4 * RESULT_SLOTS
DUMP_SIZE = MEMORY + MEMORY_SIZE - DUMP

POINTER = 8
RESULT_POINTER = 9
SCRATCH = 5
VSTART_COPY = 6


@dataclass
class Program:
    """A stream of vector instructions with the state it starts from."""

    registers: bytes
    memory: bytes
    scalars: dict
    vxrm: int = 0
    vxsat: int = 0
    lines: list = field(default_factory=list)
    result_count: int = 0

    def add(self, line):
        self.lines.append(line)

    def add_result(self, line):
        """Instruction writing x5, followed by a store of x5 to the next result slot."""
        if self.result_count >= RESULT_SLOTS:
            raise ValueError("too many scalar results")
        self.lines.append(line)
        self.lines.append(f"sw x{SCRATCH}, {4 * self.result_count}(x{RESULT_POINTER})")
        self.result_count += 1


@dataclass
class Outcome:
    registers: list
    vl: int
    vtype: int
    vxsat: int
    vstart: int
    results: list
    memory: bytes


def _bytes_directive(data):
    rows = []
    for offset in range(0, len(data), 32):
        rows.append("  .byte " + ", ".join(str(b) for b in data[offset : offset + 32]))
    return "\n".join(rows)


def source(program):
    body = [
        ".section .text",
        ".globl _start",
        "_start:",
        f"  li x{POINTER}, {REGISTER_IMAGE}",
    ]
    for group in range(0, 32, 8):
        body.append(f"  vl8re8.v v{group}, (x{POINTER})")
        body.append(f"  addi x{POINTER}, x{POINTER}, {8 * VLENB}")
    body.append(f"  csrwi vxrm, {program.vxrm}")
    body.append(f"  csrwi vxsat, {program.vxsat}")
    for reg, value in sorted(program.scalars.items()):
        body.append(f"  li x{reg}, {value & 0xFFFFFFFF}")
    body.append(f"  li x{RESULT_POINTER}, {RESULTS}")
    body += ["  " + line for line in program.lines]

    # whole-register stores honour vstart, so it is saved and cleared before the dump
    body.append(f"  csrrwi x{VSTART_COPY}, vstart, 0")
    body.append(f"  li x{POINTER}, {DUMP}")
    for group in range(0, 32, 8):
        body.append(f"  vs8r.v v{group}, (x{POINTER})")
        body.append(f"  addi x{POINTER}, x{POINTER}, {8 * VLENB}")
    for offset, name in enumerate(("vl", "vtype", "vxsat")):
        body.append(f"  csrr x{SCRATCH}, {name}")
        body.append(f"  sw x{SCRATCH}, {4 * offset}(x{POINTER})")
    body.append(f"  sw x{VSTART_COPY}, 12(x{POINTER})")
    body += [
        "  li a0, 1",
        f"  li a1, {DUMP}",
        f"  li a2, {DUMP_SIZE}",
        "  li a7, 64",
        "  ecall",
        "  li a0, 0",
        "  li a7, 93",
        "  ecall",
        ".section .data",
        _bytes_directive(program.registers),
        f"  .space {DUMP_SIZE - MEMORY_SIZE}",
        _bytes_directive(program.memory.ljust(MEMORY_SIZE, b"\0")),
    ]
    return "\n".join(body) + "\n"


def _build(text, workdir):
    path = os.path.join(workdir, "stream.S")
    elf = os.path.join(workdir, "stream.elf")
    with open(path, "w") as handle:
        handle.write(text)
    subprocess.run(
        [GCC, *GCC_FLAGS, f"-Wl,-Ttext={TEXT_BASE:#x},-Tdata={DATA_BASE:#x}", path, "-o", elf],
        check=True,
        capture_output=True,
        text=True,
    )
    return elf


def run(program, workdir=None):
    """Assemble the program, run it under QEMU and return the final state."""
    with tempfile.TemporaryDirectory(dir=workdir) as scratch:
        elf = _build(source(program), scratch)
        completed = subprocess.run(
            [QEMU, "-cpu", QEMU_CPU, elf], capture_output=True, timeout=60
        )
    if completed.returncode != 0:
        raise RuntimeError(f"qemu exited with {completed.returncode}: {completed.stderr.decode()[-400:]}")
    dump = completed.stdout
    if len(dump) != DUMP_SIZE:
        raise RuntimeError(f"qemu wrote {len(dump)} bytes, expected {DUMP_SIZE}")
    registers = [dump[reg * VLENB : (reg + 1) * VLENB] for reg in range(32)]
    status = [int.from_bytes(dump[32 * VLENB + 4 * k : 32 * VLENB + 4 * k + 4], "little") for k in range(4)]
    results_at = RESULTS - DUMP
    results = [
        int.from_bytes(dump[results_at + 4 * k : results_at + 4 * k + 4], "little")
        for k in range(program.result_count)
    ]
    return Outcome(registers, status[0], status[1], status[2], status[3], results, dump[MEMORY - DUMP :])


def assemble_words(lines, workdir=None):
    """Instruction words the GNU assembler gives for each line."""
    text = ".section .text\n.globl _start\n_start:\n" + "\n".join("  " + line for line in lines) + "\n"
    with tempfile.TemporaryDirectory(dir=workdir) as scratch:
        elf = _build(text, scratch)
        binary = os.path.join(scratch, "stream.bin")
        subprocess.run([OBJCOPY, "-O", "binary", "-j", ".text", elf, binary], check=True)
        with open(binary, "rb") as handle:
            raw = handle.read()
    return [int.from_bytes(raw[4 * k : 4 * k + 4], "little") for k in range(len(raw) // 4)]
