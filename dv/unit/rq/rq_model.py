"""Reference of scp.vrq as the five-instruction sequence it replaces, on plain integers."""

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1

RNU, RNE, RDN, ROD = 0, 1, 2, 3
CAUSE_RQ_SAT = 24


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def round_increment(value, shift, vxrm):
    """The rounding increment r of the vector specification, section 3.8, for value >> shift."""
    if shift == 0:
        return 0
    bit = lambda n: (value >> n) & 1
    dropped = value & ((1 << shift) - 1)
    if vxrm == RNU:
        return bit(shift - 1)
    if vxrm == RNE:
        below_half = value & ((1 << (shift - 1)) - 1)
        return bit(shift - 1) & int(below_half != 0 or bit(shift) == 1)
    if vxrm == RDN:
        return 0
    return int(bit(shift) == 0 and dropped != 0)


def clip(value, bits):
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    if value < low:
        return low, True
    if value > high:
        return high, True
    return value, False


def vsmul(a, b, vxrm):
    product = a * b
    result = (product >> 31) + round_increment(product, 31, vxrm)
    return clip(result, 32)


def vssra(a, shift, vxrm):
    shift &= 31
    return (a >> shift) + round_increment(a, shift, vxrm), False


def vsadd(a, b):
    return clip(a + b, 32)


def vnclip_zero_shift(a, bits):
    return clip(a, bits)


def requantize(acc, multiplier, shift, zero_point, vxrm):
    """One element: returns the int8 result and whether any of the five steps saturated."""
    a, sat_mul = vsmul(signed(acc, 32), signed(multiplier, 32), vxrm)
    b, _ = vssra(a, shift, vxrm)
    c, sat_add = vsadd(b, signed(zero_point, 32))
    d, sat_16 = vnclip_zero_shift(c, 16)
    e, sat_8 = vnclip_zero_shift(d, 8)
    return e & 0xFF, sat_mul or sat_add or sat_16 or sat_8


def element_of(register_bytes, index, width):
    """Element `index` of a little-endian byte string read as elements of `width` bytes."""
    return int.from_bytes(register_bytes[index * width:(index + 1) * width], "little")


def run_vrq(insn, regs):
    """Destination bytes, vxsat and trap element (or None) of one scp.vrq.

    insn holds vl, vstart, vm, vta, vma, vxrm, trap_enable, zero_point and the
    register groups as lists of register numbers; regs maps a register number to 128 bytes.
    """
    group = lambda numbers: b"".join(regs[n] for n in numbers)
    acc = group(insn["vs2"])
    mul = group(insn["vs1"])
    shifts = group(insn["vs3"])
    old = bytearray(group(insn["vd_old"]))
    mask = regs[insn["v0"]]
    vl, vstart = insn["vl"], insn["vstart"]
    dest = bytearray(old)

    trap = None
    vxsat = False
    for i in range(len(dest)):
        if i < vstart:
            continue
        if i >= vl:
            if insn["vta"]:
                dest[i] = 0xFF
            continue
        if not insn["vm"] and not (mask[i // 8] >> (i % 8)) & 1:
            if insn["vma"]:
                dest[i] = 0xFF
            continue
        value, sat = requantize(element_of(acc, i, 4), element_of(mul, i, 4),
                                element_of(shifts, i, 4), insn["zero_point"], insn["vxrm"])
        if sat and insn["trap_enable"] and trap is None:
            trap = i
        vxsat = vxsat or sat
        dest[i] = value

    if trap is not None:
        # elements from the first offender on keep their old values, whatever their class
        dest[trap:] = old[trap:]
    if insn["trap_enable"]:
        vxsat = False
    return bytes(dest), vxsat, trap
