import os
import struct
import subprocess
from pathlib import Path

from scpmodel.memory import SparseMemory

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
INCLUDE = ROOT / "sw" / "include"
BUILD = Path(os.environ.get("SCP_TB_BUILD", ROOT / "build" / "tb")) / "elf"

GCC = "riscv64-unknown-elf-gcc"
GCC_FLAGS = ["-march=rv32imv", "-mabi=ilp32", "-nostdlib", "-static", "-Wl,--no-relax"]
QEMU = [
    "qemu-riscv32",
    "-cpu",
    "rv32,v=true,vlen=1024,elen=32,rvv_ta_all_1s=true,rvv_ma_all_1s=true",
]

PT_LOAD = 1
SHT_SYMTAB = 2


class Elf:
    def __init__(self, path):
        self.path = Path(path)
        data = self.path.read_bytes()
        if data[:4] != b"\x7fELF" or data[4] != 1:
            raise ValueError(f"{path}: not an ELF32 file")
        (self.entry, phoff, shoff) = struct.unpack_from("<III", data, 24)
        (phentsize, phnum, shentsize, shnum) = struct.unpack_from("<HHHH", data, 42)
        self.segments = []
        for index in range(phnum):
            kind, offset, vaddr, _, filesz, memsz, _, _ = struct.unpack_from("<IIIIIIII", data, phoff + index * phentsize)
            if kind == PT_LOAD:
                image = data[offset : offset + filesz] + bytes(memsz - filesz)
                self.segments.append((vaddr, image))
        self.symbols = {}
        sections = [struct.unpack_from("<IIIIIIIIII", data, shoff + i * shentsize) for i in range(shnum)]
        for section in sections:
            if section[1] != SHT_SYMTAB:
                continue
            strtab = sections[section[6]]
            for position in range(section[4], section[4] + section[5], 16):
                name_offset, value, _, _, _, _ = struct.unpack_from("<IIIBBH", data, position)
                start = strtab[4] + name_offset
                name = data[start : data.index(b"\0", start)].decode()
                if name:
                    self.symbols[name] = value

    def load(self, memory):
        for vaddr, image in self.segments:
            memory.write(vaddr, image)


def build(case, defines=()):
    """Assemble dv/tests/cases/<case>.S, or an explicit source path, into an ELF."""
    source = Path(case) if str(case).endswith(".S") else CASES / f"{case}.S"
    tag = "_".join([source.stem] + [d.replace("=", "_") for d in defines])
    BUILD.mkdir(parents=True, exist_ok=True)
    output = BUILD / f"{tag}.elf"
    command = [GCC, *GCC_FLAGS, f"-I{CASES}", f"-I{INCLUDE}", *[f"-D{d}" for d in defines], "-o", str(output), str(source)]
    subprocess.run(command, check=True, capture_output=True, text=True)
    return Elf(output)


def run_qemu(elf, timeout=30):
    """Run an ELF under QEMU user mode and return its exit code and stdout bytes."""
    result = subprocess.run([*QEMU, str(elf.path)], capture_output=True, timeout=timeout)
    return result.returncode, result.stdout
