def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def ones(bits):
    return (1 << bits) - 1


def round_shift(value, shift, vxrm):
    """Shift right by `shift` and add the vxrm rounding increment."""
    if shift == 0:
        return value
    half = (value >> (shift - 1)) & 1
    lower = value & ((1 << (shift - 1)) - 1)
    lsb = (value >> shift) & 1
    if vxrm == 0:
        increment = half
    elif vxrm == 1:
        increment = half & int(lower != 0 or lsb == 1)
    elif vxrm == 2:
        increment = 0
    else:
        increment = int(lsb == 0 and (half != 0 or lower != 0))
    return (value >> shift) + increment


def clip_signed(value, bits):
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def clip_unsigned(value, bits):
    if value > ones(bits):
        return ones(bits), True
    if value < 0:
        return 0, True
    return value, False


class Context:
    """Per-instruction element context: width, rounding mode, saturation."""

    def __init__(self, sew, vxrm):
        self.sew = sew
        self.vxrm = vxrm
        self.saturated = False

    def s(self, value):
        return signed(value, self.sew)

    def sat_signed(self, value, bits=None):
        result, hit = clip_signed(value, bits or self.sew)
        self.saturated |= hit
        return result

    def sat_unsigned(self, value, bits=None):
        result, hit = clip_unsigned(value, bits or self.sew)
        self.saturated |= hit
        return result


# single-width ops: fn(c, a, b, d) with a = vs2, b = vs1/rs1/imm, d = old vd

def _divu(c, a, b, d):
    return ones(c.sew) if b == 0 else a // b


def _div(c, a, b, d):
    x, y = c.s(a), c.s(b)
    if y == 0:
        return -1
    if x == -(1 << (c.sew - 1)) and y == -1:
        return x
    q = abs(x) // abs(y)
    return -q if (x < 0) != (y < 0) else q


def _remu(c, a, b, d):
    return a if b == 0 else a % b


def _rem(c, a, b, d):
    x, y = c.s(a), c.s(b)
    if y == 0:
        return x
    if x == -(1 << (c.sew - 1)) and y == -1:
        return 0
    r = abs(x) % abs(y)
    return -r if x < 0 else r


def _shift_mask(c):
    return c.sew - 1


def _vsmul(c, a, b, d):
    product = c.s(a) * c.s(b)
    return c.sat_signed(round_shift(product, c.sew - 1, c.vxrm))


SINGLE = {
    "add": lambda c, a, b, d: a + b,
    "sub": lambda c, a, b, d: a - b,
    "rsub": lambda c, a, b, d: b - a,
    "minu": lambda c, a, b, d: min(a, b),
    "min": lambda c, a, b, d: min(c.s(a), c.s(b)),
    "maxu": lambda c, a, b, d: max(a, b),
    "max": lambda c, a, b, d: max(c.s(a), c.s(b)),
    "and": lambda c, a, b, d: a & b,
    "or": lambda c, a, b, d: a | b,
    "xor": lambda c, a, b, d: a ^ b,
    "sll": lambda c, a, b, d: a << (b & _shift_mask(c)),
    "srl": lambda c, a, b, d: a >> (b & _shift_mask(c)),
    "sra": lambda c, a, b, d: c.s(a) >> (b & _shift_mask(c)),
    "saddu": lambda c, a, b, d: c.sat_unsigned(a + b),
    "sadd": lambda c, a, b, d: c.sat_signed(c.s(a) + c.s(b)),
    "ssubu": lambda c, a, b, d: c.sat_unsigned(a - b),
    "ssub": lambda c, a, b, d: c.sat_signed(c.s(a) - c.s(b)),
    "aaddu": lambda c, a, b, d: round_shift(a + b, 1, c.vxrm),
    "aadd": lambda c, a, b, d: round_shift(c.s(a) + c.s(b), 1, c.vxrm),
    "asubu": lambda c, a, b, d: round_shift(a - b, 1, c.vxrm),
    "asub": lambda c, a, b, d: round_shift(c.s(a) - c.s(b), 1, c.vxrm),
    "ssrl": lambda c, a, b, d: round_shift(a, b & _shift_mask(c), c.vxrm),
    "ssra": lambda c, a, b, d: round_shift(c.s(a), b & _shift_mask(c), c.vxrm),
    "smul": _vsmul,
    "mul": lambda c, a, b, d: a * b,
    "mulh": lambda c, a, b, d: (c.s(a) * c.s(b)) >> c.sew,
    "mulhu": lambda c, a, b, d: (a * b) >> c.sew,
    "mulhsu": lambda c, a, b, d: (c.s(a) * b) >> c.sew,
    "divu": _divu,
    "div": _div,
    "remu": _remu,
    "rem": _rem,
    "macc": lambda c, a, b, d: b * a + d,
    "nmsac": lambda c, a, b, d: -(b * a) + d,
    "madd": lambda c, a, b, d: b * d + a,
    "nmsub": lambda c, a, b, d: -(b * d) + a,
    "mv": lambda c, a, b, d: b,
}

COMPARE = {
    "seq": lambda c, a, b: a == b,
    "sne": lambda c, a, b: a != b,
    "sltu": lambda c, a, b: a < b,
    "slt": lambda c, a, b: c.s(a) < c.s(b),
    "sleu": lambda c, a, b: a <= b,
    "sle": lambda c, a, b: c.s(a) <= c.s(b),
    "sgtu": lambda c, a, b: a > b,
    "sgt": lambda c, a, b: c.s(a) > c.s(b),
}

# widening ops: (signedness of vs2, signedness of vs1/rs1, fn(x, y, d))
WIDEN = {
    "waddu": ("u", "u", lambda x, y, d: x + y),
    "wadd": ("s", "s", lambda x, y, d: x + y),
    "wsubu": ("u", "u", lambda x, y, d: x - y),
    "wsub": ("s", "s", lambda x, y, d: x - y),
    "wmulu": ("u", "u", lambda x, y, d: x * y),
    "wmul": ("s", "s", lambda x, y, d: x * y),
    "wmulsu": ("s", "u", lambda x, y, d: x * y),
    "wmaccu": ("u", "u", lambda x, y, d: x * y + d),
    "wmacc": ("s", "s", lambda x, y, d: x * y + d),
    "wmaccsu": ("u", "s", lambda x, y, d: x * y + d),
    "wmaccus": ("s", "u", lambda x, y, d: x * y + d),
}


def _nclipu(c, a, b):
    return c.sat_unsigned(round_shift(a, b & (2 * c.sew - 1), c.vxrm))


def _nclip(c, a, b):
    return c.sat_signed(round_shift(signed(a, 2 * c.sew), b & (2 * c.sew - 1), c.vxrm))


# narrowing ops: fn(c, a, b) with a the 2*SEW source
NARROW = {
    "nsrl": lambda c, a, b: a >> (b & (2 * c.sew - 1)),
    "nsra": lambda c, a, b: signed(a, 2 * c.sew) >> (b & (2 * c.sew - 1)),
    "nclipu": _nclipu,
    "nclip": _nclip,
}

# reductions: (fn over the accumulator, signed view)
REDUCE = {
    "redsum": lambda c, x, y: x + y,
    "redand": lambda c, x, y: x & y,
    "redor": lambda c, x, y: x | y,
    "redxor": lambda c, x, y: x ^ y,
    "redminu": lambda c, x, y: min(x, y),
    "redmin": lambda c, x, y: x if c.s(x) <= c.s(y) else y,
    "redmaxu": lambda c, x, y: max(x, y),
    "redmax": lambda c, x, y: x if c.s(x) >= c.s(y) else y,
}

MASK_LOGIC = {
    "mandn": lambda a, b: a & (1 - b),
    "mand": lambda a, b: a & b,
    "mor": lambda a, b: a | b,
    "mxor": lambda a, b: a ^ b,
    "morn": lambda a, b: a | (1 - b),
    "mnand": lambda a, b: 1 - (a & b),
    "mnor": lambda a, b: 1 - (a | b),
    "mxnor": lambda a, b: 1 - (a ^ b),
}
