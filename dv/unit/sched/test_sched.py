# =============================================================================
# test_sched.py
# Unit tests of the downstream scheduler
# =============================================================================

import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge

REPO = Path(__file__).resolve().parents[3]
BUILD = REPO / "build" / "sched"
# SND_UNIT_SEED replaces the seed of the random power-up state
POWER_UP_SEED = int(os.environ.get("SND_UNIT_SEED", "0x5C4E"), 0)

# -----------------------------------------------------------------------------
# TLP headers
# -----------------------------------------------------------------------------
FT_MRD32, FT_MRD64, FT_MWR32, FT_MWR64 = 0x00, 0x20, 0x40, 0x60
FT_CFGRD0, FT_CFGWR0, FT_CPL, FT_CPLD = 0x04, 0x44, 0x0A, 0x4A
P, NP, CPL = "P", "NP", "CPL"
PH, PD, NPH, NPD, CPLH, CPLD = range(6)
REQ_ID = 0x0100


def dw0(fmt_type, length, ro=False):
    return (fmt_type << 24) | (int(ro) << 13) | (length & 0x3FF)


def addr_dws(addr):
    if addr >= 1 << 32:
        return True, addr >> 32, addr & 0xFFFFFFFC
    return False, addr & 0xFFFFFFFC, 0


class Tlp:
    def __init__(self, kind, hdr, payload_dws):
        self.kind = kind
        self.hdr = hdr
        self.dws = payload_dws
        self.beats = []
        for i in range(0, len(payload_dws), 4):
            chunk = payload_dws[i:i + 4]
            data = sum(d << (32 * k) for k, d in enumerate(chunk))
            self.beats.append((data, (1 << len(chunk)) - 1))
        if not self.beats:
            self.beats.append((0, 0))

    @property
    def ro(self):
        return bool((self.hdr >> 13) & 1)

    def credits(self):
        has_data = (self.hdr >> 30) & 1
        length = self.hdr & 0x3FF or 1024
        return 1, ((length + 3) // 4 if has_data else 0)


def make_mwr(rng, addr, dws):
    four, d2, d3 = addr_dws(addr)
    last_be = 0xF if dws > 1 else 0
    d1 = (REQ_ID << 16) | (last_be << 4) | 0xF
    hdr = dw0(FT_MWR64 if four else FT_MWR32, dws) | d1 << 32 | d2 << 64 | d3 << 96
    return Tlp(P, hdr, [rng.getrandbits(32) for _ in range(dws)])


def make_np(rng, tag, addr):
    kind = rng.choice(["mrd", "cfgrd", "cfgwr"])
    if kind == "mrd":
        four, d2, d3 = addr_dws(addr)
        d1 = (REQ_ID << 16) | (tag << 8) | 0xFF
        hdr = dw0(FT_MRD64 if four else FT_MRD32, rng.randint(1, 32)) | d1 << 32 | d2 << 64 | d3 << 96
        return Tlp(NP, hdr, [])
    d1 = (REQ_ID << 16) | (tag << 8) | 0xF
    d2 = (rng.randint(1, 5) << 24) | (addr & 0xFFC)
    if kind == "cfgrd":
        return Tlp(NP, dw0(FT_CFGRD0, 1) | d1 << 32 | d2 << 64, [])
    return Tlp(NP, dw0(FT_CFGWR0, 1) | d1 << 32 | d2 << 64, [rng.getrandbits(32)])


def make_cpl(rng, tag, dws, ro=False):
    d1 = (REQ_ID << 16) | (dws * 4 if dws else 4)
    d2 = (0x0300 << 16) | (tag << 8) | rng.randint(0, 127)
    ft = FT_CPLD if dws else FT_CPL
    return Tlp(CPL, dw0(ft, dws, ro) | d1 << 32 | d2 << 64, [rng.getrandbits(32) for _ in range(dws)])


def classify(hdr):
    ft = (hdr >> 24) & 0xFF
    if ft in (FT_MWR32, FT_MWR64):
        return P
    if ft in (FT_CPL, FT_CPLD):
        return CPL
    return NP


# -----------------------------------------------------------------------------
# Ordering and credit model
# -----------------------------------------------------------------------------
class Model:
    """Ordering table and credit rule, written from the rules alone."""

    def __init__(self):
        self.p_committed = 0
        self.p_done = 0
        self.queues = {P: [], NP: [], CPL: []}
        self.used = [0] * 6
        self.sent = []
        self.errors = []

    def reset_credits(self):
        self.used = [0] * 6

    def enqueue(self, tlp, ro_en=False):
        # Entry stamp is the number of posted TLPs committed before this cycle
        before = self.p_committed
        self.queues[tlp.kind].append((tlp, before, tlp.kind == CPL and tlp.ro and ro_en))
        if tlp.kind == P:
            self.p_committed += 1

    def flush(self, presented):
        """Queued P and NP go, except a TLP already presented on TX."""
        for kind in (P, NP):
            queue = self.queues[kind]
            keep = queue[:1] if (presented == kind and queue) else []
            self.p_done += len(queue) - len(keep) if kind == P else 0
            self.queues[kind] = keep

    def transmit(self, hdr, limits, inf, ready_time):
        kind = classify(hdr)
        queue = self.queues[kind]
        if not queue:
            self.errors.append(f"{ready_time}: unexpected {kind} TLP {hdr:#034x}")
            return None
        tlp, before, relaxed = queue[0]
        if tlp.hdr != hdr:
            self.errors.append(f"{ready_time}: {kind} out of FIFO order")
            return None
        queue.pop(0)
        if kind != P and not relaxed and self.p_done < before:
            self.errors.append(f"{ready_time}: {kind} passed {before - self.p_done} posted TLPs")
        hdr_type, data_type = {P: (PH, PD), NP: (NPH, NPD), CPL: (CPLH, CPLD)}[kind]
        need_h, need_d = tlp.credits()
        for ctype, need, width in ((hdr_type, need_h, 8), (data_type, need_d, 12)):
            if not inf[ctype]:
                margin = (limits[ctype] - self.used[ctype] - need) % (1 << width)
                if margin > 1 << (width - 1):
                    self.errors.append(f"{ready_time}: {kind} exceeds credit type {ctype}")
            self.used[ctype] = (self.used[ctype] + need) % (1 << width)
        if kind == P:
            self.p_done += 1
        self.sent.append((ready_time, kind, tlp))
        return tlp

    def pending(self):
        return sum(len(q) for q in self.queues.values())


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = Model()
        self.cycle = 0
        self.p_src, self.np_src, self.cpl_src = [], [], []
        self.p_beat = 0
        self.cpl_beat = 0
        self.cpl_started = False
        self.cpl_shown = False
        self.gap_prob = 0.0
        self.ready_prob = 1.0
        self.inf = [1] * 6
        self.limits = [0] * 6
        self.returns = []
        self.return_delay = (4, 30)
        self.ro_en = 0
        self.cto_us = 1000
        self.auto_return = False
        self.active = 0
        self.link_up = 0
        self.flush_now = 0
        self.tick_period = 0
        self.tx_cur = None
        self.tx_beat = 0
        self.tx_in_tlp = False
        self.tx_valid_log = []
        self.stall_cycles = []
        self.txnp = []
        self.p_drive = False
        self.np_drive = False
        self.cpl_drive = False
        self.p_live = False
        self.p_pause_at = None
        self.order = []
        self.entered = set()

    async def start(self, clock=True):
        dut = self.dut
        if clock:
            # rst_n and clk take their values before the first evaluation, so
            # the checker never samples the random power-up state at time zero.
            dut.rst_n.value = Immediate(0)
            dut.clk.value = Immediate(0)
            Clock(dut.clk, 10, unit="ns").start(start_high=False)
        else:
            await RisingEdge(dut.clk)
        for name in ("p", "np", "cpl"):
            for sig in ("valid", "sop", "eop", "hdr", "data", "keep"):
                getattr(dut, f"{name}_{sig}").value = 0
        dut.rst_n.value = 0
        dut.tick.value = 0
        dut.flush.value = 0
        dut.tx_ready.value = 0
        self.drive_credits()
        self.drive_port()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.run(2)
        self.link_up = 1
        self.active = 1
        self.model.reset_credits()
        await self.run(2)

    def drive_credits(self):
        d = self.dut
        d.fc_inf.value = sum(b << i for i, b in enumerate(self.inf))
        d.fc_ph_limit.value = self.limits[PH] % 256
        d.fc_pd_limit.value = self.limits[PD] % 4096
        d.fc_nph_limit.value = self.limits[NPH] % 256
        d.fc_npd_limit.value = self.limits[NPD] % 4096
        d.fc_cplh_limit.value = self.limits[CPLH] % 256
        d.fc_cpld_limit.value = self.limits[CPLD] % 4096

    def drive_port(self):
        d = self.dut
        d.link_up.value = self.link_up
        d.active.value = self.active
        d.flush.value = self.flush_now
        d.ro_en.value = self.ro_en
        d.cto_us.value = self.cto_us

    def may_offer(self, tlp):
        # A host stream offers a request only after every older one entered
        if tlp not in self.order:
            return True
        return all(t in self.entered for t in self.order[:self.order.index(tlp)])

    def drive_sources(self):
        d, rng = self.dut, self.rng
        # Posted source, idle gaps allowed between beats
        paused = self.p_pause_at is not None and self.p_beat == self.p_pause_at
        if (not self.p_drive and self.p_src and not paused and rng.random() >= self.gap_prob and
                self.may_offer(self.p_src[0])):
            tlp = self.p_src[0]
            data, keep = tlp.beats[self.p_beat]
            d.p_valid.value = 1
            d.p_sop.value = int(self.p_beat == 0)
            d.p_eop.value = int(self.p_beat == len(tlp.beats) - 1)
            d.p_hdr.value = tlp.hdr if self.p_beat == 0 else 0
            d.p_data.value = data
            d.p_keep.value = keep
            self.p_drive = True
        elif not self.p_drive:
            d.p_valid.value = 0
        # Non-posted source
        if not self.np_drive and self.np_src and rng.random() >= self.gap_prob and self.may_offer(self.np_src[0]):
            tlp = self.np_src[0]
            d.np_valid.value = 1
            d.np_sop.value = 1
            d.np_eop.value = 1
            d.np_hdr.value = tlp.hdr
            d.np_data.value = tlp.beats[0][0]
            d.np_keep.value = tlp.beats[0][1]
            self.np_drive = True
        elif not self.np_drive:
            d.np_valid.value = 0
        # Completion source, no gaps once the sop is taken
        if (not self.cpl_drive and self.cpl_src and
                (self.cpl_started or (rng.random() >= self.gap_prob and self.may_offer(self.cpl_src[0])))):
            tlp = self.cpl_src[0]
            data, keep = tlp.beats[self.cpl_beat]
            d.cpl_valid.value = 1
            d.cpl_sop.value = int(self.cpl_beat == 0)
            d.cpl_eop.value = int(self.cpl_beat == len(tlp.beats) - 1)
            d.cpl_hdr.value = tlp.hdr if self.cpl_beat == 0 else 0
            d.cpl_data.value = data
            d.cpl_keep.value = keep
            self.cpl_drive = True
        elif not self.cpl_drive:
            d.cpl_valid.value = 0

    async def step(self):
        d = self.dut
        await RisingEdge(d.clk)
        self.cycle += 1
        # Partner credit returns
        due = [r for r in self.returns if r[0] <= self.cycle]
        self.returns = [r for r in self.returns if r[0] > self.cycle]
        for _, ctype, amount in due:
            self.limits[ctype] += amount
        self.drive_credits()
        self.drive_port()
        self.drive_sources()
        d.tx_ready.value = int(self.rng.random() < self.ready_prob)
        d.tick.value = int(self.tick_period > 0 and self.cycle % self.tick_period == 0)
        await ReadOnly()
        self.sample()

    def sample(self):
        d, m = self.dut, self.model
        flush = self.flush_now
        live = self.active and not flush
        limits = list(self.limits)
        # Handshakes of this cycle; NP and Cpl entries are ordered before a
        # posted TLP committed in the same cycle.
        if self.cpl_drive and int(d.cpl_sop.value) and not self.cpl_shown:
            self.cpl_shown = True
            self.entered.add(self.cpl_src[0])
            m.enqueue(self.cpl_src[0], self.ro_en)
        if self.np_drive and int(d.np_ready.value):
            tlp = self.np_src.pop(0)
            self.entered.add(tlp)
            self.np_drive = False
            if live:
                m.enqueue(tlp)
        if self.cpl_drive and int(d.cpl_ready.value):
            self.cpl_drive = False
            # A completion whose first beat is taken by an inactive port is dropped whole
            if self.cpl_beat == 0 and not live:
                m.queues[CPL] = [entry for entry in m.queues[CPL] if entry[0] is not self.cpl_src[0]]
            self.cpl_started = True
            self.cpl_beat += 1
            if self.cpl_beat == len(self.cpl_src[0].beats):
                self.cpl_src.pop(0)
                self.cpl_beat = 0
                self.cpl_started = False
                self.cpl_shown = False
        if self.p_drive and int(d.p_ready.value):
            self.p_drive = False
            tlp = self.p_src[0]
            if self.p_beat == 0:
                self.p_live = live
            self.p_live = self.p_live and live
            self.p_beat += 1
            if self.p_beat == len(tlp.beats):
                self.entered.add(self.p_src.pop(0))
                self.p_beat = 0
                if self.p_live:
                    m.enqueue(tlp)
        # Transmit side
        valid = int(d.tx_valid.value)
        ready = int(d.tx_ready.value)
        self.tx_valid_log.append(valid)
        if int(d.stall_err.value):
            self.stall_cycles.append(self.cycle)
        if int(d.txnp_valid.value):
            self.txnp.append(int(d.txnp_tag.value))
        # A link down discards the TLP on TX
        if not self.link_up and not valid:
            self.tx_in_tlp = False
            self.tx_cur = None
        if self.tx_in_tlp and not valid:
            m.errors.append(f"{self.cycle}: gap inside a TX TLP")
        if valid and ready:
            sop, eop = int(d.tx_sop.value), int(d.tx_eop.value)
            if sop == self.tx_in_tlp:
                m.errors.append(f"{self.cycle}: TX sop framing")
            if sop:
                hdr = int(d.tx_hdr.value)
                self.tx_cur = m.transmit(hdr, limits, self.inf, self.cycle)
                self.tx_beat = 0
                if self.tx_cur is not None and self.auto_return:
                    need_h, need_d = self.tx_cur.credits()
                    ht, dt = {P: (PH, PD), NP: (NPH, NPD), CPL: (CPLH, CPLD)}[self.tx_cur.kind]
                    due = self.cycle + self.rng.randint(*self.return_delay)
                    self.returns += [(due, ht, need_h), (due, dt, need_d)]
            if self.tx_cur is not None:
                data, keep = self.tx_cur.beats[min(self.tx_beat, len(self.tx_cur.beats) - 1)]
                got_keep = int(d.tx_keep.value)
                mask = sum(0xFFFFFFFF << (32 * k) for k in range(4) if (keep >> k) & 1)
                if got_keep != keep or (int(d.tx_data.value) & mask) != data:
                    m.errors.append(f"{self.cycle}: TX beat {self.tx_beat} of {self.tx_cur.kind} data")
                if bool(eop) != (self.tx_beat == len(self.tx_cur.beats) - 1):
                    m.errors.append(f"{self.cycle}: TX eop placement")
            self.tx_beat += 1
            self.tx_in_tlp = not eop
        # Flush takes effect after this cycle's transmit
        if flush:
            held = None
            if valid and not ready and int(d.tx_sop.value):
                held = classify(int(d.tx_hdr.value))
            m.flush(held)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, cond, timeout):
        for _ in range(timeout):
            if cond():
                return True
            await self.step()
        return cond()

    def drained(self):
        return (not self.p_src and not self.np_src and not self.cpl_src and self.model.pending() == 0
                and not self.tx_in_tlp)

    def check(self):
        assert not self.model.errors, "\n".join(self.model.errors[:10])


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def random_traffic(dut):
    """Random P, NP and Cpl traffic against scarce credits and backpressure."""
    for seed, ro_en in ((11, 0), (12, 1)):
        tb = Bench(dut, seed)
        rng = tb.rng
        tb.inf = [0, 0, 0, 0, 0, 0]
        tb.limits = [3, 20, 2, 1, 2, 24]
        tb.gap_prob = 0.3
        tb.ready_prob = 0.7
        tb.ro_en = ro_en
        tb.auto_return = True
        await tb.start(clock=(seed == 11))
        addr = 0x1000
        counts = {P: 0, NP: 0, CPL: 0}
        while counts[P] < 120 or counts[NP] < 120 or counts[CPL] < 60:
            kind = rng.choice([k for k, n in ((P, 120), (NP, 120), (CPL, 60)) if counts[k] < n])
            if kind == P:
                tlp = make_mwr(rng, addr + rng.choice([0, 1 << 33]), rng.randint(1, 64))
                tb.p_src.append(tlp)
            elif kind == NP:
                tlp = make_np(rng, counts[NP] % 32, addr)
                tb.np_src.append(tlp)
            else:
                tlp = make_cpl(rng, counts[CPL] % 32, rng.choice([0, 1, 4, 16, 33, 64]), ro=rng.random() < 0.5)
                tb.cpl_src.append(tlp)
            if kind != CPL or rng.random() < 0.7:
                tb.order.append(tlp)
            counts[kind] += 1
            addr += 0x100
        ok = await tb.run_until(tb.drained, 20000)
        tb.check()
        assert ok, f"traffic did not drain: {tb.model.pending()} queued"
        await tb.run(4)
        assert int(dut.idle.value) == 1
        kinds = [k for _, k, _ in tb.model.sent]
        assert kinds.count(P) == 120 and kinds.count(NP) == 120 and kinds.count(CPL) == 60
        tags = [(t.hdr >> 40) & 0x1F for _, k, t in tb.model.sent if k == NP]
        assert tb.txnp == tags


@cocotb.test()
async def np_latency_and_line_rate(dut):
    """NP to TX in 2 cycles on an idle port, then back-to-back TLPs with no idle cycle."""
    tb = Bench(dut, 21)
    rng = tb.rng
    await tb.start()
    await tb.run(4)
    tb.np_src.append(make_np(rng, 3, 0x2000))
    start = tb.cycle + 1
    await tb.run_until(lambda: tb.model.sent, 10)
    tb.check()
    first_tx = tb.model.sent[0][0]
    # handshake in cycle start, first presentation two cycles later
    valid_at = next(i for i in range(start, first_tx + 1) if tb.tx_valid_log[i - 1])
    assert valid_at - start <= 2, f"NP took {valid_at - start} cycles"

    # Queue behind closed credits, then open them at once
    tb.inf = [0] * 6
    tb.limits = list(tb.model.used)
    total_beats = 0
    for i in range(6):
        tlp = make_mwr(rng, 0x10000 + 0x100 * i, rng.randint(1, 64))
        tb.p_src.append(tlp)
        total_beats += len(tlp.beats)
        tb.np_src.append(make_np(rng, i, 0x3000 + 4 * i))
        total_beats += 1
        tlp = make_cpl(rng, i, rng.choice([0, 8, 64]))
        tb.cpl_src.append(tlp)
        total_beats += len(tlp.beats)
    await tb.run_until(lambda: not tb.p_src and not tb.np_src and len(tb.cpl_src) <= 1, 500)
    await tb.run(10)
    sent_before = len(tb.model.sent)
    tb.inf = [1] * 6
    await tb.step()
    log_start = len(tb.tx_valid_log)
    await tb.run_until(tb.drained, 500)
    tb.check()
    log = tb.tx_valid_log[log_start:]
    first = log.index(1)
    busy = log[first:first + total_beats]
    assert len(tb.model.sent) - sent_before == 18
    assert all(busy), f"idle cycles between queued TLPs: {busy.count(0)}"


@cocotb.test()
async def np_long_wait(dut):
    """An NP and a Cpl held for credits while 200 posted TLPs pass are still sent."""
    tb = Bench(dut, 31)
    rng = tb.rng
    tb.inf = [0, 1, 0, 1, 0, 1]
    tb.limits = [0] * 6
    await tb.start()
    first = make_mwr(rng, 0x4400, 4)
    waiting = make_np(rng, 7, 0x4000)
    completion = make_cpl(rng, 8, 2)
    tb.p_src.append(first)
    tb.np_src.append(waiting)
    tb.cpl_src.append(completion)
    tb.order = [first, waiting, completion]
    await tb.run(20)
    assert not tb.model.sent
    tb.limits[PH] = 1
    await tb.run(10)
    tb.inf[PH] = 1
    for i in range(200):
        tb.p_src.append(make_mwr(rng, 0x8000 + 4 * i, 1))
    ok = await tb.run_until(lambda: not tb.p_src and tb.model.p_done == 201, 3000)
    assert ok
    assert all(k == P for _, k, _ in tb.model.sent)
    tb.limits[NPH] = 1
    tb.limits[CPLH] = 1
    ok = await tb.run_until(tb.drained, 50)
    tb.check()
    assert ok, "NP or Cpl lost its eligibility during the long wait"


@cocotb.test()
async def relaxed_completion(dut):
    """A Cpl with RO passes a blocked posted write only with relaxed ordering on."""
    for ro_en in (1, 0):
        tb = Bench(dut, 41 + ro_en)
        rng = tb.rng
        tb.inf = [0, 1, 1, 1, 1, 1]
        tb.limits = [0] * 6
        tb.ro_en = ro_en
        await tb.start(clock=(ro_en == 1))
        tb.p_src.append(make_mwr(rng, 0x5000, 8))
        await tb.run(20)
        tb.cpl_src.append(make_cpl(rng, 1, 4, ro=True))
        tb.cpl_src.append(make_cpl(rng, 2, 4, ro=False))
        await tb.run(60)
        kinds = [k for _, k, _ in tb.model.sent]
        assert kinds == ([CPL] if ro_en else []), kinds
        tb.limits[PH] = 1
        ok = await tb.run_until(tb.drained, 100)
        tb.check()
        assert ok
        kinds = [k for _, k, _ in tb.model.sent]
        assert kinds == ([CPL, P, CPL] if ro_en else [P, CPL, CPL]), kinds


@cocotb.test()
async def flush_and_relink(dut):
    """Flush drops queued P and NP, the TLP on TX finishes, and a new link starts clean."""
    tb = Bench(dut, 51)
    rng = tb.rng
    tb.inf = [1, 1, 0, 1, 1, 1]
    await tb.start()
    tb.ready_prob = 0.0
    for i in range(4):
        tb.p_src.append(make_mwr(rng, 0x6000 + 0x100 * i, 16))
        tb.np_src.append(make_np(rng, i, 0x7000 + 4 * i))
    await tb.run_until(lambda: not tb.p_src and not tb.np_src, 200)
    tb.cpl_src.append(make_cpl(rng, 9, 0))
    await tb.run(5)
    assert int(dut.tx_valid.value) and classify(int(dut.tx_hdr.value)) == P
    # Containment: flush with the port going inactive in the same cycle
    tb.flush_now = 1
    tb.active = 0
    await tb.step()
    tb.flush_now = 0
    tb.ready_prob = 1.0
    await tb.run(300)
    tb.check()
    kinds = [k for _, k, _ in tb.model.sent]
    assert kinds == [P], kinds
    assert not tb.tx_in_tlp and not int(dut.tx_valid.value)
    assert not tb.cpl_src, "a completion offered to an inactive port is taken and dropped"
    # Requests offered to the inactive port are taken and dropped
    tb.np_src.append(make_np(rng, 10, 0x7200))
    tb.p_src.append(make_mwr(rng, 0x6a00, 8))
    await tb.run_until(lambda: not tb.p_src and not tb.np_src, 100)
    await tb.run(10)
    assert not tb.p_src and not tb.np_src
    # Link down and up again with just enough new credits
    tb.link_up = 0
    await tb.run(3)
    tb.inf = [0] * 6
    tb.limits = [1, 1, 1, 1, 1, 0]
    tb.link_up = 1
    tb.active = 1
    tb.model.reset_credits()
    tb.np_src.append(make_np(rng, 12, 0x7100))
    tb.p_src.append(make_mwr(rng, 0x6800, 4))
    ok = await tb.run_until(tb.drained, 300)
    tb.check()
    assert ok
    await tb.run(3)
    assert int(dut.idle.value) == 1

    # Flush while a posted TLP is half written into an empty queue
    tb.inf = [1] * 6
    tb.p_pause_at = 3
    tb.p_src.append(make_mwr(rng, 0x6c00, 64))
    await tb.run(20)
    assert tb.p_beat == 3, "posted source should be paused inside its TLP"
    tb.flush_now = 1
    tb.active = 0
    await tb.step()
    tb.flush_now = 0
    tb.p_pause_at = None
    await tb.run_until(lambda: not tb.p_src, 100)
    tb.link_up = 0
    await tb.run(3)
    tb.link_up = 1
    tb.active = 1
    tb.model.reset_credits()
    for i in range(5):
        tb.p_src.append(make_mwr(rng, 0x6d00 + 0x100 * i, rng.randint(1, 64)))
    ok = await tb.run_until(tb.drained, 400)
    tb.check()
    assert ok
    assert [k for _, k, _ in tb.model.sent[-5:]] == [P] * 5
    await tb.run(3)
    assert int(dut.idle.value) == 1


@cocotb.test()
async def link_down_discards_held(dut):
    """A TLP held on TX at a link down is never sent, and the new link starts within its limits."""
    tb = Bench(dut, 71)
    rng = tb.rng
    await tb.start()
    tag = 0
    # Held at its first beat, or cut after its first beat was sent
    for case in ("cpl", "np", "p", "p_started", "cpl_started"):
        tb.inf = [1] * 6
        tb.ready_prob = 0.0
        tb.auto_return = False
        if case.startswith("cpl"):
            tb.cpl_src.append(make_cpl(rng, 20 + tag, 64))
        elif case == "np":
            tb.np_src.append(make_np(rng, 20 + tag, 0x8000))
        else:
            tb.p_src.append(make_mwr(rng, 0x8100, 32))
        ok = await tb.run_until(lambda: int(dut.tx_valid.value), 100)
        assert ok, f"{case}: nothing presented on TX"
        if case.endswith("started"):
            tb.ready_prob = 1.0
            await tb.run_until(lambda: tb.tx_in_tlp, 10)
            tb.ready_prob = 0.0
            await tb.run(2)
            assert tb.tx_in_tlp and int(dut.tx_valid.value) and not int(dut.tx_sop.value), case
            old = tb.tx_cur
        else:
            old = tb.model.queues[classify(int(dut.tx_hdr.value))][0][0]
        sent = len(tb.model.sent)
        txnp = len(tb.txnp)

        # Surprise link down for two cycles, flushed and inactive
        tb.flush_now = 1
        tb.active = 0
        tb.link_up = 0
        await tb.step()
        tb.flush_now = 0
        await tb.step()
        assert not int(dut.tx_valid.value), f"{case}: held TLP still presented with the link down"
        tb.model.queues = {P: [], NP: [], CPL: []}
        tb.model.p_done = tb.model.p_committed

        # New link with small limits and slow returns
        tb.inf = [0] * 6
        tb.limits = [1, 4, 1, 1, 1, 4]
        tb.auto_return = True
        tb.return_delay = (20, 40)
        tb.link_up = 1
        tb.active = 1
        tb.ready_prob = 0.7
        tb.model.reset_credits()
        tb.cpl_src.append(make_cpl(rng, 40 + tag, 16))
        tb.cpl_src.append(make_cpl(rng, 41 + tag, 16))
        tb.np_src.append(make_np(rng, 42 + tag, 0x8200))
        tb.p_src.append(make_mwr(rng, 0x8300, 16))
        tb.p_src.append(make_mwr(rng, 0x8400, 8))
        ok = await tb.run_until(tb.drained, 600)
        tb.check()
        assert ok, f"{case}: traffic after the relink did not drain"
        after = [t for _, _, t in tb.model.sent[sent:]]
        assert old not in after, f"{case}: stale TLP sent after the relink"
        assert len(after) == 5, f"{case}: {len(after)} TLPs sent after the relink"
        assert 20 + tag not in tb.txnp[txnp:], f"{case}: stale request tag started"
        await tb.run(3)
        assert int(dut.idle.value) == 1, case
        tag += 1


@cocotb.test()
async def transmit_stall(dut):
    """A head held past the timeout raises one stall pulse, not earlier."""
    tb = Bench(dut, 61)
    rng = tb.rng
    tb.inf = [1, 1, 0, 1, 1, 1]
    tb.limits = [0] * 6
    tb.cto_us = 3
    await tb.start()
    tb.tick_period = 8
    tb.np_src.append(make_np(rng, 5, 0x9000))
    await tb.run_until(lambda: not tb.np_src, 10)
    entered = tb.cycle
    await tb.run(120)
    assert len(tb.stall_cycles) == 1, tb.stall_cycles
    waited = tb.stall_cycles[0] - entered
    assert 3 * 8 <= waited <= 5 * 8, waited
    tb.limits[NPH] = 1
    ok = await tb.run_until(tb.drained, 20)
    tb.check()
    assert ok
    await tb.run(100)
    assert len(tb.stall_cycles) == 1


@cocotb.test()
async def completion_grant_cycles(dut):
    """A Cpl goes in its first cycle with room for a 4 KB completion, else one cycle later."""
    tb = Bench(dut, 81)
    rng = tb.rng
    await tb.start()
    await tb.run(4)
    # Data credits: infinite, finite with room for 4 KB, finite with 8 credits
    for tag, (inf, room, wait) in enumerate(((1, 0, 0), (0, 300, 0), (0, 8, 1))):
        tb.inf[CPLD] = inf
        tb.limits[CPLD] = tb.model.used[CPLD] + room
        await tb.run(3)
        tlp = make_cpl(rng, tag, 4)
        tb.cpl_src.append(tlp)
        shown = taken = None
        for _ in range(10):
            await tb.step()
            if shown is None and tlp in tb.entered:
                shown = tb.cycle
            if taken is None and (tb.cpl_started or tlp not in tb.cpl_src):
                taken = tb.cycle
        tb.check()
        assert shown is not None and taken is not None, f"completion {tag} not taken"
        assert taken - shown == wait, f"completion {tag} taken {taken - shown} cycles after its sop"


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------
def sources():
    files = []
    for line in (REPO / "rtl" / "snd_rc.f").read_text().split():
        if line.startswith("rtl/") and line.endswith(".sv") and "/top/" not in line:
            files.append(REPO / line)
    for flist in ("sched.f", "sched_chk.f"):
        files += [REPO / f for f in (REPO / "rtl" / "sched" / flist).read_text().split()]
    files.append(Path(__file__).parent / "snd_ds_sched_tb.sv")
    return files


def test_sched():
    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="snd_ds_sched_tb",
        build_dir=BUILD / "sim",
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint",
                    "-Wno-style", "-O2"],
        always=False,
    )
    runner.test(
        hdl_toplevel="snd_ds_sched_tb",
        test_module="test_sched",
        test_dir=Path(__file__).parent,
        build_dir=BUILD / "sim",
        results_xml=str(BUILD / "results.xml"),
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{POWER_UP_SEED}"],
    )


if __name__ == "__main__":
    os.chdir(REPO)
    test_sched()
