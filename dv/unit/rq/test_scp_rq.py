import random
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
BUILD = ROOT / "build" / "unit" / "rq"
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent))

from bench import build_and_run  # noqa: E402
from rq_model import INT32_MAX, INT32_MIN, RDN, RNE, RNU, ROD, run_vrq  # noqa: E402

SOURCES = ["rtl/scp_pkg.sv", "rtl/scp_unit_pkg.sv", "rtl/scp_rq_pkg.sv", "rtl/scp_mask_elem.sv", "rtl/scp_rq_mul.sv",
           "rtl/scp_rq_sum.sv", "rtl/scp_rq_clip.sv", "rtl/scp_unit_store.sv", "rtl/scp_unit_operands.sv",
           "rtl/scp_rq_queue.sv", "rtl/scp_perm_wbuf.sv", "rtl/scp_rq.sv",
           "dv/unit/rq/tb_scp_rq.sv"]
NPHYS = 48
REG_BYTES = 128
EG_BYTES = 32
TAGS = 64
RANDOM_BATCHES = 160
SEED_STIMULUS = "rq-unit-stimulus"
SEED_SIMULATOR = 13

# targets of the specification
CHAIN_TARGET = 9
# one input eg per cycle: two back-to-back LMUL 4 instructions over 32 input egs
THROUGHPUT_CYCLES = 32 + 12


def tag_older(a, b):
    return ((a - b) % TAGS) >> 5 == 1


def u32(value):
    return value & 0xFFFFFFFF


class Batch:
    def __init__(self, rng, name, **knobs):
        self.rng = rng
        self.name = name
        self.write_percent = knobs.get("write_percent", 100)
        self.read_percent = knobs.get("read_percent", 100)
        self.produce_percent = knobs.get("produce_percent", 100)
        self.produce_delay = knobs.get("produce_delay", 0)
        self.kill_delay = knobs.get("kill_delay", -1)
        self.kill_tag = knobs.get("kill_tag", 0)
        self.trap_kill_delay = knobs.get("trap_kill_delay", 1)
        self.reset_delay = knobs.get("reset_delay", -1)
        self.regs = {}
        self.ready = {}
        self.insns = []
        self.produce = []
        self.pool = list(range(NPHYS))
        rng.shuffle(self.pool)
        self.next_tag = knobs.get("first_tag", rng.randrange(TAGS))

    def take(self, count):
        taken = self.pool[:count]
        del self.pool[:count]
        for reg in taken:
            self.regs[reg] = bytearray(self.rng.randbytes(REG_BYTES))
            self.ready[reg] = 0xF
        return taken

    def fill(self, regs, element):
        data = b"".join(u32(element(i)).to_bytes(4, "little") for i in range(len(regs) * 32))
        for n, reg in enumerate(regs):
            self.regs[reg] = bytearray(data[n * REG_BYTES:(n + 1) * REG_BYTES])

    def add(self, lmul=4, vl=None, vstart=0, vm=1, vta=1, vma=1, vxrm=RNU, trap_enable=0,
            zero_point=0, acc=None, mul=None, shift=None, v0=None, delay=0, share=None,
            old=None):
        rng = self.rng
        nreg_vd = 2 if lmul == 8 else 1
        vlmax = 32 * lmul
        vl = vlmax if vl is None else vl
        insn = dict(lmul=lmul, vl=vl, vstart=vstart, vm=vm, vta=vta, vma=vma, vxrm=vxrm,
                    trap_enable=trap_enable, zero_point=u32(zero_point), delay=delay,
                    tag=self.next_tag % TAGS)
        self.next_tag += 1
        insn["vd"] = self.take(nreg_vd)
        for reg in insn["vd"]:
            self.ready[reg] = 0
        if share is not None:
            for key in ("vs1", "vs2", "vs3", "v0", "vd_old"):
                insn[key] = share[key]
        else:
            insn["vs2"] = self.take(lmul)
            insn["vs1"] = self.take(lmul)
            insn["vs3"] = self.take(lmul)
            insn["vd_old"] = self.take(nreg_vd)
            insn["v0"] = self.take(1)[0]
            self.fill(insn["vs2"], acc or (lambda i: rng.randint(-(1 << 21), 1 << 21)))
            self.fill(insn["vs1"], mul or (lambda i: rng.randint(1 << 28, INT32_MAX)))
            self.fill(insn["vs3"], shift or (lambda i: rng.randint(4, 20)))
            if v0 is not None:
                self.regs[insn["v0"]] = bytearray(v0)
            if old is not None:
                for n, reg in enumerate(insn["vd_old"]):
                    self.regs[reg] = bytearray(old[n * REG_BYTES:(n + 1) * REG_BYTES])
        tail = vl < vlmax or lmul < 4
        insn["rd_vd"] = int(vstart != 0 or trap_enable or (not vm and not vma) or
                            (tail and not vta))
        self.insns.append(insn)
        return insn

    def hold(self, regs, shuffle=False):
        """Source egs that a producer writes during the batch instead of being ready at its start."""
        order = [(reg, eg) for reg in regs for eg in range(4)]
        if shuffle:
            self.rng.shuffle(order)
        for reg, eg in order:
            if (reg, eg) not in self.produce:
                self.ready[reg] &= ~(1 << eg)
                self.produce.append((reg, eg))

    def stimulus(self):
        lines = [f"batch {self.write_percent} {self.read_percent} {self.produce_percent} "
                 f"{self.produce_delay} {self.kill_delay} {self.kill_tag % TAGS} "
                 f"{self.trap_kill_delay} {self.reset_delay}"]
        for reg, data in self.regs.items():
            egs = " ".join(int.from_bytes(data[k * EG_BYTES:(k + 1) * EG_BYTES], "little")
                           .to_bytes(EG_BYTES, "big").hex() for k in range(4))
            lines.append(f"reg {reg} {self.ready[reg]} {egs}")
        for insn in self.insns:
            pad = lambda regs, count: (list(regs) + [0] * count)[:count]
            numbers = (pad(insn["vd"], 2) + pad(insn["vd_old"], 2) + pad(insn["vs1"], 8) +
                       pad(insn["vs2"], 8) + pad(insn["vs3"], 8))
            lines.append(
                f"insn {insn['tag']} {insn['delay']} {insn['vl']} {insn['vstart']} {insn['lmul']} "
                f"{len(insn['vd'])} {insn['vm']} {insn['vta']} {insn['vma']} {insn['vxrm']} "
                f"{insn['trap_enable']} {insn['rd_vd']} {insn['zero_point']:08x} {insn['v0']} " +
                " ".join(str(n) for n in numbers))
        for reg, eg in self.produce:
            lines.append(f"produce {reg} {eg}")
        lines.append("run")
        return "\n".join(lines)

    def expect(self):
        """Model results, and which instructions a trap or the batch's kill discards."""
        expected = {}
        trapped_tag = None
        for insn in self.insns:
            killed = trapped_tag is not None and tag_older(trapped_tag, insn["tag"])
            if self.kill_delay >= 0 and tag_older(self.kill_tag % TAGS, insn["tag"]):
                killed = True
            if self.reset_delay >= 0:
                killed = True
            dest, vxsat, trap = run_vrq(insn, self.regs)
            if not killed and trap is not None and trapped_tag is None:
                trapped_tag = insn["tag"]
            expected[insn["tag"]] = dict(killed=killed, dest=dest, vxsat=vxsat, trap=trap,
                                         insn=insn)
        return expected


def value_mix(rng, kinds):
    def element(i):
        kind = rng.choice(kinds)
        if kind == "edge_acc":
            return rng.choice([INT32_MIN, INT32_MAX, 0, -1, 1, INT32_MIN + 1])
        if kind == "edge_mul":
            return rng.choice([INT32_MIN, INT32_MAX, 0, 1 << 30, -(1 << 30), 1])
        if kind == "wide":
            return rng.getrandbits(32)
        if kind == "acc":
            return rng.randint(-(1 << 22), 1 << 22)
        if kind == "mul":
            return rng.randint(1 << 28, INT32_MAX) * rng.choice([1, 1, 1, -1])
        if kind == "shift":
            return rng.randint(0, 31) | (rng.getrandbits(27) << 5 if rng.random() < 0.3 else 0)
        if kind == "shift_real":
            return rng.randint(6, 22)
        raise ValueError(kind)
    return element


ZERO_POINTS = [0, -128, 127, INT32_MIN, INT32_MAX, 5, -77]


def directed(rng):
    batches = []

    # every rounding mode at every lmul, then every shift and edge operands
    for lmul in (1, 2, 4, 8):
        for vxrm in (RNU, RNE, RDN, ROD):
            b = Batch(rng, f"vxrm{vxrm}_lmul{lmul}")
            b.add(lmul=lmul, vxrm=vxrm, zero_point=rng.choice(ZERO_POINTS),
                  acc=value_mix(rng, ["acc", "acc", "edge_acc", "wide"]),
                  mul=value_mix(rng, ["mul", "mul", "edge_mul"]),
                  shift=value_mix(rng, ["shift", "shift_real"]))
            batches.append(b)
    for vxrm in (RNU, RNE, RDN, ROD):
        b = Batch(rng, f"all_shifts_{vxrm}")
        b.add(lmul=8, vxrm=vxrm, shift=lambda i: i % 32 | (rng.getrandbits(27) << 5),
              acc=value_mix(rng, ["acc", "wide"]), mul=value_mix(rng, ["mul", "edge_mul"]))
        batches.append(b)
    # exact halves, in the multiply (odd accumulator times 2^30) and in the shift
    for vxrm in (RNU, RNE, RDN, ROD):
        shifts = [rng.randint(0, 31) for _ in range(128)]

        def tie(i, shifts=shifts):
            if i % 2:
                return rng.randrange(-300, 300) | 1
            shift = shifts[i]
            half = 1 << (shift - 1) if shift else 0
            return 2 * (rng.randint(-40, 40) * (1 << shift) + half) if shift < 24 else half * 2

        b = Batch(rng, f"ties_{vxrm}")
        b.add(lmul=4, vxrm=vxrm, acc=tie, mul=lambda i: 1 << 30, shift=lambda i: shifts[i] if i % 2
              == 0 else 0, zero_point=rng.randint(-20, 20))
        batches.append(b)
    for zero_point in ZERO_POINTS:
        b = Batch(rng, f"zero_point_{zero_point}")
        b.add(lmul=2, zero_point=zero_point, vxrm=rng.randrange(4))
        batches.append(b)
    b = Batch(rng, "most_negative")
    b.add(lmul=1, acc=lambda i: INT32_MIN if i % 3 else INT32_MAX,
          mul=lambda i: INT32_MIN if i % 2 else rng.choice([INT32_MAX, 1 << 30, -1]),
          shift=lambda i: i % 32)
    batches.append(b)
    b = Batch(rng, "most_negative_trap")
    b.add(lmul=1, acc=lambda i: INT32_MIN if i == 13 else 1000, mul=lambda i: INT32_MIN if i == 13
          else 1 << 20, shift=lambda i: 0, trap_enable=1)
    batches.append(b)

    # masks, vstart inside an eg, tails
    for lmul in (1, 2, 4, 8):
        for vta in (0, 1):
            for vma in (0, 1):
                b = Batch(rng, f"policy_lmul{lmul}_{vta}{vma}")
                vl = rng.randint(1, 32 * lmul)
                b.add(lmul=lmul, vl=vl, vstart=rng.randrange(vl), vm=0, vta=vta, vma=vma,
                      vxrm=rng.randrange(4))
                batches.append(b)

    # traps at the first element, in the middle, at the last, and none
    for position in ("first", "middle", "last", "none"):
        b = Batch(rng, f"trap_{position}")
        vl = rng.randint(40, 128)
        target = {"first": 0, "middle": rng.randrange(1, vl - 1), "last": vl - 1,
                  "none": -1}[position]
        b.add(lmul=4, vl=vl, vta=rng.randrange(2), trap_enable=1,
              acc=lambda i, t=target: 1 << 30 if i == t else rng.randint(-5000, 5000),
              mul=lambda i: 1 << 30, shift=lambda i: 8)
        b.add(lmul=2, delay=1)
        batches.append(b)

    # resume from the trapping element with the multipliers rescaled
    b = Batch(rng, "trap_resume")
    first = b.add(lmul=4, vta=0, vma=0, vm=0, trap_enable=1, zero_point=3,
                  acc=lambda i: 1 << 29 if i == 45 else rng.randint(-(1 << 14), 1 << 14),
                  mul=lambda i: 1 << 30, shift=lambda i: 6)
    batches.append(b)
    dest, _, trap = run_vrq(first, b.regs)
    resume = Batch(rng, "resume")
    resume.add(lmul=4, vta=0, vma=0, vm=0, trap_enable=1, zero_point=3, vstart=trap,
               acc=lambda i: int.from_bytes(b.regs[first["vs2"][i // 32]][4 * (i % 32):
                                                                          4 * (i % 32) + 4],
                                              "little"),
               mul=lambda i: 1 << 20, shift=lambda i: 6, old=dest,
               v0=b.regs[first["v0"]])
    batches.append(resume)

    # chaining behind a producer writing one accumulator eg per cycle; the producer's eg 7 goes out
    # in the cycle of the first output eg, so the banks are chosen apart, and then together
    for name, lmul, conflict in (("chain_lmul1", 1, False), ("chain_lmul4", 4, False),
                                 ("chain_lmul8", 8, False), ("chain_bank_conflict", 4, True)):
        while True:
            b = Batch(rng, name, produce_delay=4)
            insn = b.add(lmul=lmul)
            same_bank = lmul > 1 and insn["vd"][0] % 4 == (insn["vs2"][1] + 3) % 4
            if same_bank == conflict:
                break
        b.hold(insn["vs2"])
        batches.append(b)

    # two instructions back to back with every operand ready
    b = Batch(rng, "throughput")
    b.add(lmul=4)
    b.add(lmul=4)
    batches.append(b)

    # kills under traffic: the younger one, then everything
    b = Batch(rng, "kill_younger", kill_delay=12, write_percent=60, read_percent=70)
    first = b.add(lmul=4)
    b.add(lmul=4, delay=1)
    b.kill_tag = first["tag"]
    batches.append(b)
    b = Batch(rng, "kill_all", kill_delay=9, produce_delay=2)
    first = b.add(lmul=8)
    b.hold(first["vs2"])
    b.add(lmul=1)
    b.kill_tag = first["tag"] - 1
    batches.append(b)

    # reset in mid-traffic, then an instruction offered in the first cycle after it
    b = Batch(rng, "reset_mid", reset_delay=15, write_percent=50, produce_delay=3)
    first = b.add(lmul=8)
    b.hold(first["vs2"])
    b.add(lmul=2)
    batches.append(b)
    b = Batch(rng, "after_reset")
    b.add(lmul=4, vm=0, vta=0, vma=0, vstart=5)
    batches.append(b)
    return batches


def random_batches(rng):
    batches = []
    for n in range(RANDOM_BATCHES):
        b = Batch(rng, f"random_{n}", write_percent=rng.choice([100, 80, 50, 25]),
                  read_percent=rng.choice([100, 80, 50]),
                  produce_percent=rng.choice([100, 70, 40]),
                  produce_delay=rng.randrange(12), trap_kill_delay=rng.randrange(4))
        count = rng.choice([1, 1, 2, 2, 3])
        trapping = rng.random() < 0.35
        explicit_kill = not trapping and rng.random() < 0.2
        if rng.random() < 0.05:
            b.reset_delay = rng.randrange(2, 40)
        for k in range(count):
            lmul = rng.choice([1, 2, 4, 4, 8] if count == 1 else [1, 2, 4])
            vl = 32 * lmul if rng.random() < 0.5 else rng.randint(1, 32 * lmul)
            vstart = 0 if rng.random() < 0.6 else rng.randrange(vl)
            kinds_acc = rng.choice([["acc"], ["acc", "edge_acc"], ["wide", "acc"]])
            kinds_mul = rng.choice([["mul"], ["mul", "edge_mul"]])
            share = None
            if b.insns and b.insns[-1]["lmul"] == lmul and rng.random() < 0.4:
                share = b.insns[-1]
            insn = b.add(lmul=lmul, vl=vl, vstart=vstart, vm=rng.randrange(2),
                         vta=rng.randrange(2), vma=rng.randrange(2), vxrm=rng.randrange(4),
                         trap_enable=int(trapping and rng.random() < 0.7),
                         zero_point=rng.choice(ZERO_POINTS + [rng.getrandbits(32)]),
                         acc=value_mix(rng, kinds_acc), mul=value_mix(rng, kinds_mul),
                         shift=value_mix(rng, ["shift_real", "shift"]),
                         delay=rng.choice([0, 0, 1, 3]), share=share)
            if share is None and rng.random() < 0.4:
                held = insn["vs2"] + ([insn["vs1"][0], insn["v0"]] if rng.random() < 0.5
                                      else [])
                b.hold(held, shuffle=rng.random() < 0.3)
        if explicit_kill:
            b.kill_delay = rng.randrange(4, 40)
            b.kill_tag = b.insns[0]["tag"] + rng.randrange(-1, count)
        batches.append(b)
    return batches


def parse(output):
    results, dests = {}, {}
    for line in output.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "result":
            numbers = [int(w) for w in words[1:]]
            keys = ["batch", "tag", "killed", "rdone", "done", "vxsat", "st", "st_trap",
                    "st_elem", "chain_cycle", "dispatch_cycle", "first_write_cycle", "done_cycle"]
            entry = dict(zip(keys, numbers))
            results[(entry["batch"], entry["tag"])] = entry
        elif words[0] == "dest":
            batch, tag, reg, eg = (int(w) for w in words[1:5])
            data = int(words[5], 16).to_bytes(EG_BYTES, "little")
            dests.setdefault((batch, tag), {})[(reg, eg)] = data
    return results, dests


def check(batches, results, dests):
    errors = []
    figures = {}
    for index, batch in enumerate(batches):
        for tag, want in batch.expect().items():
            key = (index, tag)
            got = results.get(key)
            where = f"{batch.name} tag {tag}"
            if got is None:
                errors.append(f"{where}: no result")
                continue
            if bool(got["killed"]) != want["killed"]:
                errors.append(f"{where}: killed {got['killed']}, model {want['killed']}")
                continue
            if want["killed"]:
                continue
            insn = want["insn"]
            if not (got["rdone"] and got["done"]):
                errors.append(f"{where}: rdone {got['rdone']} done {got['done']}")
            if got["vxsat"] != int(want["vxsat"]):
                errors.append(f"{where}: vxsat {got['vxsat']}, model {int(want['vxsat'])}")
            if got["st"] != insn["trap_enable"]:
                errors.append(f"{where}: status reported {got['st']}")
            model_elem = -1 if want["trap"] is None else want["trap"]
            if got["st_trap"] != int(want["trap"] is not None) or got["st_elem"] != model_elem:
                errors.append(f"{where}: trap {got['st_trap']} at {got['st_elem']}, "
                              f"model {model_elem}")
            egs = dests.get(key, {})
            data = b"".join(egs.get((reg, eg), b"") for reg in range(len(insn["vd"]))
                            for eg in range(4))
            if data != want["dest"]:
                wrong = [i for i in range(len(want["dest"]))
                         if i >= len(data) or data[i] != want["dest"][i]]
                errors.append(f"{where}: {len(wrong)} bytes differ, first {wrong[:6]} "
                              f"got {[data[i] for i in wrong[:6] if i < len(data)]} "
                              f"model {[want['dest'][i] for i in wrong[:6]]}")
        if batch.name.startswith("chain"):
            tag = batch.insns[0]["tag"]
            got = results.get((index, tag))
            if got:
                latency = got["first_write_cycle"] - got["chain_cycle"]
                figures[batch.name] = latency
                if got["chain_cycle"] < 0 or latency > CHAIN_TARGET:
                    errors.append(f"{batch.name}: first write {latency} cycles after the "
                                  f"accumulator eg 0, target {CHAIN_TARGET}")
        if batch.name == "throughput":
            first = results.get((index, batch.insns[0]["tag"]))
            second = results.get((index, batch.insns[1]["tag"]))
            if first and second:
                cycles = second["done_cycle"] - first["dispatch_cycle"]
                figures["throughput_cycles"] = cycles
                if cycles > THROUGHPUT_CYCLES:
                    errors.append(f"throughput: {cycles} cycles for 32 input egs")
    return errors, figures


def test_scp_rq():
    rng = random.Random(SEED_STIMULUS)
    batches = directed(rng) + random_batches(rng)
    BUILD.mkdir(parents=True, exist_ok=True)
    stimulus = BUILD / "stimulus.txt"
    stimulus.write_text("\n".join(b.stimulus() for b in batches) + "\nend\n")

    run = build_and_run("tb_scp_rq", SOURCES,
                        [f"+stimulus={stimulus}", "+verilator+rand+reset+2", f"+verilator+seed+{SEED_SIMULATOR}"],
                        build_flags=["-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique"])
    tail = [line for line in run.stdout.splitlines() if not line.startswith(("result", "dest"))]
    print("\n".join(tail))
    assert f"PASS {len(batches)} batches" in run.stdout, "\n".join(tail[-30:])

    results, dests = parse(run.stdout)
    errors, figures = check(batches, results, dests)
    print(figures)
    assert not errors, "\n".join(errors[:30])
