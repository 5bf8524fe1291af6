MASK32 = 0xFFFFFFFF

UNIT_CSRS = frozenset(
    [0x008, 0x009, 0x00A, 0x00F, 0xC20, 0xC21, 0xC22, 0x800, 0x801, 0x802]
    + list(range(0x810, 0x828))
)

CSR_MSTATUS = 0x300
CSR_MTVEC = 0x305
CSR_MSCRATCH = 0x340
CSR_MEPC = 0x341
CSR_MCAUSE = 0x342
CSR_MTVAL = 0x343

SYS_WRITE = 64
SYS_EXIT = 93


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def signed(value):
    return sext(value, 32)


def field(insn, high, low):
    return (insn >> low) & ((1 << (high - low + 1)) - 1)


class VectorInsn:
    """Decoded view of an instruction that goes to the unit."""

    def __init__(self, insn):
        self.insn = insn
        self.opcode = insn & 0x7F
        self.rd = field(insn, 11, 7)
        self.funct3 = field(insn, 14, 12)
        self.rs1 = field(insn, 19, 15)
        self.rs2 = field(insn, 24, 20)
        self.rs3 = field(insn, 31, 27)
        self.uses = self._scalar_sources()
        self.writes_rd = self._writes_scalar() and self.rd != 0
        self.is_memory = self.opcode in (0x07, 0x27)
        self.is_csr = self.opcode == 0x73

    def _scalar_sources(self):
        op, f3, insn = self.opcode, self.funct3, self.insn
        if op == 0x57:
            if f3 == 7:
                if insn >> 31 == 0:
                    return {self.rs1}
                if field(insn, 31, 30) == 3:
                    return set()
                return {self.rs1, self.rs2}
            if f3 in (4, 6):
                return {self.rs1}
            return set()
        if op in (0x07, 0x27):
            mop = field(insn, 27, 26)
            return {self.rs1, self.rs2} if mop == 2 else {self.rs1}
        if op == 0x5B:
            if f3 == 1:
                return {self.rs3}
            if f3 == 4:
                return {self.rs1}
            return set()
        if op == 0x73:
            return {self.rs1} if f3 in (1, 2, 3) else set()
        return set()

    def _writes_scalar(self):
        op, f3 = self.opcode, self.funct3
        if op == 0x73:
            return True
        if op == 0x57 and f3 == 7:
            return True
        if op == 0x57 and f3 == 2 and field(self.insn, 31, 26) == 0x10:
            return self.rs1 in (0, 0x10, 0x11)
        return False

    def operands(self, xreg):
        opa_register = self.rs3 if (self.opcode == 0x5B and self.funct3 == 1) else self.rs1
        return xreg[opa_register], xreg[self.rs2]


def goes_to_unit(insn):
    opcode = insn & 0x7F
    funct3 = field(insn, 14, 12)
    if opcode == 0x57 or opcode == 0x5B:
        return True
    if opcode in (0x07, 0x27):
        return funct3 in (0, 5, 6, 7)
    if opcode == 0x73 and funct3 not in (0, 4):
        return field(insn, 31, 20) in UNIT_CSRS
    return False


class ExitProgram(Exception):
    pass


class ScalarTrap(Exception):
    pass


class Rv32Iss:
    """Scalar state and execution of every instruction that stays in the core."""

    def __init__(self, memory, entry):
        self.memory = memory
        self.x = [0] * 32
        self.pc = entry
        self.csr = {CSR_MSTATUS: 0, CSR_MTVEC: 0, CSR_MSCRATCH: 0, CSR_MEPC: 0, CSR_MCAUSE: 0, CSR_MTVAL: 0}
        self.stdout = bytearray()
        self.exit_code = None
        self.retired = 0
        self.traps = []

    def fetch(self):
        return int.from_bytes(self.memory.read(self.pc, 4), "little")

    def set_x(self, index, value):
        if index:
            self.x[index] = value & MASK32

    def load(self, address, size, is_signed):
        value = int.from_bytes(self.memory.read(address & MASK32, size), "little")
        return sext(value, size * 8) & MASK32 if is_signed else value

    def store(self, address, size, value):
        self.memory.write(address & MASK32, (value & ((1 << (8 * size)) - 1)).to_bytes(size, "little"))

    def take_trap(self, cause, tval, epc):
        self.traps.append((epc, cause, tval))
        self.csr[CSR_MEPC] = epc
        self.csr[CSR_MCAUSE] = cause
        self.csr[CSR_MTVAL] = tval & MASK32
        if self.csr[CSR_MTVEC] == 0:
            raise ScalarTrap(f"trap cause {cause} tval {tval:#x} at pc {epc:#x} with mtvec unset")
        self.pc = self.csr[CSR_MTVEC] & ~3

    @staticmethod
    def is_memory_access(insn):
        return insn & 0x7F in (0x03, 0x23) or insn == 0x00000073

    def execute(self, insn):
        """Run one scalar instruction at pc."""
        x = self.x
        opcode = insn & 0x7F
        rd = field(insn, 11, 7)
        funct3 = field(insn, 14, 12)
        rs1 = field(insn, 19, 15)
        rs2 = field(insn, 24, 20)
        funct7 = field(insn, 31, 25)
        imm_i = sext(insn >> 20, 12)
        imm_s = sext((field(insn, 31, 25) << 5) | field(insn, 11, 7), 12)
        imm_b = sext(
            (field(insn, 31, 31) << 12) | (field(insn, 7, 7) << 11) | (field(insn, 30, 25) << 5) | (field(insn, 11, 8) << 1),
            13,
        )
        imm_u = insn & 0xFFFFF000
        imm_j = sext(
            (field(insn, 31, 31) << 20) | (field(insn, 19, 12) << 12) | (field(insn, 20, 20) << 11) | (field(insn, 30, 21) << 1),
            21,
        )
        next_pc = self.pc + 4
        a, b = x[rs1], x[rs2]

        if opcode == 0x37:
            self.set_x(rd, imm_u)
        elif opcode == 0x17:
            self.set_x(rd, self.pc + imm_u)
        elif opcode == 0x6F:
            self.set_x(rd, next_pc)
            next_pc = self.pc + imm_j
        elif opcode == 0x67:
            target = (a + imm_i) & ~1
            self.set_x(rd, next_pc)
            next_pc = target
        elif opcode == 0x63:
            taken = {
                0: a == b,
                1: a != b,
                4: signed(a) < signed(b),
                5: signed(a) >= signed(b),
                6: a < b,
                7: a >= b,
            }.get(funct3)
            if taken is None:
                return self.illegal(insn)
            if taken:
                next_pc = self.pc + imm_b
        elif opcode == 0x03:
            size, is_signed = {0: (1, True), 1: (2, True), 2: (4, True), 4: (1, False), 5: (2, False)}.get(funct3, (0, 0))
            if not size:
                return self.illegal(insn)
            self.set_x(rd, self.load(a + imm_i, size, is_signed))
        elif opcode == 0x23:
            size = {0: 1, 1: 2, 2: 4}.get(funct3)
            if size is None:
                return self.illegal(insn)
            self.store(a + imm_s, size, b)
        elif opcode == 0x13:
            shamt = rs2
            if funct3 == 0:
                value = a + imm_i
            elif funct3 == 2:
                value = int(signed(a) < imm_i)
            elif funct3 == 3:
                value = int(a < (imm_i & MASK32))
            elif funct3 == 4:
                value = a ^ (imm_i & MASK32)
            elif funct3 == 6:
                value = a | (imm_i & MASK32)
            elif funct3 == 7:
                value = a & (imm_i & MASK32)
            elif funct3 == 1:
                value = a << shamt
            else:
                value = (signed(a) >> shamt) if funct7 & 0x20 else (a >> shamt)
            self.set_x(rd, value)
        elif opcode == 0x33:
            if funct7 == 1:
                value = self.muldiv(funct3, a, b)
            else:
                value = {
                    0: (a - b) if funct7 & 0x20 else (a + b),
                    1: a << (b & 31),
                    2: int(signed(a) < signed(b)),
                    3: int(a < b),
                    4: a ^ b,
                    5: (signed(a) >> (b & 31)) if funct7 & 0x20 else (a >> (b & 31)),
                    6: a | b,
                    7: a & b,
                }[funct3]
            self.set_x(rd, value)
        elif opcode == 0x0F:
            pass
        elif opcode == 0x73:
            if funct3 == 0:
                return self.system(insn)
            return self.machine_csr(insn, rd, funct3, rs1)
        else:
            return self.illegal(insn)

        self.pc = next_pc & MASK32
        self.retired += 1

    @staticmethod
    def muldiv(funct3, a, b):
        sa, sb = signed(a), signed(b)
        if funct3 == 0:
            return sa * sb
        if funct3 == 1:
            return (sa * sb) >> 32
        if funct3 == 2:
            return (sa * b) >> 32
        if funct3 == 3:
            return (a * b) >> 32
        if funct3 == 4:
            if b == 0:
                return MASK32
            if sa == -(1 << 31) and sb == -1:
                return a
            quotient = abs(sa) // abs(sb)
            return -quotient if (sa < 0) != (sb < 0) else quotient
        if funct3 == 5:
            return MASK32 if b == 0 else a // b
        if funct3 == 6:
            if b == 0:
                return a
            if sa == -(1 << 31) and sb == -1:
                return 0
            remainder = abs(sa) % abs(sb)
            return -remainder if sa < 0 else remainder
        return a if b == 0 else a % b

    def illegal(self, insn):
        self.take_trap(2, insn, self.pc)

    def system(self, insn):
        if insn == 0x00000073:
            number = self.x[17]
            if number == SYS_EXIT:
                self.exit_code = self.x[10]
                raise ExitProgram()
            if number == SYS_WRITE:
                self.stdout += self.memory.read(self.x[11], self.x[12])
                self.x[10] = self.x[12]
            else:
                self.x[10] = (-38) & MASK32
            self.pc += 4
            self.retired += 1
        elif insn == 0x30200073:
            self.pc = self.csr[CSR_MEPC]
            self.retired += 1
        elif insn == 0x00100073:
            self.take_trap(3, 0, self.pc)
        else:
            self.illegal(insn)

    def machine_csr(self, insn, rd, funct3, rs1):
        number = field(insn, 31, 20)
        if number not in self.csr:
            return self.illegal(insn)
        old = self.csr[number]
        source = rs1 if funct3 & 4 else self.x[rs1]
        kind = funct3 & 3
        if kind == 1:
            new = source
        elif kind == 2:
            new = old | source
        else:
            new = old & ~source
        if kind == 1 or rs1 != 0:
            self.csr[number] = new & MASK32
        self.set_x(rd, old)
        self.pc += 4
        self.retired += 1
