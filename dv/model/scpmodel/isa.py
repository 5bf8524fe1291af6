from dataclasses import dataclass, field

OPCODE_OPV = 0x57
OPCODE_LOAD = 0x07
OPCODE_STORE = 0x27
OPCODE_CUSTOM2 = 0x5B
OPCODE_SYSTEM = 0x73

OPIVV, OPFVV, OPMVV, OPIVI, OPIVX, OPFVF, OPMVX, OPCFG = range(8)

# instruction groups, named after the unit that executes them
GROUP_CONFIG = "config"
GROUP_CSR = "csr"
GROUP_ALU = "alu"
GROUP_MAC = "mac"
GROUP_RQ = "rq"
GROUP_PERM = "perm"
GROUP_MASK = "mask"
GROUP_LSU = "lsu"


@dataclass(frozen=True)
class Entry:
    """One arithmetic encoding: funct3/funct6 plus fixed subfields."""

    mnemonic: str
    funct3: int
    funct6: int
    form: str
    op: str
    group: str
    syntax: tuple
    vs1: int = None
    vs2: int = None
    vm: int = None
    unsigned_imm: bool = False
    opcode: int = OPCODE_OPV
    extra: dict = field(default_factory=dict, compare=False, hash=False)


SYNTAX = {
    "vv": ("vd", "vs2", "vs1"),
    "vx": ("vd", "vs2", "rs1"),
    "vi": ("vd", "vs2", "imm"),
    "mac_vv": ("vd", "vs1", "vs2"),
    "mac_vx": ("vd", "rs1", "vs2"),
    "v_v": ("vd", "vs1"),
    "v_x": ("vd", "rs1"),
    "v_i": ("vd", "imm"),
    "unary": ("vd", "vs2"),
    "x_s": ("rd", "vs2"),
    "s_x": ("vd", "rs1"),
    "vid": ("vd",),
    "vrq": ("vd", "vs2", "vs1", "rs3"),
}

FUNCT3_OF = {"vv": OPIVV, "vx": OPIVX, "vi": OPIVI}
MFUNCT3_OF = {"vv": OPMVV, "vx": OPMVX}

ENTRIES = []


def _add(mnemonic, funct3, funct6, form, op, group, syntax, **kwargs):
    ENTRIES.append(Entry(mnemonic, funct3, funct6, form, op, group, SYNTAX[syntax], **kwargs))


# integer single-width, compare and fixed-point
_OPI = [
    (0b000000, "vadd", "vxi", "arith", "add", GROUP_ALU),
    (0b000010, "vsub", "vx", "arith", "sub", GROUP_ALU),
    (0b000011, "vrsub", "xi", "arith", "rsub", GROUP_ALU),
    (0b000100, "vminu", "vx", "arith", "minu", GROUP_ALU),
    (0b000101, "vmin", "vx", "arith", "min", GROUP_ALU),
    (0b000110, "vmaxu", "vx", "arith", "maxu", GROUP_ALU),
    (0b000111, "vmax", "vx", "arith", "max", GROUP_ALU),
    (0b001001, "vand", "vxi", "arith", "and", GROUP_ALU),
    (0b001010, "vor", "vxi", "arith", "or", GROUP_ALU),
    (0b001011, "vxor", "vxi", "arith", "xor", GROUP_ALU),
    (0b001100, "vrgather", "vxi", "gather", "gather", GROUP_PERM),
    (0b001110, "vslideup", "xi", "slideup", "slideup", GROUP_PERM),
    (0b001111, "vslidedown", "xi", "slidedown", "slidedown", GROUP_PERM),
    (0b011000, "vmseq", "vxi", "compare", "seq", GROUP_ALU),
    (0b011001, "vmsne", "vxi", "compare", "sne", GROUP_ALU),
    (0b011010, "vmsltu", "vx", "compare", "sltu", GROUP_ALU),
    (0b011011, "vmslt", "vx", "compare", "slt", GROUP_ALU),
    (0b011100, "vmsleu", "vxi", "compare", "sleu", GROUP_ALU),
    (0b011101, "vmsle", "vxi", "compare", "sle", GROUP_ALU),
    (0b011110, "vmsgtu", "xi", "compare", "sgtu", GROUP_ALU),
    (0b011111, "vmsgt", "xi", "compare", "sgt", GROUP_ALU),
    (0b100000, "vsaddu", "vxi", "arith", "saddu", GROUP_ALU),
    (0b100001, "vsadd", "vxi", "arith", "sadd", GROUP_ALU),
    (0b100010, "vssubu", "vx", "arith", "ssubu", GROUP_ALU),
    (0b100011, "vssub", "vx", "arith", "ssub", GROUP_ALU),
    (0b100101, "vsll", "vxi", "arith", "sll", GROUP_ALU),
    (0b100111, "vsmul", "vx", "arith", "smul", GROUP_MAC),
    (0b101000, "vsrl", "vxi", "arith", "srl", GROUP_ALU),
    (0b101001, "vsra", "vxi", "arith", "sra", GROUP_ALU),
    (0b101010, "vssrl", "vxi", "arith", "ssrl", GROUP_ALU),
    (0b101011, "vssra", "vxi", "arith", "ssra", GROUP_ALU),
]
_UNSIGNED_IMM = {"vsll", "vsrl", "vsra", "vssrl", "vssra", "vrgather", "vslideup", "vslidedown"}

for funct6, base, kinds, form, op, group in _OPI:
    for kind in kinds:
        suffix = {"v": "vv", "x": "vx", "i": "vi"}[kind]
        _add(
            f"{base}.{suffix}",
            FUNCT3_OF[suffix],
            funct6,
            form,
            op,
            group,
            suffix,
            unsigned_imm=base in _UNSIGNED_IMM,
        )

_add("vrgatherei16.vv", OPIVV, 0b001110, "gather16", "gather", GROUP_PERM, "vv")

# carry and merge
for suffix, funct3 in (("vvm", OPIVV), ("vxm", OPIVX), ("vim", OPIVI)):
    syntax = {"vvm": "vv", "vxm": "vx", "vim": "vi"}[suffix]
    _add(f"vadc.{suffix}", funct3, 0b010000, "carry", "adc", GROUP_ALU, syntax, vm=0)
    _add(f"vmadc.{suffix}", funct3, 0b010001, "mcarry", "madc", GROUP_ALU, syntax, vm=0)
    _add(f"vmadc.{syntax}", funct3, 0b010001, "mcarry", "madc", GROUP_ALU, syntax, vm=1)
    _add(f"vmerge.{suffix}", funct3, 0b010111, "merge", "merge", GROUP_ALU, syntax, vm=0)
    if suffix != "vim":
        _add(f"vsbc.{suffix}", funct3, 0b010010, "carry", "sbc", GROUP_ALU, syntax, vm=0)
        _add(f"vmsbc.{suffix}", funct3, 0b010011, "mcarry", "msbc", GROUP_ALU, syntax, vm=0)
        _add(f"vmsbc.{syntax}", funct3, 0b010011, "mcarry", "msbc", GROUP_ALU, syntax, vm=1)

_add("vmv.v.v", OPIVV, 0b010111, "arith", "mv", GROUP_ALU, "v_v", vm=1, vs2=0)
_add("vmv.v.x", OPIVX, 0b010111, "arith", "mv", GROUP_ALU, "v_x", vm=1, vs2=0)
_add("vmv.v.i", OPIVI, 0b010111, "arith", "mv", GROUP_ALU, "v_i", vm=1, vs2=0)

# whole-register moves
for count in (1, 2, 4, 8):
    _add(f"vmv{count}r.v", OPIVI, 0b100111, "move_whole", "mv", GROUP_ALU, "unary", vm=1, vs1=count - 1)

# narrowing
for funct6, base in ((0b101100, "vnsrl"), (0b101101, "vnsra"), (0b101110, "vnclipu"), (0b101111, "vnclip")):
    for suffix, funct3, syntax in (("wv", OPIVV, "vv"), ("wx", OPIVX, "vx"), ("wi", OPIVI, "vi")):
        _add(f"{base}.{suffix}", funct3, funct6, "narrow", base[1:], GROUP_ALU, syntax, unsigned_imm=True)

# reductions
_add("vwredsumu.vs", OPIVV, 0b110000, "wreduce", "redsum", GROUP_PERM, "vv", extra={"sign": "u"})
_add("vwredsum.vs", OPIVV, 0b110001, "wreduce", "redsum", GROUP_PERM, "vv", extra={"sign": "s"})
for funct6, op in enumerate(("redsum", "redand", "redor", "redxor", "redminu", "redmin", "redmaxu", "redmax")):
    _add(f"v{op}.vs", OPMVV, funct6, "reduce", op, GROUP_PERM, "vv")

# averaging adds
for funct6, op in ((0b001000, "aaddu"), (0b001001, "aadd"), (0b001010, "asubu"), (0b001011, "asub")):
    for suffix in ("vv", "vx"):
        _add(f"v{op}.{suffix}", MFUNCT3_OF[suffix], funct6, "arith", op, GROUP_ALU, suffix)

_add("vslide1up.vx", OPMVX, 0b001110, "slide1up", "slide1up", GROUP_PERM, "vx")
_add("vslide1down.vx", OPMVX, 0b001111, "slide1down", "slide1down", GROUP_PERM, "vx")

# scalar moves and mask scalars
_add("vmv.x.s", OPMVV, 0b010000, "mv_x_s", "mv", GROUP_ALU, "x_s", vs1=0, vm=1)
_add("vcpop.m", OPMVV, 0b010000, "cpop", "cpop", GROUP_MASK, "x_s", vs1=0b10000)
_add("vfirst.m", OPMVV, 0b010000, "first", "first", GROUP_MASK, "x_s", vs1=0b10001)
_add("vmv.s.x", OPMVX, 0b010000, "mv_s_x", "mv", GROUP_PERM, "s_x", vs2=0, vm=1)

# extensions
for code, name in ((2, "vzext.vf8"), (3, "vsext.vf8"), (4, "vzext.vf4"), (5, "vsext.vf4"), (6, "vzext.vf2"), (7, "vsext.vf2")):
    factor = int(name[-1])
    _add(name, OPMVV, 0b010010, "extend", name[1], GROUP_ALU, "unary", vs1=code, extra={"factor": factor})

# mask unary
_add("vmsbf.m", OPMVV, 0b010100, "set_first", "sbf", GROUP_MASK, "unary", vs1=0b00001)
_add("vmsof.m", OPMVV, 0b010100, "set_first", "sof", GROUP_MASK, "unary", vs1=0b00010)
_add("vmsif.m", OPMVV, 0b010100, "set_first", "sif", GROUP_MASK, "unary", vs1=0b00011)
_add("viota.m", OPMVV, 0b010100, "iota", "iota", GROUP_MASK, "unary", vs1=0b10000)
_add("vid.v", OPMVV, 0b010100, "id", "id", GROUP_MASK, "vid", vs1=0b10001, vs2=0)

_add("vcompress.vm", OPMVV, 0b010111, "compress", "compress", GROUP_PERM, "vv", vm=1)

for funct6, op in enumerate(("mandn", "mand", "mor", "mxor", "morn", "mnand", "mnor", "mxnor"), start=0b011000):
    _add(f"v{op}.mm", OPMVV, funct6, "mask_logic", op, GROUP_MASK, "vv", vm=1)

# divide and multiply
for funct6, op, group in (
    (0b100000, "divu", GROUP_ALU),
    (0b100001, "div", GROUP_ALU),
    (0b100010, "remu", GROUP_ALU),
    (0b100011, "rem", GROUP_ALU),
    (0b100100, "mulhu", GROUP_MAC),
    (0b100101, "mul", GROUP_MAC),
    (0b100110, "mulhsu", GROUP_MAC),
    (0b100111, "mulh", GROUP_MAC),
):
    for suffix in ("vv", "vx"):
        _add(f"v{op}.{suffix}", MFUNCT3_OF[suffix], funct6, "arith", op, group, suffix)

for funct6, op in ((0b101001, "madd"), (0b101011, "nmsub"), (0b101101, "macc"), (0b101111, "nmsac")):
    for suffix in ("vv", "vx"):
        _add(f"v{op}.{suffix}", MFUNCT3_OF[suffix], funct6, "arith", op, GROUP_MAC, "mac_" + suffix)

# widening
for funct6, op, group in (
    (0b110000, "waddu", GROUP_ALU),
    (0b110001, "wadd", GROUP_ALU),
    (0b110010, "wsubu", GROUP_ALU),
    (0b110011, "wsub", GROUP_ALU),
    (0b111000, "wmulu", GROUP_MAC),
    (0b111010, "wmulsu", GROUP_MAC),
    (0b111011, "wmul", GROUP_MAC),
):
    for suffix in ("vv", "vx"):
        _add(f"v{op}.{suffix}", MFUNCT3_OF[suffix], funct6, "widen", op, group, suffix)

for funct6, op in ((0b110100, "waddu"), (0b110101, "wadd"), (0b110110, "wsubu"), (0b110111, "wsub")):
    for suffix, syntax in (("wv", "vv"), ("wx", "vx")):
        _add(f"v{op}.{suffix}", MFUNCT3_OF[syntax], funct6, "widen_w", op, GROUP_ALU, syntax)

for funct6, op, kinds in (
    (0b111100, "wmaccu", ("vv", "vx")),
    (0b111101, "wmacc", ("vv", "vx")),
    (0b111110, "wmaccus", ("vx",)),
    (0b111111, "wmaccsu", ("vv", "vx")),
):
    for suffix in kinds:
        _add(f"v{op}.{suffix}", MFUNCT3_OF[suffix], funct6, "widen_macc", op, GROUP_MAC, "mac_" + suffix)

# custom dot product and requantize
for funct6, op in ((0b000000, "vqdot"), (0b000001, "vqdotus"), (0b000010, "vqdotu")):
    _add(f"scp.{op}.vv", 0b000, funct6, "qdot", op, GROUP_MAC, "vv", opcode=OPCODE_CUSTOM2)
    _add(f"scp.{op}.vx", 0b100, funct6, "qdot", op, GROUP_MAC, "vx", opcode=OPCODE_CUSTOM2)

VRQ_FUNCT3 = 0b001

DECODE = {}
for _entry in ENTRIES:
    DECODE.setdefault((_entry.opcode, _entry.funct3, _entry.funct6), []).append(_entry)

BY_MNEMONIC = {entry.mnemonic: entry for entry in ENTRIES}


def lookup(opcode, funct3, funct6, vs1, vs2, vm):
    for entry in DECODE.get((opcode, funct3, funct6), ()):
        if entry.vs1 is not None and entry.vs1 != vs1:
            continue
        if entry.vs2 is not None and entry.vs2 != vs2:
            continue
        if entry.vm is not None and entry.vm != vm:
            continue
        return entry
    return None


# memory encodings
WIDTH_OF_EEW = {8: 0b000, 16: 0b101, 32: 0b110, 64: 0b111}
EEW_OF_WIDTH = {code: eew for eew, code in WIDTH_OF_EEW.items()}

MOP_UNIT, MOP_INDEXED_UNORDERED, MOP_STRIDED, MOP_INDEXED_ORDERED = range(4)
LUMOP_NORMAL = 0b00000
LUMOP_WHOLE = 0b01000
LUMOP_MASK = 0b01011
LUMOP_FAULT_FIRST = 0b10000

# custom CSRs and the standard vector CSRs
CSR_VSTART = 0x008
CSR_VXSAT = 0x009
CSR_VXRM = 0x00A
CSR_VCSR = 0x00F
CSR_VL = 0xC20
CSR_VTYPE = 0xC21
CSR_VLENB = 0xC22
CSR_SCPTRAP = 0x800
CSR_SCPBUSERR = 0x801
CSR_SCPBUSADDR = 0x802
CSR_SCPRBASE = 0x810
CSR_SCPRLIMIT = 0x818
CSR_SCPRPERM = 0x820
REGION_COUNT = 8

CAUSE_ILLEGAL = 2
CAUSE_LOAD_MISALIGNED = 4
CAUSE_LOAD_ACCESS = 5
CAUSE_STORE_MISALIGNED = 6
CAUSE_STORE_ACCESS = 7
CAUSE_RQSAT = 24
CAUSE_DOTOVF = 25

SCPTRAP_RQSAT = 1 << 0
SCPTRAP_DOTOVF = 1 << 1
