import sys

from . import isa

LMUL_CODES = {"mf8": 5, "mf4": 6, "mf2": 7, "m1": 0, "m2": 1, "m4": 2, "m8": 3}
SEW_CODES = {8: 0, 16: 1, 32: 2, 64: 3}


def vtype(sew, lmul="m1", ta=True, ma=True):
    return LMUL_CODES[lmul] | (SEW_CODES[sew] << 3) | (int(ta) << 6) | (int(ma) << 7)


def vtype_text(value):
    sew = 8 << ((value >> 3) & 7)
    lmul = {code: name for name, code in LMUL_CODES.items()}[value & 7]
    return f"e{sew}, {lmul}, {'ta' if value & 0x40 else 'tu'}, {'ma' if value & 0x80 else 'mu'}"


def _reg(value):
    if not 0 <= value < 32:
        raise ValueError(f"register {value} out of range")
    return value


def _opv(entry, fields, vm):
    word = entry.opcode | (entry.funct3 << 12) | (entry.funct6 << 26) | (vm << 25)
    word |= _reg(fields.get("vd", fields.get("rd", 0))) << 7
    if "imm" in fields:
        word |= (fields["imm"] & 0x1F) << 15
    else:
        word |= _reg(fields.get("vs1", fields.get("rs1", entry.vs1 or 0))) << 15
    word |= _reg(fields.get("vs2", entry.vs2 or 0)) << 20
    return word


def encode(mnemonic, *operands, vm=1):
    """Instruction word for an arithmetic mnemonic with operands in assembler order."""
    entry = isa.BY_MNEMONIC[mnemonic]
    fields = dict(zip(entry.syntax, operands))
    if len(operands) != len(entry.syntax):
        raise TypeError(f"{mnemonic} takes {len(entry.syntax)} operands")
    if entry.vm is not None:
        vm = entry.vm
    return _opv(entry, fields, vm)


def text(mnemonic, *operands, vm=1):
    """GNU assembler syntax for the same instruction."""
    entry = isa.BY_MNEMONIC[mnemonic]
    if entry.opcode == isa.OPCODE_CUSTOM2:
        return f".word 0x{encode(mnemonic, *operands, vm=vm):08x}"
    parts = []
    for name, value in zip(entry.syntax, operands):
        if name in ("rd", "rs1"):
            parts.append(f"x{value}")
        elif name == "imm":
            value &= 0x1F
            parts.append(str(value if entry.unsigned_imm else value - 32 * (value >> 4)))
        else:
            parts.append(f"v{value}")
    if entry.vm == 0:
        parts.append("v0")
    elif entry.vm is None and vm == 0:
        parts.append("v0.t")
    return f"{mnemonic} {', '.join(parts)}"


def vrq(vd, vs2, vs1, rs3, vm=1):
    return (
        isa.OPCODE_CUSTOM2
        | (vd << 7)
        | (isa.VRQ_FUNCT3 << 12)
        | (vs1 << 15)
        | (vs2 << 20)
        | (vm << 25)
        | (rs3 << 27)
    )


# configuration

def vsetvli(rd, rs1, vtypei):
    return isa.OPCODE_OPV | (rd << 7) | (7 << 12) | (rs1 << 15) | ((vtypei & 0x7FF) << 20)


def vsetivli(rd, uimm, vtypei):
    return isa.OPCODE_OPV | (rd << 7) | (7 << 12) | ((uimm & 0x1F) << 15) | ((vtypei & 0x3FF) << 20) | (3 << 30)


def vsetvl(rd, rs1, rs2):
    return isa.OPCODE_OPV | (rd << 7) | (7 << 12) | (rs1 << 15) | (rs2 << 20) | (0b1000000 << 25)


# csr access

CSR_FUNCT3 = {"csrrw": 1, "csrrs": 2, "csrrc": 3, "csrrwi": 5, "csrrsi": 6, "csrrci": 7}


def csr(mnemonic, rd, number, source):
    """source is rs1 for the register forms and uimm for the i-forms."""
    return isa.OPCODE_SYSTEM | (rd << 7) | (CSR_FUNCT3[mnemonic] << 12) | ((source & 0x1F) << 15) | (number << 20)


# memory

def memory(store, eew, vd, rs1, mop=isa.MOP_UNIT, field2=0, nf=1, vm=1, mew=0):
    """Raw load/store word; field2 is lumop/sumop, rs2 or vs2."""
    return (
        (isa.OPCODE_STORE if store else isa.OPCODE_LOAD)
        | (vd << 7)
        | (isa.WIDTH_OF_EEW[eew] << 12)
        | (rs1 << 15)
        | (field2 << 20)
        | (vm << 25)
        | (mop << 26)
        | (mew << 28)
        | ((nf - 1) << 29)
    )


MEMORY = {}


def _memory_mnemonics():
    for eew in (8, 16, 32, 64):
        for nf in range(1, 9):
            seg = f"seg{nf}" if nf > 1 else ""
            MEMORY[f"vl{seg}e{eew}.v"] = (False, eew, isa.MOP_UNIT, isa.LUMOP_NORMAL, nf, "unit")
            MEMORY[f"vs{seg}e{eew}.v"] = (True, eew, isa.MOP_UNIT, isa.LUMOP_NORMAL, nf, "unit")
            MEMORY[f"vl{seg}e{eew}ff.v"] = (False, eew, isa.MOP_UNIT, isa.LUMOP_FAULT_FIRST, nf, "unit")
            MEMORY[f"vls{seg}e{eew}.v"] = (False, eew, isa.MOP_STRIDED, None, nf, "strided")
            MEMORY[f"vss{seg}e{eew}.v"] = (True, eew, isa.MOP_STRIDED, None, nf, "strided")
            for letter, mop in (("u", isa.MOP_INDEXED_UNORDERED), ("o", isa.MOP_INDEXED_ORDERED)):
                MEMORY[f"vl{letter}x{seg}ei{eew}.v"] = (False, eew, mop, None, nf, "indexed")
                MEMORY[f"vs{letter}x{seg}ei{eew}.v"] = (True, eew, mop, None, nf, "indexed")
        for count in (1, 2, 4, 8):
            MEMORY[f"vl{count}re{eew}.v"] = (False, eew, isa.MOP_UNIT, isa.LUMOP_WHOLE, count, "whole")
    for count in (1, 2, 4, 8):
        MEMORY[f"vs{count}r.v"] = (True, 8, isa.MOP_UNIT, isa.LUMOP_WHOLE, count, "whole")
    MEMORY["vlm.v"] = (False, 8, isa.MOP_UNIT, isa.LUMOP_MASK, 1, "mask")
    MEMORY["vsm.v"] = (True, 8, isa.MOP_UNIT, isa.LUMOP_MASK, 1, "mask")


_memory_mnemonics()


def mem(mnemonic, vd, rs1, second=None, vm=1):
    """Load/store word; second is rs2 (strided) or vs2 (indexed)."""
    store, eew, mop, lumop, nf, kind = MEMORY[mnemonic]
    field2 = lumop if lumop is not None else second
    if kind == "whole":
        vm = 1
    return memory(store, eew, vd, rs1, mop=mop, field2=field2, nf=nf, vm=vm)


def mem_text(mnemonic, vd, rs1, second=None, vm=1):
    kind = MEMORY[mnemonic][5]
    parts = [f"v{vd}", f"(x{rs1})"]
    if kind == "strided":
        parts.append(f"x{second}")
    elif kind == "indexed":
        parts.append(f"v{second}")
    if vm == 0 and kind not in ("whole", "mask"):
        parts.append("v0.t")
    return f"{mnemonic} {', '.join(parts)}"


def _python_name(mnemonic):
    return mnemonic.replace(".", "_")


def _make_arith(mnemonic):
    def build(*operands, vm=1):
        return encode(mnemonic, *operands, vm=vm)

    build.__name__ = _python_name(mnemonic)
    return build


def _make_memory(mnemonic):
    def build(vd, rs1, second=None, vm=1):
        return mem(mnemonic, vd, rs1, second, vm=vm)

    build.__name__ = _python_name(mnemonic)
    return build


_module = sys.modules[__name__]
for _mnemonic in isa.BY_MNEMONIC:
    setattr(_module, _python_name(_mnemonic), _make_arith(_mnemonic))
for _mnemonic in MEMORY:
    setattr(_module, _python_name(_mnemonic), _make_memory(_mnemonic))
