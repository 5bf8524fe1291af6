import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from shadow_seq_model import (
    CAUSE_ILLEGAL, CMT_FIELDS, EG_PER_REG, KILL_FIELDS, MAX_GRP, NBANK, NPHYS, NUNIT, PREG_W,
    ROLLBACK_FIELDS, RPT_FIELDS, RUOP_FIELDS, ALU_MVXS, UNIT_ALU, UNIT_LSU, UNIT_NONE, UOP_FIELDS, WIN,
    WR_FIELDS, ShadowModel, pack, pack_array, tag_older, unpack, unpack_array, width_of,
)

# cycles a known response or a finished head entry may wait before the bench calls it lost
COMMIT_BOUND = 4
RETIRE_BOUND = 4
RENAME_STALL_BOUND = 1
WATCHDOG_CYCLES = 400

RPT_W = width_of(RPT_FIELDS)
WR_W = width_of(WR_FIELDS)
RUOP_W = width_of(RUOP_FIELDS)
UNITS = (UNIT_ALU, UNIT_LSU)


class Knobs:
    def __init__(self, **overrides):
        # decode answers every other instruction with no unit itself, so only illegal ones come here
        self.local = 0.05
        self.lsu = 0.4
        self.writer = 0.7
        self.trappable = 0.4
        self.result = 0.15
        self.trap = 0.25
        self.trim = 0.1
        self.vxsat = 0.3
        self.nreg = (1, 2, 4, 8)
        self.dec_valid = 0.8
        self.cmt_ready = 0.8
        self.disp_ready = 0.7
        self.write = 0.7
        self.write_delay = 6
        self.rdone_delay = 8
        self.status_delay = 12
        self.done_delay = 4
        for name, value in overrides.items():
            assert hasattr(self, name), name
            setattr(self, name, value)


class BenchError(AssertionError):
    pass


class Job:
    def __init__(self, entry, cycle, rng, knobs):
        self.entry = entry
        self.tag = entry.tag
        self.plan = entry.notes["plan"]
        self.writes = [
            (preg, eg, cycle + rng.randint(1, knobs.write_delay)) for preg in entry.pvd for eg in range(EG_PER_REG)
        ]
        self.rdone_at = cycle + rng.randint(1, knobs.rdone_delay)
        self.status_at = cycle + rng.randint(1, knobs.status_delay) if entry.waits_status else None
        self.done_at = cycle + rng.randint(1, knobs.done_delay)
        self.last_write = cycle
        self.rdone_sent = False
        self.done_sent = False
        self.status_sent = not entry.waits_status
        self.status_cycle = None

    def finished(self):
        return self.rdone_sent and self.done_sent and self.status_sent

    def can_rdone(self, cycle):
        return not self.rdone_sent and cycle >= self.rdone_at and not self.plan.get("hold_rdone")

    def can_status(self, cycle):
        return not self.status_sent and cycle >= self.status_at and not self.plan.get("hold_status")

    def can_done(self, cycle):
        if self.done_sent or self.writes or cycle <= self.last_write or cycle < self.done_at:
            return False
        if self.plan.get("hold_done"):
            return False
        # a unit that traps finishes the group with old values after the status
        status = self.plan.get("status")
        if status and status["st_trap"] and (self.status_cycle is None or cycle <= self.status_cycle):
            return False
        return True


class Bench:
    def __init__(self, dut, seed, knobs=None, name="bench"):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.knobs = knobs or Knobs()
        self.model = ShadowModel()
        self.cycle = 0
        self.reset_cycles = 0
        self.reset_age = 0
        self.queue = deque()
        self.offer = None
        self.offer_valid = False
        self.generate = 0
        self.jobs = []
        self.unit_hold = set()
        self.trap_handler = None
        self.vxsat_seen = 0
        self.prev_disp = [None] * NUNIT
        self.commit_wait = 0
        self.retire_wait = 0
        self.rename_stall = 0
        self.last_progress = 0
        self.history = deque(maxlen=40)
        self.stats = {"renamed": 0, "committed": 0, "traps": 0, "killed": 0, "retired": 0, "dispatched": 0,
                      "writes": 0, "reset_accept_latency": None}
        self.cover = {"ignored_reports": 0, "withdrawn": 0, "commit_rename_same_vd": 0, "waited_reused": 0,
                      "status_commit_same_cycle": 0, "kill_with_finished_younger": 0, "max_commit_wait": 0}
        self.after_reset = None
        self.kill_due = None
        cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())

    # helpers
    def fail(self, message):
        trace = "\n".join(self.history)
        raise BenchError(f"[{self.name}] cycle {self.cycle}: {message}\nrecent events:\n{trace}")

    def check(self, condition, message):
        if not condition:
            self.fail(message)

    def log(self, text):
        self.history.append(f"  {self.cycle:6d} {text}")

    @staticmethod
    def value(handle):
        return int(handle.value)

    # uop construction
    def make_uop(self, unit, **fields):
        rng = self.rng
        uop = {name: 0 for name, _ in UOP_FIELDS}
        nreg_vd = fields.pop("nreg_vd", rng.choice(self.knobs.nreg))
        nreg_vs1 = rng.choice((1, 2, 4, 8))
        nreg_vs2 = rng.choice((1, 2, 4, 8))
        uop.update(
            unit=unit, op=rng.randrange(64), vtype=rng.randrange(1 << 9), vl=rng.randrange(1, 1025),
            evl=rng.randrange(1, 1025), vstart=rng.randrange(0, 64), vxrm=rng.randrange(4),
            rqsat_en=rng.randrange(2), dotovf_en=rng.randrange(2), vm=rng.randrange(2),
            vd=nreg_vd * rng.randrange(32 // nreg_vd), vs1=nreg_vs1 * rng.randrange(32 // nreg_vs1),
            vs2=nreg_vs2 * rng.randrange(32 // nreg_vs2), src1_scalar=rng.randrange(2),
            scalar=rng.getrandbits(32), opb=rng.getrandbits(32), rd_vs1=rng.randrange(2),
            rd_vs2=rng.randrange(2), nreg_vd=nreg_vd, nreg_vs1=nreg_vs1, nreg_vs2=nreg_vs2,
            eew_vd=rng.randrange(3), eew_vs1=rng.randrange(3), eew_vs2=rng.randrange(3),
            vd_mask=rng.randrange(2), vs1_mask=rng.randrange(2), vs2_mask=rng.randrange(2),
            lsu_mode=rng.randrange(7), nf=rng.randrange(8),
        )
        uop.update(fields)
        return uop

    def random_item(self):
        rng, knobs = self.rng, self.knobs
        if rng.random() < knobs.local:
            uop = self.make_uop(UNIT_NONE, wr_vd=0, ltrap=1, lcause=CAUSE_ILLEGAL, ldata=rng.getrandbits(32))
            return uop, {}
        unit = UNIT_LSU if rng.random() < knobs.lsu else UNIT_ALU
        writer = rng.random() < knobs.writer
        trappable = rng.random() < knobs.trappable
        result = rng.random() < knobs.result
        trap = (trappable or result) and rng.random() < knobs.trap
        trim = unit == UNIT_LSU and trappable and not trap and rng.random() < knobs.trim
        uop = self.make_uop(unit, wr_vd=int(writer), rd_vs3=int(not writer and unit == UNIT_LSU),
                            rd_vd=rng.randrange(2), trappable=int(trappable), result=int(result),
                            hold_vl=int(trim))
        # vmv.x.s cannot saturate, and the window does not wait for its done
        plan = {"vxsat": unit == UNIT_ALU and uop["op"] != ALU_MVXS and rng.random() < knobs.vxsat}
        if trappable or result:
            plan["status"] = self.random_status(uop, trap, trim)
        return uop, plan

    def random_status(self, uop, trap, trim=False, elem=None):
        rng = self.rng
        if trap:
            causes = (4, 5, 6, 7) if uop["unit"] == UNIT_LSU else (24, 25)
            return {"st_trap": 1, "st_cause": rng.choice(causes),
                    "st_elem": rng.randrange(uop["vl"]) if elem is None else elem,
                    "st_data": rng.getrandbits(32), "st_vl_valid": 0, "st_vl": 0}
        data = rng.getrandbits(32) if uop["result"] else 0
        vl = rng.randrange(uop["vl"]) if trim else 0
        return {"st_trap": 0, "st_cause": 0, "st_elem": 0, "st_data": data, "st_vl_valid": int(trim), "st_vl": vl}

    def push(self, uop, plan=None):
        plan = dict(plan or {})
        if (uop["trappable"] or uop["result"]) and uop["unit"] != UNIT_NONE and "status" not in plan:
            plan["status"] = self.random_status(uop, False)
        self.queue.append((uop, plan))
        return plan

    # reset
    async def reset(self, cycles=4):
        self.reset_cycles = cycles
        for _ in range(cycles):
            await self.step()

    # clocking
    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        self.check(condition(), f"timed out after {limit} cycles waiting for {what}")

    def quiet(self):
        return not self.queue and self.offer is None and self.generate == 0 and not self.model.entries and not self.jobs

    async def drain(self, limit=3000):
        self.unit_hold.clear()
        plans = [entry.notes["plan"] for entry in self.model.entries] + [plan for _, plan in self.queue]
        for plan in plans:
            for key in ("hold_status", "hold_done", "hold_rdone", "hold_writes"):
                plan.pop(key, None)
        def idle():
            return self.quiet() and self.value(self.dut.o_win_busy) == 0

        await self.run_until(idle, limit, "the window to drain")
        await self.run(3)
        self.check(self.value(self.dut.o_win_unresp) == 0, "o_win_unresp high with an empty window")
        self.check(self.vxsat_seen == self.model.vxsat_expected,
                   f"o_vxsat_set pulsed {self.vxsat_seen} times, expected {self.model.vxsat_expected}")
        self.check(len(self.model.pool) == 16, f"model pool holds {len(self.model.pool)} registers")

    async def check_pool_full(self):
        """With the window idle, two 8-register writers must rename at once and a third writer must wait."""
        self.unit_hold.add(UNIT_ALU)
        first = self.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=8, vd=0)
        second = self.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=8, vd=8)
        third = self.make_uop(UNIT_ALU, wr_vd=1, nreg_vd=1, vd=16)
        for uop in (first, second, third):
            self.push(uop)
        start = self.stats["renamed"]
        saved = self.knobs.dec_valid
        self.knobs.dec_valid = 1.0
        await self.run_until(lambda: self.stats["renamed"] - start >= 2, 8, "two 8-register writers on an idle pool")
        await self.run(12)
        self.check(self.stats["renamed"] - start == 2, "a writer was renamed with the pool empty")
        self.check(self.value(self.dut.o_dec_ready) == 0, "o_dec_ready high with the pool empty")
        self.knobs.dec_valid = saved
        await self.drain()

    def drive_decode(self, in_reset):
        dut, rng, knobs, model = self.dut, self.rng, self.knobs, self.model
        if not in_reset and self.offer is None:
            if self.queue:
                self.offer = self.queue.popleft()
            elif self.generate > 0:
                self.generate -= 1
                self.offer = self.random_item()
        held = any(entry.uop["hold_vl"] and not entry.committed for entry in model.entries)
        if self.offer is None or in_reset or held:
            self.offer_valid = False
        elif not self.offer_valid:
            self.offer_valid = rng.random() < knobs.dec_valid
        dut.i_dec_valid.value = int(self.offer_valid)
        dut.i_dec_uop.value = pack(UOP_FIELDS, self.offer[0]) if self.offer else 0

    def sample_rename(self):
        dut, model = self.dut, self.model
        dec_valid = self.value(dut.i_dec_valid)
        dec_ready = self.value(dut.o_dec_ready)
        ren_valid = self.value(dut.o_ren_valid)
        self.check(ren_valid == (dec_valid & dec_ready), "o_ren_valid differs from i_dec_valid & o_dec_ready")
        renamed = None
        if ren_valid:
            uop, plan = self.offer
            ruop = unpack(RUOP_FIELDS, self.value(dut.o_ren_uop))
            self.check(len(model.entries) < WIN, "rename into a full window")
            self.check(ruop["u"] == pack(UOP_FIELDS, uop), "o_ren_uop.u differs from the decoded uop")
            self.check(ruop["tag"] == model.next_tag, f"renamed tag {ruop['tag']}, model {model.next_tag}")
            groups = {name: unpack_array(ruop[name], MAX_GRP, PREG_W)
                      for name in ("pvd", "pvd_old", "pvs1", "pvs2", "pvs3")}
            groups["pv0"] = [ruop["pv0"]]
            for name, expected in model.expected_sources(uop).items():
                seen = groups[name][:len(expected)]
                self.check(seen == expected, f"tag {ruop['tag']} {name} {seen}, speculative map gives {expected}")
            waited = set(model.waited)
            entry, errors = model.rename(uop, groups["pvd"], self.cycle)
            self.check(not errors, f"tag {entry.tag}: " + "; ".join(errors))
            entry.notes["plan"] = plan
            self.cover["waited_reused"] += bool(set(entry.pvd) & waited)
            entry.notes["ruop"] = ruop
            renamed = entry
            self.log(f"rename tag {entry.tag} unit {uop['unit']} vd v{uop['vd']}x{uop['nreg_vd']} wr {uop['wr_vd']} "
                     f"trappable {uop['trappable']} result {uop['result']} ltrap {uop['ltrap']} pvd {entry.pvd}")
            self.offer = None
            self.offer_valid = False
            self.stats["renamed"] += 1
            if self.after_reset is not None:
                self.stats["reset_accept_latency"] = self.cycle - self.after_reset
                self.after_reset = None
        return renamed

    def sample_commit(self, cmt_ready, head, renamed, kill):
        dut, model = self.dut, self.model
        cmt = unpack(CMT_FIELDS, self.value(dut.o_cmt))
        fire = self.value(dut.o_cmt_fire)
        self.check(fire == (cmt["valid"] & cmt_ready), "o_cmt_fire differs from o_cmt.valid & i_cmt_ready")
        self.check(self.value(dut.o_cmt_kill) == (fire & cmt["trap"]), "o_cmt_kill differs from a trap commit")
        rollback = unpack(ROLLBACK_FIELDS, self.value(dut.o_rollback))
        if cmt["valid"]:
            self.check(head is not None, "o_cmt valid with every instruction responded")
            self.check(head.response_known(), f"tag {head.tag} offered its response before its status report")
        if fire:
            expected = head.expected_cmt()
            for name in ("trap", "data", "vl_valid"):
                self.check(cmt[name] == expected[name],
                           f"tag {head.tag} response {name} {cmt[name]:#x}, expected {expected[name]:#x}")
            if expected["cause"] is not None and expected["trap"]:
                self.check(cmt["cause"] == expected["cause"],
                           f"tag {head.tag} cause {cmt['cause']}, expected {expected['cause']}")
            if expected["vl"] is not None:
                self.check(cmt["vl"] == expected["vl"], f"tag {head.tag} vl {cmt['vl']}, expected {expected['vl']}")
            model.commit(head)
            self.stats["committed"] += 1
            self.cover["status_commit_same_cycle"] += head.status_cycle == self.cycle
            if renamed is not None and renamed.pvd and head.pvd:
                written = set(range(head.uop["vd"], head.uop["vd"] + len(head.pvd)))
                renaming = set(range(renamed.uop["vd"], renamed.uop["vd"] + len(renamed.pvd)))
                self.cover["commit_rename_same_vd"] += bool(written & renaming)
            self.log(f"commit tag {head.tag} trap {cmt['trap']} cause {cmt['cause']} data {cmt['data']:#x}")
            self.commit_wait = 0
        # the kill reaches the units one cycle after the trap response
        if kill is not None:
            if self.kill_due is not None:
                self.check(kill["valid"] and kill["tag"] == self.kill_due,
                           f"o_kill {kill} in the cycle after the trap of tag {self.kill_due}")
            else:
                self.check(kill["valid"] == 0, f"o_kill {kill} without a trap response in the previous cycle")
        self.kill_due = None
        if fire and cmt["trap"]:
            self.check(renamed is None, f"tag {renamed.tag if renamed else 0} renamed in the cycle of a trap response")
            self.kill_due = head.tag
            killed, expected_rollback = model.rollback(head)
            self.cover["kill_with_finished_younger"] += any(victim.done for victim in killed if not victim.local)
            self.check(rollback["valid"] == 1, f"trap of tag {head.tag} without o_rollback")
            for name, value in expected_rollback.items():
                self.check(rollback[name] == value,
                           f"trap of tag {head.tag} rollback {name} {rollback[name]}, expected {value}")
            dead = {victim.tag for victim in killed}
            self.jobs = [job for job in self.jobs if job.tag not in dead]
            for unit in range(NUNIT):
                if self.prev_disp[unit] in dead:
                    self.prev_disp[unit] = None
            self.stats["traps"] += 1
            self.stats["killed"] += len(killed)
            self.log(f"kill after tag {head.tag}: {sorted(dead)} vstart {expected_rollback['vstart']}")
            if self.trap_handler:
                items = self.trap_handler()
                if items:
                    if self.offer is not None:
                        self.queue.appendleft(self.offer)
                    self.offer = None
                    self.offer_valid = False
                    for item in reversed(items):
                        self.queue.appendleft(item)
        else:
            self.check(rollback["valid"] == 0, "o_rollback valid without a trap response")

        # commit latency, counted only while the response queue takes responses
        if not fire and head is not None and head.response_known() and cmt_ready:
            self.commit_wait += 1
            self.check(self.commit_wait <= COMMIT_BOUND, f"known response of tag {head.tag} not sent")
            self.cover["max_commit_wait"] = max(self.cover["max_commit_wait"], self.commit_wait)
        return bool(fire)

    # one clock cycle
    async def step(self):
        dut, rng, knobs, model = self.dut, self.rng, self.knobs, self.model
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        in_reset = self.reset_cycles > 0
        dut.i_rst_n.value = 0 if in_reset else 1

        self.drive_decode(in_reset)
        cmt_ready = int(not in_reset and rng.random() < knobs.cmt_ready)
        dut.i_cmt_ready.value = cmt_ready
        disp_ready = 0
        for unit in UNITS:
            if not in_reset and unit not in self.unit_hold and rng.random() < knobs.disp_ready:
                disp_ready |= 1 << unit
        dut.i_disp_ready.value = disp_ready

        # unit reports
        reports = [dict() for _ in range(NUNIT)]
        sent = []
        if not in_reset:
            for unit in UNITS:
                jobs = [job for job in self.jobs if job.entry.uop["unit"] == unit]
                choice = [job for job in jobs if job.can_rdone(self.cycle)]
                if choice:
                    job = rng.choice(choice)
                    reports[unit].update(rdone_valid=1, rdone_tag=job.tag)
                    sent.append(("rdone", job))
                choice = [job for job in jobs if job.can_done(self.cycle)]
                if choice:
                    job = rng.choice(choice)
                    reports[unit].update(done_valid=1, done_tag=job.tag, done_vxsat=int(job.plan.get("vxsat", False)))
                    sent.append(("done", job))
                choice = [job for job in jobs if job.can_status(self.cycle)]
                if choice:
                    job = rng.choice(choice)
                    reports[unit].update(st_valid=1, st_tag=job.tag, **job.plan["status"])
                    sent.append(("status", job))
        dut.i_rpt.value = pack_array([pack(RPT_FIELDS, report) for report in reports], RPT_W)
        dut.i_wbus.value = 0

        # the write bus never carries a write of a tag killed in this cycle; units still write in the
        # trap-response cycle, before the kill reaches them
        await Timer(1, unit="ns")
        kill = unpack(KILL_FIELDS, self.value(dut.o_kill))
        writes = [None] * NBANK
        if not in_reset:
            for bank in range(NBANK):
                if rng.random() >= knobs.write:
                    continue
                choice = []
                for job in self.jobs:
                    if job.plan.get("hold_writes"):
                        continue
                    if kill["valid"] and tag_older(kill["tag"], job.tag):
                        continue
                    for write in job.writes:
                        if (write[0] + write[1]) % NBANK == bank and write[2] <= self.cycle:
                            choice.append((job, write))
                if choice:
                    writes[bank] = rng.choice(choice)
        dut.i_wbus.value = pack_array(
            [pack(WR_FIELDS, {"valid": 1, "preg": item[1][0], "eg": item[1][1], "tag": item[0].tag,
                              "data": rng.getrandbits(256)}) if item else 0 for item in writes], WR_W)

        await ReadOnly()
        if in_reset:
            self.sample_reset()
        else:
            self.sample(cmt_ready, disp_ready, sent, writes, kill)

    def sample_reset(self):
        dut = self.dut
        self.reset_age += 1

        # state has been through one reset edge from the second cycle on
        if self.reset_age >= 2:
            self.check(unpack(CMT_FIELDS, self.value(dut.o_cmt))["valid"] == 0, "o_cmt valid in reset")
            self.check(self.value(dut.o_disp_valid) == 0, "o_disp_valid high in reset")
            self.check(unpack(KILL_FIELDS, self.value(dut.o_kill))["valid"] == 0, "o_kill valid in reset")
            self.check(unpack(ROLLBACK_FIELDS, self.value(dut.o_rollback))["valid"] == 0, "o_rollback valid in reset")
            self.check(self.value(dut.o_vxsat_set) == 0, "o_vxsat_set high in reset")
        self.reset_cycles -= 1
        self.model.reset()
        self.jobs.clear()
        self.offer = None
        self.offer_valid = False
        self.vxsat_seen = 0
        self.prev_disp = [None] * NUNIT
        self.commit_wait = 0
        self.retire_wait = 0
        self.rename_stall = 0
        self.kill_due = None
        self.last_progress = self.cycle
        self.log("reset")
        if self.reset_cycles == 0:
            self.reset_age = 0
            self.after_reset = self.cycle + 1
            self.stats["reset_accept_latency"] = None

    def sample(self, cmt_ready, disp_ready, sent, writes, kill):
        dut, model = self.dut, self.model
        progress = False

        # state before this cycle's events
        pre_unresp = model.unresp()
        pre_busy = model.busy()
        head = model.head_unresponded()
        head_trap_known = head is not None and head.response_known() and head.traps() and (
            head.local or head.status_cycle < self.cycle)
        self.check(self.value(dut.o_cmt_tag) == model.cmt_tag(),
                   f"o_cmt_tag {self.value(dut.o_cmt_tag)}, model {model.cmt_tag()}")
        self.check(self.value(dut.o_ren_tag) == model.next_tag,
                   f"o_ren_tag {self.value(dut.o_ren_tag)}, model {model.next_tag}")
        self.check(self.value(dut.o_ren_ready) == int(len(model.entries) < WIN),
                   f"o_ren_ready {self.value(dut.o_ren_ready)} with {len(model.entries)} entries in the window")
        eg_ready = self.value(dut.o_eg_ready)
        for preg in range(NPHYS):
            for eg in range(EG_PER_REG):
                expected = model.eg_ready[preg][eg]
                if expected is not None:
                    seen = (eg_ready >> (preg * EG_PER_REG + eg)) & 1
                    self.check(seen == int(expected), f"o_eg_ready p{preg} eg{eg} is {seen}, model {int(expected)}")

        ret_valid = self.value(dut.o_ret_valid)
        advance = model.pointer_moves()
        written_before = [model.written(preg) for preg in range(NPHYS)]
        kill_next = self.kill_due is not None

        # free registers are preselected a cycle ahead, so one idle cycle after the pool refills is expected
        if self.value(dut.i_dec_valid) and not self.value(dut.o_dec_ready):
            uop = self.offer[0]
            need = uop["nreg_vd"] if uop["wr_vd"] else 0
            blocked = len(model.entries) >= WIN or len(model.pool) < need or kill_next or (
                head is not None and head.response_known() and head.traps())
            self.rename_stall = 0 if blocked else self.rename_stall + 1
            self.check(self.rename_stall <= RENAME_STALL_BOUND,
                       f"tag {model.next_tag} waits at rename with the window, pool and commit point free")
        else:
            self.rename_stall = 0
        renamed = self.sample_rename()
        progress |= renamed is not None

        # dispatch
        disp_valid = self.value(dut.o_disp_valid)
        disp_word = self.value(dut.o_disp_uop)
        for unit in range(NUNIT):
            valid = (disp_valid >> unit) & 1
            ruop = unpack(RUOP_FIELDS, (disp_word >> (unit * RUOP_W)) & ((1 << RUOP_W) - 1)) if valid else None
            previous = self.prev_disp[unit]
            if previous is not None and model.find(previous) is not None:
                kept = valid and ruop["tag"] == previous
                self.check(kept or head_trap_known,
                           f"unit {unit} withdrew or changed its dispatch of tag {previous} without a handshake")
                self.cover["withdrawn"] += not kept
            self.prev_disp[unit] = None
            if not valid:
                continue
            tag = ruop["tag"]
            entry = model.find(tag)
            self.check(entry is not None, f"unit {unit} offered tag {tag}, which is not in the window")
            self.check(entry.uop["unit"] == unit, f"tag {tag} of unit {entry.uop['unit']} offered to unit {unit}")
            self.check(not entry.dispatched, f"tag {tag} offered again after its dispatch")
            if not (disp_ready >> unit) & 1:
                self.prev_disp[unit] = tag
                continue
            if kill["valid"]:
                self.check(not tag_older(kill["tag"], tag), f"killed tag {tag} dispatched in the kill cycle")
            for older in model.entries:
                if older is entry:
                    break
                self.check(older.uop["unit"] != unit or older.dispatched,
                           f"tag {tag} dispatched to unit {unit} before the older tag {older.tag}")
            record = entry.notes["ruop"]
            for name in ("u", "tag", "pv0"):
                self.check(ruop[name] == record[name], f"tag {tag} dispatched with {name} changed")
            for name in ("pvd", "pvd_old", "pvs1", "pvs2", "pvs3"):
                count = {"pvd": entry.uop["nreg_vd"], "pvd_old": entry.uop["nreg_vd"], "pvs1": entry.uop["nreg_vs1"],
                         "pvs2": entry.uop["nreg_vs2"], "pvs3": entry.uop["nreg_vs1"]}[name]
                seen = unpack_array(ruop[name], MAX_GRP, PREG_W)[:count]
                self.check(seen == unpack_array(record[name], MAX_GRP, PREG_W)[:count],
                           f"tag {tag} dispatched with {name} {seen}, renamed with a different group")
            entry.dispatched = True
            self.jobs.append(Job(entry, self.cycle, self.rng, self.knobs))
            self.log(f"dispatch tag {tag} to unit {unit}")
            self.stats["dispatched"] += 1
            progress = True

        # reports, which the window ignores for tags killed in this cycle
        for kind, job in sent:
            if kill["valid"] and tag_older(kill["tag"], job.tag):
                self.cover["ignored_reports"] += 1
                continue
            entry = model.find(job.tag)
            self.check(entry is job.entry, f"report for tag {job.tag}, which is not live")
            if kind == "rdone":
                job.rdone_sent = True
                entry.rdone = True
            elif kind == "done":
                job.done_sent = True
                entry.done = True
                entry.vxsat = bool(job.plan.get("vxsat", False))
            else:
                job.status_sent = True
                job.status_cycle = self.cycle
                entry.status = dict(job.plan["status"])
                entry.status_cycle = self.cycle
            progress = True

        if advance:
            model.passed += 1
        progress |= self.sample_commit(cmt_ready, head, renamed, kill)

        # retirement
        if ret_valid:
            self.check(bool(model.entries), "o_ret_valid with an empty window")
            entry = model.entries[0]
            self.check(entry.committed and entry.done and entry.rdone and model.passed > int(advance),
                       f"tag {entry.tag} retired with committed {entry.committed} done {entry.done} "
                       f"rdone {entry.rdone} before the reads-done pointer passed it")
            self.check(self.value(dut.o_ret_vxsat) == int(entry.vxsat), f"tag {entry.tag} o_ret_vxsat")
            model.retire(entry)
            self.stats["retired"] += 1
            self.log(f"retire tag {entry.tag} vxsat {int(entry.vxsat)}")
            progress = True
            self.retire_wait = 0
        elif model.entries and model.entries[0].committed and model.entries[0].done and model.entries[0].rdone \
                and model.passed > 0:
            self.retire_wait += 1
            self.check(self.retire_wait <= RETIRE_BOUND, f"finished tag {model.entries[0].tag} not retired")
        if self.value(dut.o_vxsat_set):
            self.vxsat_seen += 1
            self.check(self.vxsat_seen <= model.vxsat_expected, "o_vxsat_set without a committed saturating retirement")

        # a vxsat read in decode waits only for o_win_busy, so the merge must not lag behind it
        if not self.value(dut.o_win_busy):
            self.check(self.vxsat_seen == model.vxsat_expected,
                       "o_win_busy low before o_vxsat_set of a retired instruction")

        # scoreboard, cleared at allocation and set by the write bus
        if renamed is not None:
            model.allocate_bits(renamed.pvd)
        for item in writes:
            if item is None:
                continue
            job, write = item
            job.writes.remove(write)
            job.last_write = self.cycle
            model.write_bit(write[0], write[1])
            self.stats["writes"] += 1
            progress = True

        # release of superseded registers, into the pool once their own writer has written them
        released = model.release(written_before)
        if released:
            self.log(f"release {released}, waiting for their writer {sorted(model.pending)}")

        # window status may follow the events of this cycle or the next
        status = (("o_win_unresp", pre_unresp, model.unresp()), ("o_win_busy", pre_busy, model.busy()))
        for name, before, after in status:
            seen = self.value(getattr(dut, name))
            self.check(seen in (int(before), int(after)),
                       f"{name} {seen}, model {int(before)} before and {int(after)} after")

        self.jobs = [job for job in self.jobs if not job.finished()]
        if progress or self.quiet():
            self.last_progress = self.cycle
        self.check(self.cycle - self.last_progress <= WATCHDOG_CYCLES, "watchdog: nothing moved")
