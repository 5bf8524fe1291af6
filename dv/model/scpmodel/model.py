from collections import namedtuple

from . import isa, ops
from .memory import SparseMemory
from .ops import Context, ones, round_shift, signed

VLEN = 1024
VLENB = VLEN // 8
ELEN = 32
VSTART_BITS = 10
MASK32 = 0xFFFFFFFF
VTYPE_VILL = 1 << 31

# known is false when the data depends on register bytes the model cannot know
Response = namedtuple("Response", "trap cause data known", defaults=(True,))

Fields = namedtuple("Fields", "insn entry vd vs1 vs2 vm opa opb")


class Trap(Exception):
    def __init__(self, cause, tval):
        super().__init__(f"trap cause {cause} tval 0x{tval:08x}")
        self.cause = cause
        self.tval = tval


class Illegal(Trap):
    def __init__(self, insn):
        super().__init__(isa.CAUSE_ILLEGAL, insn)


def _overlaps(first, first_count, second, second_count):
    return first < second + second_count and second < first + first_count


class VectorModel:
    """Architectural state of the unit, stepped one instruction at a time in program order."""

    def __init__(self, memory=None):
        self.memory = memory if memory is not None else SparseMemory()
        self.unknown_memory = set()
        self.reset()

    # state

    def reset(self):
        self.vreg = bytearray(32 * VLENB)
        self.known = bytearray(32 * VLENB)
        self.vtype = VTYPE_VILL
        self.vl = 0
        self.vstart = 0
        self.vxrm = 0
        self.vxsat = 0
        self.scptrap = 0
        self.scpbuserr = 0
        self.scpbusaddr = 0
        self.region_base = [0] * isa.REGION_COUNT
        self.region_limit = [0] * isa.REGION_COUNT
        self.region_perm = [0] * isa.REGION_COUNT

    @property
    def vill(self):
        return bool(self.vtype & VTYPE_VILL)

    @property
    def sew(self):
        return 8 << ((self.vtype >> 3) & 7)

    @property
    def lmul8(self):
        """LMUL in eighths, so fractional settings stay integral."""
        code = self.vtype & 7
        return 8 << code if code < 4 else 1 << (code - 5)

    @property
    def vta(self):
        return bool(self.vtype & 0x40)

    @property
    def vma(self):
        return bool(self.vtype & 0x80)

    def vlmax(self, sew=None, lmul8=None):
        return VLEN * (lmul8 or self.lmul8) // (8 * (sew or self.sew))

    def set_vreg(self, reg, data, known=True):
        offset = reg * VLENB
        self.vreg[offset : offset + VLENB] = bytes(data)
        self.known[offset : offset + VLENB] = bytes([int(known)]) * VLENB

    def vreg_bytes(self, reg):
        return bytes(self.vreg[reg * VLENB : (reg + 1) * VLENB])

    def vreg_known(self, reg):
        return [bool(flag) for flag in self.known[reg * VLENB : (reg + 1) * VLENB]]

    def compare_vregs(self, actual):
        """Mismatches against 32 registers of bytes, skipping unknown bytes."""
        mismatches = []
        for reg in range(32):
            expected = self.vreg_bytes(reg)
            for index in range(VLENB):
                if self.known[reg * VLENB + index] and actual[reg][index] != expected[index]:
                    mismatches.append((reg, index, expected[index], actual[reg][index]))
        return mismatches

    def bus_error(self, write, resp, address):
        """Record an AXI error response as the testbench sees it."""
        if not self.scpbuserr & 1:
            self.scpbuserr = 1 | (int(write) << 1) | ((resp & 3) << 2)
            self.scpbusaddr = address & MASK32

    # stepping

    def step(self, insn, opa=0, opb=0):
        insn &= MASK32
        self._data_known = True
        try:
            data = self._execute(insn, opa & MASK32, opb & MASK32)
        except Trap as trap:
            return Response(True, trap.cause, trap.tval & MASK32, True)
        return Response(False, 0, (data or 0) & MASK32, self._data_known)

    def _decode_group(self, insn):
        opcode = insn & 0x7F
        funct3 = (insn >> 12) & 7
        if opcode == isa.OPCODE_OPV:
            if funct3 == isa.OPCFG:
                return isa.GROUP_CONFIG
            return self._lookup(insn).group
        if opcode == isa.OPCODE_CUSTOM2:
            if funct3 == isa.VRQ_FUNCT3:
                return isa.GROUP_RQ
            return self._lookup(insn).group
        if opcode in (isa.OPCODE_LOAD, isa.OPCODE_STORE):
            return isa.GROUP_LSU
        if opcode == isa.OPCODE_SYSTEM and funct3 != 0:
            return isa.GROUP_CSR
        raise Illegal(insn)

    def _lookup(self, insn):
        entry = isa.lookup(
            insn & 0x7F,
            (insn >> 12) & 7,
            insn >> 26,
            (insn >> 15) & 31,
            (insn >> 20) & 31,
            (insn >> 25) & 1,
        )
        if entry is None:
            raise Illegal(insn)
        return entry

    def _execute(self, insn, opa, opb):
        group = self._decode_group(insn)
        opcode = insn & 0x7F
        if group == isa.GROUP_CSR:
            return self._csr(insn, opa)
        if group == isa.GROUP_CONFIG:
            return self._config(insn, opa, opb)
        if opcode in (isa.OPCODE_LOAD, isa.OPCODE_STORE):
            return self._memory_access(insn, opa, opb)
        if group == isa.GROUP_RQ:
            return self._vrq(insn, opa)
        entry = self._lookup(insn)
        fields = Fields(
            insn, entry, (insn >> 7) & 31, (insn >> 15) & 31, (insn >> 20) & 31, (insn >> 25) & 1, opa, opb
        )
        return getattr(self, "_form_" + entry.form)(fields)

    def _done(self, data=0):
        self.vstart = 0
        return data

    # element access

    def _read(self, reg, eew, count):
        width = eew // 8
        offset = reg * VLENB
        count = min(count, (32 * VLENB - offset) // width)
        raw = self.vreg[offset : offset + count * width]
        flags = self.known[offset : offset + count * width]
        values = [int.from_bytes(raw[i * width : (i + 1) * width], "little") for i in range(count)]
        known = [all(flags[i * width : (i + 1) * width]) for i in range(count)]
        return values, known

    def _write(self, reg, eew, index, value, known=True):
        width = eew // 8
        offset = reg * VLENB + index * width
        self.vreg[offset : offset + width] = (value & ones(eew)).to_bytes(width, "little")
        self.known[offset : offset + width] = bytes([int(known)]) * width

    def _mask(self, reg, index):
        byte = reg * VLENB + index // 8
        return (self.vreg[byte] >> (index % 8)) & 1, bool(self.known[byte])

    def _active_fn(self, vm):
        """(bit, known) for each element: always active when unmasked."""
        if vm:
            return lambda i: (1, True)
        return lambda i: self._mask(0, i)

    def _write_mask_bit(self, reg, index, bit):
        byte = reg * VLENB + index // 8
        position = index % 8
        self.vreg[byte] = (self.vreg[byte] & ~(1 << position)) | ((bit & 1) << position)

    def _apply(self, vd, eew, regs, start, end, active, compute, tail=True, cut=None):
        """Write body elements [start, end) by mask policy and the tail by tail policy."""
        capacity = regs * VLENB * 8 // eew
        stop = end if cut is None else min(end, cut)
        for i in range(start, stop):
            bit, bit_known = active(i)
            if bit:
                value, known = compute(i)
                self._write(vd, eew, i, value, known and bit_known)
            elif self.vma:
                self._write(vd, eew, i, ones(eew), bit_known)
            elif not bit_known:
                self._write_unknown(vd, eew, i)
        if tail and cut is None and self.vta:
            for i in range(end, capacity):
                self._write(vd, eew, i, ones(eew))

    def _write_unknown(self, vd, eew, i):
        width = eew // 8
        offset = vd * VLENB + i * width
        self.known[offset : offset + width] = bytes(width)

    def _apply_mask(self, vd, start, end, active, compute, cut=None):
        """Mask destination: body by mask policy, tail bits up to VLEN always ones."""
        bit_known = {}
        stop = end if cut is None else min(end, cut)
        for i in range(start, stop):
            enable, enable_known = active(i)
            if enable:
                value, known = compute(i)
                known = known and enable_known
            elif self.vma:
                value, known = 1, enable_known
            elif enable_known:
                continue
            else:
                value, known = self._mask(vd, i)[0], False
            self._write_mask_bit(vd, i, value)
            bit_known[i] = known
        if cut is None:
            for i in range(end, VLEN):
                self._write_mask_bit(vd, i, 1)
                bit_known[i] = True

        # a byte is known only when each of its bits is
        for byte in {i // 8 for i in bit_known}:
            previous = bool(self.known[vd * VLENB + byte])
            flags = [bit_known.get(byte * 8 + position, previous) for position in range(8)]
            self.known[vd * VLENB + byte] = int(all(flags))

    # legality helpers

    def _need_vtype(self, f):
        if self.vill:
            raise Illegal(f.insn)

    def _regs(self, f, reg, lmul8):
        regs = max(1, lmul8 // 8)
        if lmul8 > 64 or lmul8 < 1 or reg % regs or reg + regs > 32:
            raise Illegal(f.insn)
        return regs

    def _emul8(self, f, eew):
        emul8 = eew * self.lmul8 // self.sew
        if eew * self.lmul8 % self.sew or not 1 <= emul8 <= 64:
            raise Illegal(f.insn)
        return emul8

    def _check_overlap(self, f, dst, dst_eew, dst_emul8, src, src_eew, src_emul8):
        dst_regs = max(1, dst_emul8 // 8)
        src_regs = max(1, src_emul8 // 8)
        if not _overlaps(dst, dst_regs, src, src_regs):
            return
        if dst_eew == src_eew:
            return
        if dst_eew < src_eew and dst == src:
            return
        if dst_eew > src_eew and src_emul8 >= 8 and dst + dst_regs == src + src_regs:
            return
        raise Illegal(f.insn)

    def _no_overlap(self, f, first, first_regs, second, second_regs):
        if _overlaps(first, first_regs, second, second_regs):
            raise Illegal(f.insn)

    def _masked_v0(self, f, vd):
        if not f.vm and vd == 0:
            raise Illegal(f.insn)

    def _scalar(self, f, sew):
        """Second operand of an arithmetic entry as a per-element function."""
        syntax = f.entry.syntax
        if "vs1" in syntax:
            values, known = self._read(f.vs1, sew, self._span(sew))
            return lambda i: (values[i], known[i])
        if "rs1" in syntax:
            value = f.opa & ones(sew)
            return lambda i: (value, True)
        immediate = f.vs1 if f.entry.unsigned_imm else signed(f.vs1, 5)
        value = immediate & ones(sew)
        return lambda i: (value, True)

    def _span(self, eew, emul8=None):
        """Elements held by a register group of this EEW, a whole register at least."""
        if emul8 is None:
            emul8 = self.lmul8 * eew // self.sew
        return max(1, emul8 // 8) * VLENB * 8 // eew

    def _idle(self):
        return self.vstart >= self.vl

    # configuration

    def _vtype_legal(self, value):
        if value >> 8:
            return False
        code = value & 7
        if code == 4 or (value >> 3) & 7 > 2:
            return False
        sew = 8 << ((value >> 3) & 7)
        lmul8 = 8 << code if code < 4 else 1 << (code - 5)
        return sew * 8 <= lmul8 * ELEN

    def _config(self, insn, opa, opb):
        rd = (insn >> 7) & 31
        rs1 = (insn >> 15) & 31
        if insn >> 31 == 0:
            requested = (insn >> 20) & 0x7FF
            immediate_avl = None
        elif insn >> 30 == 3:
            requested = (insn >> 20) & 0x3FF
            immediate_avl = rs1
        elif insn >> 25 == 0b1000000:
            requested = opb
            immediate_avl = None
        else:
            raise Illegal(insn)

        if not self._vtype_legal(requested):
            self.vtype = VTYPE_VILL
            self.vl = 0
            return self._done(0)

        old_vl = self.vl
        self.vtype = requested
        vlmax = self.vlmax()
        if immediate_avl is not None:
            avl = immediate_avl
        elif rs1 != 0:
            avl = opa
        elif rd != 0:
            avl = MASK32
        else:
            avl = old_vl
        self.vl = min(avl, vlmax)
        return self._done(self.vl)

    # csr access

    READ_ONLY = {isa.CSR_VL, isa.CSR_VTYPE, isa.CSR_VLENB, isa.CSR_SCPBUSADDR}

    @staticmethod
    def _all_csr_numbers():
        numbers = {
            isa.CSR_VSTART,
            isa.CSR_VXSAT,
            isa.CSR_VXRM,
            isa.CSR_VCSR,
            isa.CSR_VL,
            isa.CSR_VTYPE,
            isa.CSR_VLENB,
            isa.CSR_SCPTRAP,
            isa.CSR_SCPBUSERR,
            isa.CSR_SCPBUSADDR,
        }
        for region in range(isa.REGION_COUNT):
            numbers |= {isa.CSR_SCPRBASE + region, isa.CSR_SCPRLIMIT + region, isa.CSR_SCPRPERM + region}
        return frozenset(numbers)

    def csr_value(self, number):
        """Current value of a CSR, without side effects."""
        if number == isa.CSR_VSTART:
            return self.vstart
        if number == isa.CSR_VXSAT:
            return self.vxsat
        if number == isa.CSR_VXRM:
            return self.vxrm
        if number == isa.CSR_VCSR:
            return (self.vxrm << 1) | self.vxsat
        if number == isa.CSR_VL:
            return self.vl
        if number == isa.CSR_VTYPE:
            return self.vtype
        if number == isa.CSR_VLENB:
            return VLENB
        if number == isa.CSR_SCPTRAP:
            return self.scptrap
        if number == isa.CSR_SCPBUSERR:
            return self.scpbuserr
        if number == isa.CSR_SCPBUSADDR:
            return self.scpbusaddr
        region = number & 7
        if number & ~7 == isa.CSR_SCPRBASE:
            return self.region_base[region]
        if number & ~7 == isa.CSR_SCPRLIMIT:
            return self.region_limit[region]
        if number & ~7 == isa.CSR_SCPRPERM:
            return self.region_perm[region]
        raise KeyError(number)

    def _csr_write(self, number, value):
        if number == isa.CSR_VSTART:
            self.vstart = value & ones(VSTART_BITS)
        elif number == isa.CSR_VXSAT:
            self.vxsat = value & 1
        elif number == isa.CSR_VXRM:
            self.vxrm = value & 3
        elif number == isa.CSR_VCSR:
            self.vxsat = value & 1
            self.vxrm = (value >> 1) & 3
        elif number == isa.CSR_SCPTRAP:
            self.scptrap = value & 3
        elif number == isa.CSR_SCPBUSERR:
            if value & 1:
                self.scpbuserr = 0
        elif number & ~7 == isa.CSR_SCPRBASE:
            self.region_base[number & 7] = value & ~0x1F & MASK32
        elif number & ~7 == isa.CSR_SCPRLIMIT:
            self.region_limit[number & 7] = value & ~0x1F & MASK32
        elif number & ~7 == isa.CSR_SCPRPERM:
            self.region_perm[number & 7] = value & 3

    def _csr(self, insn, opa):
        funct3 = (insn >> 12) & 7
        number = insn >> 20
        rs1 = (insn >> 15) & 31
        if funct3 == 4 or number not in CSR_NUMBERS:
            raise Illegal(insn)
        source = rs1 if funct3 >= 5 else opa
        writes = funct3 in (1, 5) or rs1 != 0
        if writes and number in self.READ_ONLY:
            raise Illegal(insn)
        old = self.csr_value(number)
        if writes:
            kind = funct3 & 3
            if kind == 1:
                new = source
            elif kind == 2:
                new = old | source
            else:
                new = old & ~source
            self._csr_write(number, new & MASK32)
        return old

    # arithmetic forms

    def _form_arith(self, f):
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        syntax = f.entry.syntax
        self._regs(f, f.vd, lmul8)
        if "vs2" in syntax:
            self._regs(f, f.vs2, lmul8)
        if "vs1" in syntax:
            self._regs(f, f.vs1, lmul8)
        self._masked_v0(f, f.vd)
        if self._idle():
            return self._done()

        span = self._span(sew)
        regs = max(1, lmul8 // 8)
        operand = self._scalar(f, sew)
        if "vs2" in syntax:
            a_values, a_known = self._read(f.vs2, sew, span)
        else:
            a_values, a_known = [0] * span, [True] * span
        d_values, d_known = self._read(f.vd, sew, span)
        context = Context(sew, self.vxrm)
        fn = ops.SINGLE[f.entry.op]
        uses_old = f.entry.op in ("macc", "nmsac", "madd", "nmsub")

        def compute(i):
            b, b_known = operand(i)
            known = a_known[i] and b_known and (d_known[i] or not uses_old)
            return fn(context, a_values[i], b, d_values[i]), known

        self._apply(f.vd, sew, regs, self.vstart, self.vl, self._active_fn(f.vm), compute)
        if context.saturated:
            self.vxsat = 1
        return self._done()

    def _single_width(self, f, mask_dest):
        """Checks and reads a single-width form with a mask destination or a v0 operand. Returns the
        destination register count, the element count, the second operand and vs2, or None when no
        element is updated."""
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        regs = None if mask_dest else self._regs(f, f.vd, lmul8)
        for source in [f.vs2, f.vs1] if "vs1" in f.entry.syntax else [f.vs2]:
            self._regs(f, source, lmul8)
            if mask_dest:
                self._check_overlap(f, f.vd, 1, 8, source, sew, lmul8)
        if not mask_dest and f.vd == 0:
            raise Illegal(f.insn)
        if self._idle():
            return None

        span = self._span(sew)
        a_values, a_known = self._read(f.vs2, sew, span)
        return regs, span, self._scalar(f, sew), a_values, a_known

    def _form_compare(self, f):
        sources = self._single_width(f, mask_dest=True)
        if sources is None:
            return self._done()
        _, _, operand, a_values, a_known = sources
        context = Context(self.sew, self.vxrm)
        fn = ops.COMPARE[f.entry.op]

        def compute(i):
            b, b_known = operand(i)
            return int(fn(context, a_values[i], b)), a_known[i] and b_known

        self._apply_mask(f.vd, self.vstart, self.vl, self._active_fn(f.vm), compute)
        return self._done()

    def _form_carry(self, f):
        sources = self._single_width(f, mask_dest=False)
        if sources is None:
            return self._done()
        regs, _, operand, a_values, a_known = sources
        subtract = f.entry.op == "sbc"

        def compute(i):
            b, b_known = operand(i)
            carry, carry_known = self._mask(0, i)
            value = a_values[i] - b - carry if subtract else a_values[i] + b + carry
            return value, a_known[i] and b_known and carry_known

        self._apply(f.vd, self.sew, regs, self.vstart, self.vl, self._active_fn(1), compute)
        return self._done()

    def _form_mcarry(self, f):
        sources = self._single_width(f, mask_dest=True)
        if sources is None:
            return self._done()
        _, span, operand, a_values, a_known = sources
        sew = self.sew
        subtract = f.entry.op == "msbc"
        carries = [self._mask(0, i) if not f.vm else (0, True) for i in range(span)]

        def compute(i):
            b, b_known = operand(i)
            carry, carry_known = carries[i]
            if subtract:
                value = int(a_values[i] - b - carry < 0)
            else:
                value = (a_values[i] + b + carry) >> sew
            return value, a_known[i] and b_known and carry_known

        self._apply_mask(f.vd, self.vstart, self.vl, self._active_fn(1), compute)
        return self._done()

    def _form_merge(self, f):
        sources = self._single_width(f, mask_dest=False)
        if sources is None:
            return self._done()
        regs, _, operand, a_values, a_known = sources

        def compute(i):
            select, select_known = self._mask(0, i)
            b, b_known = operand(i)
            if select:
                return b, b_known and select_known
            return a_values[i], a_known[i] and select_known

        self._apply(f.vd, self.sew, regs, self.vstart, self.vl, self._active_fn(1), compute)
        return self._done()

    def _form_move_whole(self, f):
        count = f.vs1 + 1
        if f.vd % count or f.vs2 % count:
            raise Illegal(f.insn)
        eew = 8 if self.vill else self.sew
        total = count * VLENB * 8 // eew
        start = self.vstart
        if start < total:
            values, known = self._read(f.vs2, eew, total)
            for i in range(start, total):
                self._write(f.vd, eew, i, values[i], known[i])
        return self._done()

    def _form_narrow(self, f):
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        if sew * 2 > ELEN:
            raise Illegal(f.insn)
        regs = self._regs(f, f.vd, lmul8)
        self._regs(f, f.vs2, lmul8 * 2)
        self._check_overlap(f, f.vd, sew, lmul8, f.vs2, 2 * sew, 2 * lmul8)
        if "vs1" in f.entry.syntax:
            self._regs(f, f.vs1, lmul8)
        self._masked_v0(f, f.vd)
        if self._idle():
            return self._done()

        span = self._span(sew)
        operand = self._scalar(f, sew)
        a_values, a_known = self._read(f.vs2, 2 * sew, span)
        context = Context(sew, self.vxrm)
        fn = ops.NARROW[f.entry.op]

        def compute(i):
            b, b_known = operand(i)
            return fn(context, a_values[i], b), a_known[i] and b_known

        self._apply(f.vd, sew, regs, self.vstart, self.vl, self._active_fn(f.vm), compute)
        if context.saturated:
            self.vxsat = 1
        return self._done()

    def _widen_common(self, f, wide_source):
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        if sew * 2 > ELEN:
            raise Illegal(f.insn)
        regs = self._regs(f, f.vd, lmul8 * 2)
        if wide_source:
            self._regs(f, f.vs2, lmul8 * 2)
        else:
            self._regs(f, f.vs2, lmul8)
            self._check_overlap(f, f.vd, 2 * sew, 2 * lmul8, f.vs2, sew, lmul8)
        if "vs1" in f.entry.syntax:
            self._regs(f, f.vs1, lmul8)
            self._check_overlap(f, f.vd, 2 * sew, 2 * lmul8, f.vs1, sew, lmul8)
        self._masked_v0(f, f.vd)
        return regs

    def _run_widen(self, f, regs, wide_source, accumulate):
        sew = self.sew
        span = self._span(sew)
        operand = self._scalar(f, sew)
        a_values, a_known = self._read(f.vs2, 2 * sew if wide_source else sew, span)
        d_values, d_known = self._read(f.vd, 2 * sew, span)
        a_sign, b_sign, fn = ops.WIDEN[f.entry.op]
        a_width = 2 * sew if wide_source else sew

        def compute(i):
            b, b_known = operand(i)
            x = signed(a_values[i], a_width) if a_sign == "s" else a_values[i]
            y = signed(b, sew) if b_sign == "s" else b
            known = a_known[i] and b_known and (d_known[i] or not accumulate)
            return fn(x, y, d_values[i]), known

        self._apply(f.vd, 2 * sew, regs, self.vstart, self.vl, self._active_fn(f.vm), compute)
        return self._done()

    def _form_widen(self, f):
        regs = self._widen_common(f, False)
        if self._idle():
            return self._done()
        return self._run_widen(f, regs, False, False)

    def _form_widen_w(self, f):
        regs = self._widen_common(f, True)
        if self._idle():
            return self._done()
        return self._run_widen(f, regs, True, False)

    def _form_widen_macc(self, f):
        regs = self._widen_common(f, False)
        if self._idle():
            return self._done()
        return self._run_widen(f, regs, False, True)

    def _form_extend(self, f):
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        factor = f.entry.extra["factor"]
        source_eew = sew // factor
        source_lmul8 = lmul8 // factor
        if source_eew < 8 or lmul8 % factor or source_lmul8 < 1:
            raise Illegal(f.insn)
        regs = self._regs(f, f.vd, lmul8)
        self._regs(f, f.vs2, source_lmul8)
        self._check_overlap(f, f.vd, sew, lmul8, f.vs2, source_eew, source_lmul8)
        self._masked_v0(f, f.vd)
        if self._idle():
            return self._done()

        span = self._span(sew)
        values, known = self._read(f.vs2, source_eew, span)
        sign_extend = f.entry.op == "s"

        def compute(i):
            value = signed(values[i], source_eew) if sign_extend else values[i]
            return value, known[i]

        self._apply(f.vd, sew, regs, self.vstart, self.vl, self._active_fn(f.vm), compute)
        return self._done()

    # reductions

    def _reduce(self, f, wide):
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        if wide and sew * 2 > ELEN:
            raise Illegal(f.insn)
        self._regs(f, f.vs2, lmul8)
        if self.vstart:
            raise Illegal(f.insn)
        if self.vl == 0:
            return self._done()

        out_eew = 2 * sew if wide else sew
        values, known = self._read(f.vs2, sew, self._span(sew))
        start, start_known = self._read(f.vs1, out_eew, 1)
        accumulator, accumulator_known = start[0], start_known[0]
        context = Context(out_eew, self.vxrm)
        fn = ops.REDUCE[f.entry.op]
        active = self._active_fn(f.vm)
        for i in range(self.vl):
            bit, bit_known = active(i)
            if not bit_known:
                accumulator_known = False
            if not bit:
                continue
            element = values[i]
            if wide and f.entry.extra["sign"] == "s":
                element = signed(element, sew) & ones(out_eew)
            accumulator = fn(context, accumulator, element) & ones(out_eew)
            accumulator_known = accumulator_known and known[i]
        self._write(f.vd, out_eew, 0, accumulator, accumulator_known)
        if self.vta:
            for i in range(1, VLENB * 8 // out_eew):
                self._write(f.vd, out_eew, i, ones(out_eew))
        return self._done()

    def _form_reduce(self, f):
        return self._reduce(f, False)

    def _form_wreduce(self, f):
        return self._reduce(f, True)

    # permutations

    def _form_gather(self, f):
        return self._gather(f, self.sew)

    def _form_gather16(self, f):
        return self._gather(f, 16)

    def _gather(self, f, index_eew):
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        regs = self._regs(f, f.vd, lmul8)
        self._regs(f, f.vs2, lmul8)
        self._no_overlap(f, f.vd, regs, f.vs2, regs)
        indexed = "vs1" in f.entry.syntax
        if indexed:
            index_lmul8 = self._emul8(f, index_eew)
            index_regs = self._regs(f, f.vs1, index_lmul8)
            self._no_overlap(f, f.vd, regs, f.vs1, index_regs)
        self._masked_v0(f, f.vd)
        if self._idle():
            return self._done()

        vlmax = self.vlmax()
        span = self._span(sew)
        source, source_known = self._read(f.vs2, sew, span)
        if indexed:
            indices, indices_known = self._read(f.vs1, index_eew, max(span, self._span(index_eew, index_lmul8)))
        elif "rs1" in f.entry.syntax:
            indices, indices_known = [f.opa] * span, [True] * span
        else:
            indices, indices_known = [f.vs1] * span, [True] * span

        def compute(i):
            index = indices[i]
            if index >= vlmax:
                return 0, indices_known[i]
            return source[index], indices_known[i] and source_known[index]

        self._apply(f.vd, sew, regs, self.vstart, self.vl, self._active_fn(f.vm), compute)
        return self._done()

    def _slide_setup(self, f, separate):
        self._need_vtype(f)
        lmul8 = self.lmul8
        regs = self._regs(f, f.vd, lmul8)
        self._regs(f, f.vs2, lmul8)
        if separate:
            self._no_overlap(f, f.vd, regs, f.vs2, regs)
        self._masked_v0(f, f.vd)
        return regs

    def _form_slideup(self, f):
        regs = self._slide_setup(f, True)
        if self._idle():
            return self._done()
        offset = f.opa if "rs1" in f.entry.syntax else f.vs1
        source, known = self._read(f.vs2, self.sew, self._span(self.sew))
        start = max(self.vstart, offset)
        self._apply(
            f.vd, self.sew, regs, min(start, self.vl), self.vl, self._active_fn(f.vm),
            lambda i: (source[i - offset], known[i - offset]),
        )
        return self._done()

    def _form_slidedown(self, f):
        regs = self._slide_setup(f, False)
        if self._idle():
            return self._done()
        offset = f.opa if "rs1" in f.entry.syntax else f.vs1
        vlmax = self.vlmax()
        source, known = self._read(f.vs2, self.sew, self._span(self.sew))

        def compute(i):
            if i + offset < vlmax:
                return source[i + offset], known[i + offset]
            return 0, True

        self._apply(f.vd, self.sew, regs, self.vstart, self.vl, self._active_fn(f.vm), compute)
        return self._done()

    def _form_slide1up(self, f):
        regs = self._slide_setup(f, True)
        if self._idle():
            return self._done()
        source, known = self._read(f.vs2, self.sew, self._span(self.sew))
        scalar = f.opa & ones(self.sew)
        self._apply(
            f.vd, self.sew, regs, self.vstart, self.vl, self._active_fn(f.vm),
            lambda i: (scalar, True) if i == 0 else (source[i - 1], known[i - 1]),
        )
        return self._done()

    def _form_slide1down(self, f):
        regs = self._slide_setup(f, False)
        if self._idle():
            return self._done()
        source, known = self._read(f.vs2, self.sew, self._span(self.sew))
        scalar = f.opa & ones(self.sew)
        last = self.vl - 1
        self._apply(
            f.vd, self.sew, regs, self.vstart, self.vl, self._active_fn(f.vm),
            lambda i: (scalar, True) if i == last else (source[i + 1], known[i + 1]),
        )
        return self._done()

    def _form_compress(self, f):
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        regs = self._regs(f, f.vd, lmul8)
        self._regs(f, f.vs2, lmul8)
        self._no_overlap(f, f.vd, regs, f.vs2, regs)
        self._no_overlap(f, f.vd, regs, f.vs1, 1)
        if self.vstart:
            raise Illegal(f.insn)
        if self.vl == 0:
            return self._done()

        source, known = self._read(f.vs2, sew, self._span(sew))
        count = 0
        selector_known = True
        for i in range(self.vl):
            bit, bit_known = self._mask(f.vs1, i)
            selector_known = selector_known and bit_known
            if bit:
                self._write(f.vd, sew, count, source[i], known[i] and selector_known)
                count += 1
        if self.vta:
            for i in range(count, regs * VLENB * 8 // sew):
                self._write(f.vd, sew, i, ones(sew), selector_known)
        elif not selector_known:
            for i in range(count, regs * VLENB * 8 // sew):
                self._write_unknown(f.vd, sew, i)
        return self._done()

    def _form_mv_s_x(self, f):
        self._need_vtype(f)
        if self._idle():
            return self._done()
        self._apply(f.vd, self.sew, 1, self.vstart, 1, self._active_fn(1), lambda i: (f.opa, True))
        return self._done()

    def _form_mv_x_s(self, f):
        self._need_vtype(f)
        values, known = self._read(f.vs2, self.sew, 1)
        self._data_known = known[0]
        return self._done(signed(values[0], self.sew))

    # mask instructions

    def _form_cpop(self, f):
        self._need_vtype(f)
        if self.vstart:
            raise Illegal(f.insn)
        active = self._active_fn(f.vm)
        total = 0
        for i in range(self.vl):
            bit, bit_known = self._mask(f.vs2, i)
            enable, enable_known = active(i)
            self._data_known &= bit_known and enable_known
            total += bit & enable
        return self._done(total)

    def _form_first(self, f):
        self._need_vtype(f)
        if self.vstart:
            raise Illegal(f.insn)
        active = self._active_fn(f.vm)
        for i in range(self.vl):
            bit, bit_known = self._mask(f.vs2, i)
            enable, enable_known = active(i)
            self._data_known &= bit_known and enable_known
            if bit & enable:
                return self._done(i)
        return self._done(MASK32)

    def _form_set_first(self, f):
        self._need_vtype(f)
        if f.vd == f.vs2 or (not f.vm and f.vd == 0):
            raise Illegal(f.insn)
        if self.vstart:
            raise Illegal(f.insn)
        if self.vl == 0:
            return self._done()

        active = self._active_fn(f.vm)
        inputs_known = True
        results = []
        seen = False
        for i in range(self.vl):
            bit, bit_known = self._mask(f.vs2, i)
            enable, enable_known = active(i)
            inputs_known = inputs_known and bit_known and enable_known
            if not enable:
                results.append(0)
                continue
            hit = bool(bit) and not seen
            if f.entry.op == "sbf":
                results.append(int(not seen and not hit))
            elif f.entry.op == "sif":
                results.append(int(not seen))
            else:
                results.append(int(hit))
            seen = seen or hit
        self._apply_mask(f.vd, 0, self.vl, active, lambda i: (results[i], inputs_known))
        return self._done()

    def _form_iota(self, f):
        self._need_vtype(f)
        sew, lmul8 = self.sew, self.lmul8
        regs = self._regs(f, f.vd, lmul8)
        self._check_overlap(f, f.vd, sew, lmul8, f.vs2, 1, 1)
        self._masked_v0(f, f.vd)
        if self.vstart:
            raise Illegal(f.insn)
        if self.vl == 0:
            return self._done()

        active = self._active_fn(f.vm)
        prefix = []
        prefix_known = []
        total, total_known = 0, True
        for i in range(self.vl):
            prefix.append(total)
            prefix_known.append(total_known)
            bit, bit_known = self._mask(f.vs2, i)
            enable, enable_known = active(i)
            total_known = total_known and enable_known and (bit_known or not enable)
            total += bit & enable
        self._apply(f.vd, sew, regs, 0, self.vl, active, lambda i: (prefix[i], prefix_known[i]))
        return self._done()

    def _form_id(self, f):
        self._need_vtype(f)
        regs = self._regs(f, f.vd, self.lmul8)
        self._masked_v0(f, f.vd)
        if self._idle():
            return self._done()
        self._apply(f.vd, self.sew, regs, self.vstart, self.vl, self._active_fn(f.vm), lambda i: (i, True))
        return self._done()

    def _form_mask_logic(self, f):
        self._need_vtype(f)
        if self._idle():
            return self._done()
        fn = ops.MASK_LOGIC[f.entry.op]
        first = [self._mask(f.vs2, i) for i in range(self.vl)]
        second = [self._mask(f.vs1, i) for i in range(self.vl)]

        def compute(i):
            return fn(first[i][0], second[i][0]), first[i][1] and second[i][1]

        self._apply_mask(f.vd, self.vstart, self.vl, self._active_fn(1), compute)
        return self._done()

    # custom dot product

    def _form_qdot(self, f):
        self._need_vtype(f)
        if self.sew != 32:
            raise Illegal(f.insn)
        lmul8 = self.lmul8
        regs = self._regs(f, f.vd, lmul8)
        self._regs(f, f.vs2, lmul8)
        vector = "vs1" in f.entry.syntax
        if vector:
            self._regs(f, f.vs1, lmul8)
        self._masked_v0(f, f.vd)
        if self._idle():
            return self._done()

        span = self._span(32)
        a_bytes, a_known = self._read(f.vs2, 8, span * 4)
        if vector:
            b_bytes, b_known = self._read(f.vs1, 8, span * 4)
        else:
            scalar = list(f.opa.to_bytes(4, "little"))
            b_bytes, b_known = scalar * span, [True] * (span * 4)
        d_values, d_known = self._read(f.vd, 32, span)
        a_signed = f.entry.op in ("vqdot", "vqdotus")
        b_signed = f.entry.op == "vqdot"
        trap_enabled = bool(self.scptrap & isa.SCPTRAP_DOTOVF)
        active = self._active_fn(f.vm)
        overflow_at = None

        for i in range(self.vstart, self.vl):
            bit, _ = active(i)
            if not bit:
                continue
            total = signed(d_values[i], 32)
            for k in range(4):
                x = a_bytes[4 * i + k]
                y = b_bytes[4 * i + k]
                total += (signed(x, 8) if a_signed else x) * (signed(y, 8) if b_signed else y)
            if not -(1 << 31) <= total < (1 << 31) and trap_enabled:
                overflow_at = i
                break

        def compute(i):
            total = signed(d_values[i], 32)
            known = d_known[i]
            for k in range(4):
                x = a_bytes[4 * i + k]
                y = b_bytes[4 * i + k]
                known = known and a_known[4 * i + k] and b_known[4 * i + k]
                total += (signed(x, 8) if a_signed else x) * (signed(y, 8) if b_signed else y)
            return total, known

        self._apply(f.vd, 32, regs, self.vstart, self.vl, active, compute, cut=overflow_at)
        if overflow_at is not None:
            self.vstart = overflow_at
            raise Trap(isa.CAUSE_DOTOVF, 0)
        return self._done()

    # custom requantize

    def _vrq(self, insn, opa):
        f = Fields(insn, None, (insn >> 7) & 31, (insn >> 15) & 31, (insn >> 20) & 31, (insn >> 25) & 1, opa, 0)
        if insn >> 26 & 1:
            raise Illegal(insn)
        self._need_vtype(f)
        if self.sew != 32:
            raise Illegal(insn)
        lmul8 = self.lmul8
        source_regs = self._regs(f, f.vs2, lmul8)
        self._regs(f, f.vs1, lmul8)
        self._regs(f, f.vs1 + source_regs, lmul8)
        out_lmul8 = lmul8 // 4
        out_regs = self._regs(f, f.vd, out_lmul8)
        self._check_overlap(f, f.vd, 8, out_lmul8, f.vs2, 32, lmul8)
        self._no_overlap(f, f.vd, out_regs, f.vs1, 2 * source_regs)
        self._masked_v0(f, f.vd)
        if self._idle():
            return self._done()

        span = self._span(32)
        values, values_known = self._read(f.vs2, 32, span)
        multipliers, multipliers_known = self._read(f.vs1, 32, span)
        shifts, shifts_known = self._read(f.vs1 + source_regs, 32, span)
        zero_point = signed(opa, 32)
        trap_enabled = bool(self.scptrap & isa.SCPTRAP_RQSAT)
        active = self._active_fn(f.vm)
        results = {}
        saturated_any = False
        trap_at = None

        for i in range(self.vstart, self.vl):
            bit, _ = active(i)
            if not bit:
                continue
            value, saturated = requantize(values[i], multipliers[i], shifts[i], zero_point, self.vxrm)
            results[i] = value
            if saturated:
                if trap_enabled:
                    trap_at = i
                    break
                saturated_any = True

        def compute(i):
            return results[i], values_known[i] and multipliers_known[i] and shifts_known[i]

        self._apply(f.vd, 8, out_regs, self.vstart, self.vl, active, compute, cut=trap_at)
        if trap_at is not None:
            self.vstart = trap_at
            raise Trap(isa.CAUSE_RQSAT, 0)
        if saturated_any:
            self.vxsat = 1
        return self._done()

    # memory

    def _region_allows(self, address, size, write):
        last = address + size - 1
        for region in range(isa.REGION_COUNT):
            if not self.region_perm[region] >> int(write) & 1:
                continue
            if self.region_base[region] <= address and last <= self.region_limit[region] | 0x1F:
                return True
        return False

    def _element_fault(self, address, size, write):
        if (address & MASK32) % size:
            return isa.CAUSE_STORE_MISALIGNED if write else isa.CAUSE_LOAD_MISALIGNED
        if address < 0 or address + size > 1 << 32:
            return isa.CAUSE_STORE_ACCESS if write else isa.CAUSE_LOAD_ACCESS
        if not self._region_allows(address, size, write):
            return isa.CAUSE_STORE_ACCESS if write else isa.CAUSE_LOAD_ACCESS
        return None

    def _memory_access(self, insn, opa, opb):
        f = Fields(insn, None, (insn >> 7) & 31, (insn >> 15) & 31, (insn >> 20) & 31, (insn >> 25) & 1, opa, opb)
        store = (insn & 0x7F) == isa.OPCODE_STORE
        width = (insn >> 12) & 7
        mew = (insn >> 28) & 1
        mop = (insn >> 26) & 3
        nf = (insn >> 29) + 1
        lumop = f.vs2
        if width not in isa.EEW_OF_WIDTH or mew:
            raise Illegal(insn)
        eew = isa.EEW_OF_WIDTH[width]
        if eew > ELEN:
            raise Illegal(insn)

        if mop == isa.MOP_UNIT and lumop == isa.LUMOP_WHOLE:
            return self._whole_register(f, store, eew, nf)
        self._need_vtype(f)
        if mop == isa.MOP_UNIT and lumop == isa.LUMOP_MASK:
            if nf != 1 or eew != 8 or not f.vm:
                raise Illegal(insn)
            return self._mask_memory(f, store)
        if mop == isa.MOP_UNIT and lumop not in (isa.LUMOP_NORMAL, isa.LUMOP_FAULT_FIRST):
            raise Illegal(insn)
        fault_first = mop == isa.MOP_UNIT and lumop == isa.LUMOP_FAULT_FIRST
        if fault_first and store:
            raise Illegal(insn)

        indexed = mop in (isa.MOP_INDEXED_UNORDERED, isa.MOP_INDEXED_ORDERED)
        if indexed:
            data_eew, data_lmul8 = self.sew, self.lmul8
            index_lmul8 = self._emul8(f, eew)
            index_regs = self._regs(f, f.vs2, index_lmul8)
        else:
            data_eew, data_lmul8 = eew, self._emul8(f, eew)
        data_regs = self._regs(f, f.vd, data_lmul8)
        if nf * data_regs > 8 or f.vd + nf * data_regs > 32:
            raise Illegal(insn)
        if not store:
            self._masked_v0(f, f.vd)
            if indexed:
                if nf > 1:
                    self._no_overlap(f, f.vd, nf * data_regs, f.vs2, index_regs)
                else:
                    self._check_overlap(f, f.vd, data_eew, data_lmul8, f.vs2, eew, index_lmul8)
        if self._idle():
            return self._done()

        size = data_eew // 8
        span = self._span(data_eew, data_lmul8)
        if indexed:
            offsets, _ = self._read(f.vs2, eew, max(span, self._span(eew, index_lmul8)))

        # element addresses are not wrapped, so one outside 0 .. 2^32 - 1 faults
        def address(i, field):
            if mop == isa.MOP_UNIT:
                return opa + (i * nf + field) * size
            if mop == isa.MOP_STRIDED:
                return opa + i * signed(opb, 32) + field * size
            return opa + offsets[i] + field * size

        return self._element_loop(f, store, data_eew, data_regs, nf, address, fault_first, self.vl)

    def _element_loop(self, f, store, eew, regs, nf, address, fault_first, end, masked=True):
        size = eew // 8
        active = self._active_fn(f.vm if masked else 1)
        loaded = {}
        fault = None
        if store:
            sources = [self._read(f.vd + field * regs, eew, end) for field in range(nf)]
        for i in range(self.vstart, end):
            bit, _ = active(i)
            if not bit:
                continue
            for field in range(nf):
                cause = self._element_fault(address(i, field), size, store)
                if cause is not None:
                    fault = (i, cause, address(i, field) & MASK32)
                    break
            if fault:
                break
            for field in range(nf):
                where = address(i, field)
                if store:
                    values, known = sources[field]
                    self._store(where, values[i].to_bytes(size, "little"), known[i])
                else:
                    loaded[(i, field)] = self._load(where, size)

        cut = None
        if fault is not None:
            index, cause, where = fault
            if fault_first and index > 0:
                self.vl = index
                end = index
            else:
                cut = index

        if not store:
            for field in range(nf):
                self._apply(
                    f.vd + field * regs, eew, regs, self.vstart, end, active,
                    lambda i, field=field: loaded[(i, field)], tail=masked, cut=cut,
                )
        if cut is not None:
            self.vstart = cut
            raise Trap(cause, where)
        return self._done()

    def _load(self, address, size):
        data = self.memory.read(address, size)
        known = not any((address + k) & MASK32 in self.unknown_memory for k in range(size))
        return int.from_bytes(data, "little"), known

    def _store(self, address, data, known):
        self.memory.write(address, data)
        for k in range(len(data)):
            if known:
                self.unknown_memory.discard((address + k) & MASK32)
            else:
                self.unknown_memory.add((address + k) & MASK32)

    def _whole_register(self, f, store, eew, count):
        if count not in (1, 2, 4, 8) or not f.vm or f.vd % count:
            raise Illegal(f.insn)
        if store and eew != 8:
            raise Illegal(f.insn)
        total = count * VLENB * 8 // eew
        if self.vstart >= total:
            return self._done()
        size = eew // 8

        def address(i, field):
            return f.opa + i * size

        whole = Fields(f.insn, None, f.vd, f.vs1, f.vs2, 1, f.opa, f.opb)
        return self._element_loop(whole, store, eew, count, 1, address, False, total, masked=False)

    def _mask_memory(self, f, store):
        total = (self.vl + 7) // 8
        if self.vstart >= total:
            return self._done()

        def address(i, field):
            return f.opa + i

        result = self._element_loop(f, store, 8, 1, 1, address, False, total, masked=False)
        if not store:
            for i in range(total, VLENB):
                self._write(f.vd, 8, i, 0xFF)
        return result


def requantize(value, multiplier, shift, zero_point, vxrm):
    """Exact result of the five-instruction sequence for one element, and whether any step saturated."""
    saturated = False
    product = round_shift(signed(value, 32) * signed(multiplier, 32), 31, vxrm)
    step, hit = ops.clip_signed(product, 32)
    saturated |= hit
    step = round_shift(step, shift & 31, vxrm)
    step, hit = ops.clip_signed(step + zero_point, 32)
    saturated |= hit
    step, hit = ops.clip_signed(step, 16)
    saturated |= hit
    step, hit = ops.clip_signed(step, 8)
    saturated |= hit
    return step & 0xFF, saturated


CSR_NUMBERS = VectorModel._all_csr_numbers()
