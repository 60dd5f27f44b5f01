# =============================================================================
# test_tracker.py
# Completion tracker unit tests against the reference model
# =============================================================================

import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = Path(os.environ.get("SND_RTL_DIR", ROOT / "rtl"))
BUILD = Path(os.environ.get("SND_BUILD_DIR", ROOT / "build" / "tracker"))
if str(HERE) not in sys.path:
    sys.path.insert(0, str(HERE))

from tracker_model import (  # noqa: E402
    CPL_CA, CPL_CRS, CPL_SC, CPL_UR, CRS_VID_DATA, ERR_CPL_TIMEOUT, ERR_HOST_STALL, FT_CPL, FT_CPLD,
    FT_CPLDLK, REL_CRS, REL_OK, RING_LINES, TAG_VALUES, TAGS_IN_FLIGHT, Completion, Request,
    TrackerModel, cfg_completion, cpl_header, hdr_fields, read_completion, split_read,
    status_completion)

REQ_ID = 0x0008
MPS = 256
SEED = 0x7A61
# SND_UNIT_SEED replaces the seed of the random power-up state
POWER_UP_SEED = int(os.environ.get("SND_UNIT_SEED", str(SEED)), 0)


# =============================================================================
# Environment
# =============================================================================
class Beat:
    def __init__(self, cpl, sop, eop, data, keep):
        self.cpl = cpl
        self.sop = sop
        self.eop = eop
        self.data = data
        self.keep = keep


class Env:
    """Drives one tracker cycle by cycle: inputs at the falling edge, outputs read there too."""

    def __init__(self, dut, seed, rcb=64, cto=50000, tick_period=0, crs_vis=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rcb = rcb
        self.cto = cto
        self.crs_vis = crs_vis
        self.model = TrackerModel(dut._log, REQ_ID, cto, crs_vis)
        self.cycle = 0
        self.tick_period = tick_period
        self.tick_phase = self.rng.randrange(max(tick_period, 1))
        self.tick_cycles = []
        self.link_up = 1
        self.flush_at = set()
        self.post_seq = 0
        self.retired = 0
        self.fence_auto = True
        self.rx = deque()
        self.in_tlp = False
        self.sop_req = None
        self.alloc_q = deque()
        self.txnp_q = deque()
        self.txnp_delay = (1, 6)
        self.reads = deque()
        self.read_pending = None
        self.ring_used = deque()
        self.ring_next = 0
        self.ring_free = RING_LINES
        self.entries = {False: deque(range(TAGS_IN_FLIGHT)), True: deque(range(TAGS_IN_FLIGHT))}
        self.rel_log = []
        self.err_log = []
        self.alloc_log = []
        self.txnp_log = {}
        self.busy_log = []
        self.lines_checked = 0

    # -------------------------------------------------------------------------
    # Setup
    # -------------------------------------------------------------------------
    async def start(self):
        d = self.dut
        # rst_n and clk take their values before the first evaluation, so the
        # checker never samples the random power-up state at time zero.
        d.rst_n.value = Immediate(0)
        d.clk.value = Immediate(0)
        Clock(d.clk, 10, unit="ns").start(start_high=False)
        d.req_id.value = REQ_ID
        d.rcb_128.value = 1 if self.rcb == 128 else 0
        d.crs_vis.value = self.crs_vis
        d.cto_us.value = self.cto
        self.idle_inputs()
        for _ in range(4):
            await FallingEdge(d.clk)
        d.rst_n.value = 1
        self.record_fence(0)

    def idle_inputs(self):
        d = self.dut
        rng = self.rng
        d.tick.value = 0
        d.link_up.value = self.link_up
        d.flush.value = 0
        d.alloc_valid.value = 0
        d.alloc_cfg.value = rng.randrange(2)
        d.alloc_write.value = rng.randrange(2)
        d.alloc_vid.value = rng.randrange(2)
        d.alloc_entry.value = rng.randrange(16)
        d.alloc_line.value = rng.randrange(256)
        d.alloc_bytes.value = rng.randrange(1024)
        d.alloc_lower.value = rng.randrange(128)
        d.ring_rd_en.value = 0
        d.ring_rd_line.value = rng.randrange(256)
        d.rxc_valid.value = 0
        d.rxc_sop.value = rng.randrange(2)
        d.rxc_eop.value = rng.randrange(2)
        d.rxc_hdr.value = rng.getrandbits(128)
        d.rxc_data.value = rng.getrandbits(128)
        d.rxc_keep.value = rng.randrange(16)
        d.rxc_bad.value = rng.randrange(2)
        d.rxc_poison.value = rng.randrange(2)
        d.rxc_stamp.value = rng.randrange(256)
        d.rxc_no_wait.value = rng.randrange(2)
        d.rxc_busy.value = 0
        d.txnp_valid.value = 0
        d.txnp_tag.value = rng.randrange(32)
        d.retired.value = self.retired % 256

    def record_fence(self, cycle):
        self.model.retired[cycle] = self.retired % 256

    # -------------------------------------------------------------------------
    # Requests
    # -------------------------------------------------------------------------
    def new_read(self, size=None, addr=None, txnp=True):
        rng = self.rng
        if size is None:
            size = rng.choice([rng.randrange(1, 17), rng.randrange(1, 129), rng.randrange(1, 513)])
        if addr is None:
            addr = rng.randrange(1 << 20)
            # An MRd never crosses an MRRS-aligned 512-byte block
            if (addr % 512) + size > 512:
                addr -= (addr % 512) + size - 512
        req = Request(entry=self.entries[False].popleft(), addr=addr, size=size,
                      data=bytes(rng.randrange(256) for _ in range(size)))
        req.auto_txnp = txnp
        self.alloc_q.append(req)
        return req

    def new_cfg(self, write=False, vid=False, txnp=True):
        req = Request(entry=self.entries[write].popleft(), addr=0, size=4,
                      data=bytes(self.rng.randrange(256) for _ in range(4)), cfg=True,
                      write=write, vid=vid)
        req.auto_txnp = txnp
        self.alloc_q.append(req)
        return req

    def send(self, cpl, stamp=None, no_wait=False, poison=False, bad=False, gaps=0.0):
        cpl.stamp = stamp
        cpl.no_wait = no_wait
        cpl.poison = poison
        cpl.bad = bad
        dws = cpl.payload
        count = max(1, (len(dws) + 3) // 4)
        for k in range(count):
            chunk = dws[4 * k:4 * k + 4]
            data = self.rng.getrandbits(128)
            for i, value in enumerate(chunk):
                data &= ~(0xFFFFFFFF << (32 * i))
                data |= value << (32 * i)
            self.rx.append(Beat(cpl, k == 0, k == count - 1, data, (1 << len(chunk)) - 1))
            if k < count - 1:
                while self.rng.random() < gaps:
                    self.rx.append(None)

    def rx_idle(self):
        return not self.rx and not self.in_tlp

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    async def step(self, count=1):
        for _ in range(count):
            await self.one_cycle()

    async def one_cycle(self):
        d = self.dut
        rng = self.rng
        model = self.model
        await FallingEdge(d.clk)
        self.cycle += 1
        n = self.cycle

        # Outputs of the cycle
        if int(d.rel_valid.value):
            rel = (n, int(d.rel_entry.value), int(d.rel_write.value), int(d.rel_status.value),
                   int(d.rel_last.value), int(d.rel_line.value), int(d.rel_lines.value))
            self.rel_log.append(rel)
            result = model.on_release(*rel)
            if result is not None:
                self.after_release(*result)
        err = int(d.err.value)
        want = model.expected_err.pop(n, 0)
        if err != want:
            model.fail(f"cycle {n}: error events {err:#x}, expected {want:#x}")
        if err:
            self.err_log.append((n, err))
        if int(d.err_hdr_valid.value):
            want_hdr = model.expected_hdr.pop(n, None)
            if int(d.err_hdr.value) != want_hdr:
                model.fail(f"cycle {n}: error header differs")
        if self.read_pending is not None:
            self.check_line(*self.read_pending, int(d.ring_rd_data.value))
            self.read_pending = None
        self.busy_log.append((int(d.busy.value), int(d.idle.value)))

        self.idle_inputs()

        # Tick and containment
        tick = 0
        if self.tick_period and n % self.tick_period == self.tick_phase:
            tick = 1
            self.tick_cycles.append(n)
        d.tick.value = tick
        flush = 1 if n in self.flush_at else 0
        d.flush.value = flush
        d.link_up.value = self.link_up

        # Allocation
        if self.alloc_q and int(d.alloc_ready.value):
            req = self.alloc_q[0]
            if self.ring_free >= req.span:
                self.alloc_q.popleft()
                req.line = self.ring_next
                self.ring_next = (self.ring_next + req.span) % RING_LINES
                self.ring_free -= req.span
                self.ring_used.append(req)
                d.alloc_valid.value = 1
                d.alloc_cfg.value = int(req.cfg)
                d.alloc_write.value = int(req.write)
                d.alloc_vid.value = int(req.vid)
                d.alloc_entry.value = req.entry
                d.alloc_line.value = req.line
                d.alloc_bytes.value = req.alloc_bytes
                d.alloc_lower.value = req.alloc_lower
                tag = int(d.alloc_tag.value)
                model.on_alloc(n, req, tag)
                self.alloc_log.append((n, tag))
                if req.auto_txnp:
                    self.txnp_q.append((n + rng.randrange(*self.txnp_delay), tag))

        # Request sent
        if self.txnp_q and self.txnp_q[0][0] <= n:
            _, tag = self.txnp_q.popleft()
            d.txnp_valid.value = 1
            d.txnp_tag.value = tag
            model.on_txnp(n, tag)
            self.txnp_log[tag] = n

        # Posted arrivals and retirement
        if self.fence_auto:
            if rng.random() < 0.3 and (self.post_seq - self.retired) < 100:
                self.post_seq += 1
            if rng.random() < 0.25 and self.retired < self.post_seq:
                self.retired += 1
        d.retired.value = self.retired % 256
        self.record_fence(n)

        # Completion beat
        busy = 0
        if self.rx:
            beat = self.rx.popleft()
            if beat is None:
                busy = int(self.in_tlp)
            else:
                cpl = beat.cpl
                busy = 1
                d.rxc_valid.value = 1
                d.rxc_sop.value = int(beat.sop)
                d.rxc_eop.value = int(beat.eop)
                d.rxc_data.value = beat.data
                d.rxc_keep.value = beat.keep
                if beat.sop:
                    d.rxc_hdr.value = cpl.hdr
                    f = hdr_fields(cpl.hdr)
                    self.sop_req = model.in_flight(n, f["tag"] & 31)
                    self.in_tlp = True
                if beat.eop:
                    if cpl.stamp is None:
                        cpl.stamp = self.post_seq % 256
                    d.rxc_bad.value = int(cpl.bad)
                    d.rxc_poison.value = int(cpl.poison)
                    d.rxc_stamp.value = cpl.stamp % 256
                    d.rxc_no_wait.value = int(cpl.no_wait)
                    cpl.result = model.on_eop(n, cpl, self.sop_req)
                    cpl.eop_cycle = n
                    self.in_tlp = False
        d.rxc_busy.value = busy

        # Ring read of released lines
        if self.reads:
            line, req, index = self.reads.popleft()
            d.ring_rd_en.value = 1
            d.ring_rd_line.value = line
            self.read_pending = (req, index)

        model.end_cycle(n, tick, flush, self.link_up, busy)
        model.overdue(n)
        self.free_ring()

    # -------------------------------------------------------------------------
    # Ring contents
    # -------------------------------------------------------------------------
    def after_release(self, req, first, stop, status):
        if status != REL_OK or req.write:
            return
        for index in range(first, stop):
            self.reads.append(((req.line + index) % RING_LINES, req, index))
            req.reads_left += 1

    def check_line(self, req, index, data):
        req.reads_left -= 1
        self.lines_checked += 1
        if req.cfg:
            want = CRS_VID_DATA if getattr(req, "crs_fill", False) else \
                int.from_bytes(req.data[:4], "little")
            if data & 0xFFFFFFFF != want:
                self.model.fail(f"tag {req.tag}: configuration data {data & 0xFFFFFFFF:#x}, "
                                f"expected {want:#x}")
            return
        base = (req.addr & ~15) + 16 * index
        for j in range(16):
            address = base + j
            if req.addr <= address < req.addr + req.size:
                got = (data >> (8 * j)) & 0xFF
                if got != req.data[address - req.addr]:
                    self.model.fail(f"tag {req.tag} line {index} byte {j}: {got:#04x}, expected "
                                    f"{req.data[address - req.addr]:#04x}")
                    return

    def free_ring(self):
        # Table entries come back when their request is done, ring lines in request order
        for req in self.ring_used:
            done = (req.freed or req.ended_by == "flush") and req.reads_left == 0
            if done and not getattr(req, "entry_back", False):
                req.entry_back = True
                self.entries[req.write].append(req.entry)
        while self.ring_used and getattr(self.ring_used[0], "entry_back", False):
            req = self.ring_used.popleft()
            self.ring_free += req.span

    # -------------------------------------------------------------------------
    # Ending
    # -------------------------------------------------------------------------
    async def drain(self, limit=4000):
        for _ in range(limit):
            if (not self.alloc_q and not self.rx and not self.in_tlp and not self.reads
                    and not self.model.by_tag and self.read_pending is None):
                break
            if self.fence_auto and self.retired < self.post_seq:
                self.retired += 1
            await self.one_cycle()
        await self.step(4)
        left = [(r.tag, r.outcome) for r in self.model.by_tag.values()]
        if left:
            self.model.fail(f"requests never ended: {left}")

    def finish(self):
        self.dut._log.info(f"counts {self.model.counts}, lines checked {self.lines_checked}")
        assert not self.model.failures, f"{len(self.model.failures)} failures, first: " \
                                        f"{self.model.failures[0]}"


async def wait_for(env, predicate, limit=2000):
    for _ in range(limit):
        if predicate():
            return
        await env.one_cycle()
    raise AssertionError("condition not reached")


async def wait_device(env, device, limit=2000):
    """Answers every request, including those not yet allocated or sent."""
    for _ in range(limit):
        if not (device.pending or env.rx or env.in_tlp or env.alloc_q or env.model.by_tag):
            return
        device.poll()
        await env.one_cycle()
    raise AssertionError("device completions not sent")


async def wait_alloc(env, req, limit=400):
    await wait_for(env, lambda: req.tag >= 0, limit)


async def wait_txnp(env, req, limit=400):
    await wait_alloc(env, req, limit)
    await wait_for(env, lambda: req.txnp_cycle >= 0, limit)


async def link_down(env, cycles=4):
    """Link low for a few cycles with the flush in the first, as containment gives it."""
    env.link_up = 0
    env.flush_at.add(env.cycle + 1)
    await env.step(cycles)
    env.link_up = 1
    return env.cycle


async def reuse_every_value(env, since):
    """Two rounds of sixteen reads held in flight, once the free list has taken every value."""
    await env.step(TAG_VALUES + 8)
    for round_index in range(2):
        reqs = [env.new_read(size=8, addr=0x40000 + 0x1000 * round_index + 0x40 * i)
                for i in range(TAGS_IN_FLIGHT)]
        await wait_for(env, lambda reqs=reqs: all(r.tag >= 0 for r in reqs), limit=400)
        for req in reqs:
            await wait_txnp(env, req)
            env.send(read_completion(req, req.addr, req.addr + 8, REQ_ID, env.rng))
        await env.drain()
        assert all(r.outcome == ["OK"] for r in reqs)
    reused = {t for c, t in env.alloc_log if c > since}
    assert reused == set(range(TAG_VALUES)), f"values after link down {sorted(reused)}"


# =============================================================================
# Traffic
# =============================================================================
class Device:
    """Answers sent requests with split completions, interleaved across tags."""

    def __init__(self, env, error_rate=0.0, gaps=0.2):
        self.env = env
        self.error_rate = error_rate
        self.gaps = gaps
        self.pending = {}

    def poll(self):
        env = self.env
        rng = env.rng
        for req in list(env.model.by_tag.values()):
            if req.txnp_cycle >= 0 and req.live and req.tag not in self.pending \
                    and not getattr(req, "answered", False):
                req.answered = True
                self.pending[req.tag] = deque(self.completions(req))
        if len(env.rx) > 2 or not self.pending:
            return
        tag = rng.choice(sorted(self.pending))
        queue = self.pending[tag]
        kind, cpl = queue.popleft()
        if not queue:
            del self.pending[tag]
        no_wait = rng.random() < 0.15
        env.send(cpl, no_wait=no_wait, poison=(kind == "poison"), gaps=self.gaps)

    def completions(self, req):
        env = self.env
        rng = env.rng
        roll = rng.random()
        if req.cfg:
            if roll < self.error_rate:
                return [("status", cfg_completion(req, REQ_ID, rng.choice([CPL_UR, CPL_CA])))]
            return [("ok", cfg_completion(req, REQ_ID))]
        parts = split_read(req, env.rcb, MPS, rng)
        out = []
        remain = req.size
        for start, stop in parts:
            if roll < self.error_rate and start != req.addr:
                if rng.random() < 0.5:
                    out.append(("poison", read_completion(req, start, stop, REQ_ID, rng)))
                else:
                    hdr = cpl_header(FT_CPL, 0, rng.choice([CPL_UR, CPL_CA]), remain, REQ_ID,
                                     req.tag, start & 0x7F)
                    out.append(("status", Completion(hdr=hdr, payload=[], request=req)))
                break
            out.append(("ok", read_completion(req, start, stop, REQ_ID, rng)))
            remain -= stop - start
        return out


async def run_traffic(env, count, cfg_share=0.1, error_rate=0.0, gaps=0.2):
    device = Device(env, error_rate, gaps)
    made = 0
    while made < count:
        while made < count and env.entries[False] and env.entries[True] \
                and len(env.alloc_q) < 2:
            if env.rng.random() < cfg_share:
                env.new_cfg(write=env.rng.random() < 0.5)
            else:
                env.new_read()
            made += 1
        device.poll()
        await env.one_cycle()
    for _ in range(20000):
        device.poll()
        if not device.pending and not env.alloc_q and not env.model.by_tag:
            break
        await env.one_cycle()
    await env.drain()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def split_completions_rcb64(dut):
    """Random reads split at RCB 64 and interleaved across tags, data and fences checked."""
    env = Env(dut, SEED + 1, rcb=64)
    await env.start()
    await run_traffic(env, 260, cfg_share=0.1)
    env.finish()


@cocotb.test()
async def split_completions_rcb128(dut):
    """The same at RCB 128 with long idle gaps inside completions and error completions."""
    env = Env(dut, SEED + 2, rcb=128)
    await env.start()
    await run_traffic(env, 220, cfg_share=0.1, error_rate=0.1, gaps=0.5)
    req = env.new_read(size=256, addr=0x2000)
    await wait_txnp(env, req)
    short = read_completion(req, req.addr, req.addr + 32, REQ_ID, env.rng)
    env.send(short)
    await wait_for(env, lambda: hasattr(short, "result"))
    assert short.result == "malformed"
    for start, stop in split_read_fixed(req, 128):
        env.send(read_completion(req, start, stop, REQ_ID, env.rng))
    await env.drain()
    assert req.outcome == ["OK", "OK"], req.outcome
    env.finish()


@cocotb.test()
async def release_latency(dut):
    """A completion whose fence is met is released in the cycle after its last beat."""
    env = Env(dut, SEED + 3)
    env.fence_auto = False
    await env.start()
    for size in (8, 16, 64, 200):
        req = env.new_read(size=size, addr=0x1000 + 4)
        await wait_txnp(env, req)
        cpl = read_completion(req, req.addr, req.addr + size, REQ_ID, env.rng)
        env.send(cpl)
        await wait_for(env, lambda: req.freed)
        rel = req.releases[-1]
        assert rel[0] == cpl.eop_cycle + 1, f"release at {rel[0]}, last beat at {cpl.eop_cycle}"
    await env.drain()
    env.finish()


@cocotb.test()
async def tag_exhaustion(dut):
    """Sixteen tags in flight stop allocation, and values come back in free order."""
    env = Env(dut, SEED + 4)
    env.fence_auto = False
    await env.start()
    reqs = [env.new_read(size=16, addr=0x100 * i) for i in range(TAGS_IN_FLIGHT)]
    await env.step(TAGS_IN_FLIGHT + 2)
    assert [r.tag for r in reqs] == list(range(TAGS_IN_FLIGHT))
    await env.step(8)
    assert int(dut.alloc_ready.value) == 0, "alloc_ready with 16 tags in flight"
    assert int(dut.busy.value) == 1 and int(dut.idle.value) == 0

    # One more waits until a tag is freed
    extra = env.new_cfg(write=True)
    await env.step(10)
    assert extra.tag < 0, "allocation beyond 16 tags in flight"
    order = [5, 0, 9]
    for index in order:
        req = reqs[index]
        env.send(read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng))
        await wait_for(env, lambda req=req: req.freed)
    await wait_alloc(env, extra)
    assert extra.tag == 16, f"next value {extra.tag}, expected 16"

    # Values 17..31 first, then the freed ones in the order they were freed
    more = [env.new_read(size=16, addr=0x8000 + 0x40 * i) for i in range(2)]
    await env.step(6)
    assert [r.tag for r in more] == [17, 18]
    for req in reqs + more:
        if not req.freed:
            env.send(read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng))
    env.send(cfg_completion(extra, REQ_ID))
    await wait_for(env, lambda: not env.model.by_tag and not env.rx)
    later = [env.new_read(size=4, addr=0x9000 + 0x40 * i) for i in range(TAGS_IN_FLIGHT)]
    await wait_for(env, lambda: all(r.tag >= 0 for r in later))
    want = list(range(19, 32)) + [5, 0, 9]
    assert [r.tag for r in later] == want, f"{[r.tag for r in later]} != {want}"
    for req in later:
        await wait_txnp(env, req)
        env.send(read_completion(req, req.addr, req.addr + 4, REQ_ID, env.rng))
    await env.drain()
    assert int(dut.busy.value) == 0 and int(dut.idle.value) == 1
    env.finish()


@cocotb.test()
async def timer_window(dut):
    """A timer fires after the programmed ticks and no more than one tick later."""
    period = 8
    cto = 3
    env = Env(dut, SEED + 5, cto=cto, tick_period=period)
    await env.start()
    reqs = []
    for i in range(24):
        req = env.new_read(size=32, addr=0x200 * i)
        reqs.append(req)
        await wait_txnp(env, req)
        await env.step(env.rng.randrange(1, 12))
    await wait_for(env, lambda: all(r.freed for r in reqs), limit=3000)
    for req in reqs:
        assert req.outcome == ["TIMEOUT"], req.outcome
        fired = [c for c, e in env.err_log if e & (1 << ERR_CPL_TIMEOUT) and c - 1 >= req.txnp_cycle]
        expiry = req.expire_cycle
        assert expiry + 1 in fired, f"tag {req.tag}: no timeout event at {expiry + 1}"
        elapsed = expiry - req.txnp_cycle
        assert cto * period <= elapsed <= (cto + 1) * period + 1, \
            f"tag {req.tag}: fired {elapsed} cycles after the request, tick {period}"
    await env.drain()
    env.finish()


def predict_expiry(env, req):
    """Cycle in which a sent request's timer expires, from the tick schedule."""
    left = req.ticks_left
    cycle = env.cycle
    while left:
        cycle += 1
        if cycle % env.tick_period == env.tick_phase:
            left -= 1
    return cycle + 1


async def arm_expiry(env, size):
    """A sent request and the cycle its timer expires."""
    req = env.new_read(size=size, addr=0x3000 + 8)
    await wait_txnp(env, req)
    await wait_for(env, lambda: req.expire_cycle >= 0, limit=2000)
    return req


async def send_at(env, req, cpl, eop_cycle):
    """Present a single-beat completion so that its last beat lands in eop_cycle."""
    while env.cycle < eop_cycle - 1:
        await env.one_cycle()
    env.send(cpl)
    await env.one_cycle()
    assert cpl.eop_cycle == eop_cycle


@cocotb.test()
async def expiry_same_cycle(dut):
    """Completion in the cycle its timer expires is taken; one cycle later it is late."""
    period = 6
    env = Env(dut, SEED + 6, cto=2, tick_period=period)
    env.fence_auto = False
    await env.start()

    # Final completion in the expiry cycle: accepted, the timer never fires
    req = await arm_expiry(env, 12)
    cpl = read_completion(req, req.addr, req.addr + 12, REQ_ID, env.rng)
    await send_at(env, req, cpl, req.expire_cycle)
    await wait_for(env, lambda: req.freed)
    assert cpl.result == "accepted" and req.outcome == ["OK"], req.outcome

    # One cycle after: unexpected, and the request times out
    req = await arm_expiry(env, 12)
    cpl = read_completion(req, req.addr, req.addr + 12, REQ_ID, env.rng)
    await send_at(env, req, cpl, req.expire_cycle + 1)
    await wait_for(env, lambda: req.freed)
    assert cpl.result == "unexpected" and req.outcome == ["TIMEOUT"], req.outcome

    # A completion that is not the last, in the expiry cycle: its bytes are taken, the rest times out
    req = env.new_read(size=100, addr=0x5000 + 0x30)
    await wait_txnp(env, req)
    await wait_for(env, lambda: req.expire_cycle >= 0, limit=2000)
    cpl = read_completion(req, req.addr, 0x5040, REQ_ID, env.rng)
    await send_at(env, req, cpl, req.expire_cycle)
    await wait_for(env, lambda: req.freed)
    assert req.outcome == ["OK", "TIMEOUT"], req.outcome

    # A multi-beat completion whose timer expires before its last beat is unexpected
    for size, lead in ((64, 0), (64, 1), (64, 2), (32, 0)):
        req = env.new_read(size=size, addr=0x6000)
        await wait_txnp(env, req)
        expiry = predict_expiry(env, req)
        while env.cycle < expiry - lead - 1:
            await env.one_cycle()
        cpl = read_completion(req, req.addr, req.addr + size, REQ_ID, env.rng)
        env.send(cpl)
        await wait_for(env, lambda: req.freed and hasattr(cpl, "result"))
        assert req.expire_cycle == expiry
        assert cpl.eop_cycle > expiry and cpl.eop_cycle - size // 16 < expiry
        assert cpl.result == "unexpected" and req.outcome == ["TIMEOUT"], \
            (cpl.result, req.outcome)
        await env.drain()
    await env.drain()
    env.finish()


@cocotb.test()
async def fence_merge(dut):
    """One pending release per tag keeps the later stamp, and no-wait inherits an unmet one."""
    env = Env(dut, SEED + 7, rcb=64)
    env.fence_auto = False
    await env.start()
    env.retired = 10

    async def two_part(first_stamp, second_stamp, second_no_wait, release_at):
        req = env.new_read(size=128, addr=0x7000)
        await wait_txnp(env, req)
        parts = split_read_fixed(req, 64)
        env.send(read_completion(req, *parts[0], REQ_ID, env.rng), stamp=first_stamp)
        env.send(read_completion(req, *parts[1], REQ_ID, env.rng), stamp=second_stamp,
                 no_wait=second_no_wait)
        await wait_for(env, lambda: not env.rx and not env.in_tlp)
        await env.step(6)
        assert not req.releases, "released before its fence"
        for value in range(env.retired + 1, release_at + 1):
            env.retired = value
            mark = env.cycle + 1
            await env.step(3)
            rels = req.releases
            if value < release_at:
                assert not rels, f"released at retired {value}, fence {release_at}"
            else:
                assert len(rels) == 1 and rels[0][0] == mark + 1 and rels[0][6] == 8 \
                    and rels[0][4] == 1, rels
        await env.drain()

    # Newer completion with an older IDO stamp: the later (first) stamp is kept
    await two_part(15, 12, False, 15)
    # Newer completion with a later stamp: that one is kept
    await two_part(env.retired + 3, env.retired + 6, False, env.retired + 6)
    # No-wait completion inherits the unmet older stamp
    await two_part(env.retired + 4, 0, True, env.retired + 4)
    env.finish()


@cocotb.test()
async def release_meets_acceptance(dut):
    """A completion accepted while its tag's older release leaves starts a new release after it."""
    env = Env(dut, SEED + 10, rcb=64)
    env.fence_auto = False
    await env.start()
    env.retired = 20
    for no_wait in (False, True):
        req = env.new_read(size=64, addr=0x7020)
        await wait_txnp(env, req)
        first, second = split_read_fixed(req, 32)
        env.send(read_completion(req, *first, REQ_ID, env.rng), stamp=env.retired + 1)
        await wait_for(env, lambda: not env.rx and not env.in_tlp)
        await env.step(4)
        assert not req.releases, "released before its fence"

        # The fence meets the first part in the cycle the second part ends
        meet = env.cycle + 4
        while env.cycle < meet - 2:
            await env.one_cycle()
        cpl = read_completion(req, *second, REQ_ID, env.rng)
        env.send(cpl, stamp=env.retired + 1, no_wait=no_wait)
        await env.one_cycle()
        env.retired += 1
        await env.one_cycle()
        assert cpl.eop_cycle == meet
        await wait_for(env, lambda: req.freed)
        got = [(r[0] - meet, r[4], r[6]) for r in req.releases]
        assert got == [(1, 0, 2), (2, 1, 2)], got
        await env.drain()
    env.finish()


def split_read_fixed(req, step):
    bounds = list(range(req.addr, req.addr + req.size, step)) + [req.addr + req.size]
    return list(zip(bounds[:-1], bounds[1:]))


@cocotb.test()
async def late_after_timeout(dut):
    """A timed-out value stays out of use for any number of periods and returns at link down."""
    period = 20
    cto = 8
    timeout_period = (cto + 1) * period
    env = Env(dut, SEED + 8, cto=cto, tick_period=period)
    env.fence_auto = False
    await env.start()
    victim = env.new_read(size=32, addr=0x1000)
    await wait_txnp(env, victim)
    await wait_for(env, lambda: victim.freed, limit=1000)
    assert victim.outcome == ["TIMEOUT"]
    tag = victim.tag
    quarantine_from = env.cycle

    # Every other value is reused many times over six timeout periods
    device = Device(env, gaps=0.0)
    while env.cycle - quarantine_from < 6 * timeout_period:
        if env.entries[False] and len(env.alloc_q) < 2:
            env.new_read(size=8)
        device.poll()
        await env.one_cycle()
    await wait_device(env, device)
    await env.drain()
    used = [t for c, t in env.alloc_log if c > quarantine_from]
    assert set(used) == set(range(TAG_VALUES)) - {tag}, f"values reused {sorted(set(used))}"
    assert min(used.count(t) for t in set(used)) >= 3, "churn too short to reuse every value"
    assert tag in env.model.quarantine

    # The completion comes six periods late and is still dropped
    stale = read_completion(victim, victim.addr, victim.addr + 32, REQ_ID, env.rng)
    env.send(stale)
    await wait_for(env, lambda: hasattr(stale, "result"))
    assert stale.result == "unexpected"
    await env.step(4)

    # Link down returns this value and a newer timed-out one
    second = env.new_read(size=16, addr=0x2000)
    await wait_txnp(env, second)
    await wait_for(env, lambda: second.freed, limit=1000)
    assert second.outcome == ["TIMEOUT"]
    assert {tag, second.tag} <= env.model.quarantine

    # A third request expires in the flush cycle, and the same link down returns it
    third = env.new_read(size=16, addr=0x2800)
    await wait_txnp(env, third)
    expiry = predict_expiry(env, third)
    while env.cycle < expiry - 1:
        await env.one_cycle()
    back = await link_down(env)
    assert third.expire_cycle == expiry and third.outcome == ["TIMEOUT", "FLUSH"], third.outcome
    assert not env.model.quarantine
    await reuse_every_value(env, back)
    env.finish()


@cocotb.test()
async def completion_errors(dut):
    """Status, poison, CRS, malformed, unexpected and bad completions."""
    env = Env(dut, SEED + 9, rcb=64, crs_vis=1)
    await env.start()

    async def one(req, build, **kw):
        await wait_txnp(env, req)
        cpl = build(req)
        env.send(cpl, **kw)
        await wait_for(env, lambda: hasattr(cpl, "result"))
        await env.step(3)
        return cpl

    # UR and CA for memory and configuration, poison on the first completion
    for status in (CPL_UR, CPL_CA):
        req = env.new_read(size=40, addr=0x104)
        await one(req, lambda r, s=status: status_completion(r, REQ_ID, s))
        req = env.new_cfg(write=bool(status == CPL_CA))
        await one(req, lambda r, s=status: cfg_completion(r, REQ_ID, s))
    req = env.new_read(size=300, addr=0x20)
    await one(req, lambda r: read_completion(r, r.addr, 0x80, REQ_ID, env.rng), poison=True)

    # CRS: visible for a Vendor ID read, otherwise handed back for a retry
    req = env.new_cfg(vid=True)
    req.crs_fill = True
    await one(req, lambda r: cfg_completion(r, REQ_ID, CPL_CRS))
    await wait_for(env, lambda: req.freed and not env.reads and env.read_pending is None)
    req = env.new_cfg(vid=False)
    await one(req, lambda r: cfg_completion(r, REQ_ID, CPL_CRS))
    await wait_for(env, lambda: req.freed)
    assert req.releases[-1][3] == REL_CRS
    req = env.new_cfg(write=True)
    await one(req, lambda r: cfg_completion(r, REQ_ID, CPL_CRS))
    # CRS for a memory read is malformed
    req = env.new_read(size=16, addr=0x40)
    cpl = await one(req, lambda r: status_completion(r, REQ_ID, CPL_CRS))
    assert cpl.result == "malformed"
    env.send(read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng))

    # Malformed headers leave the request waiting for a good completion
    def bad_bc(r):
        c = read_completion(r, r.addr, r.addr + r.size, REQ_ID, env.rng)
        c.hdr ^= 1 << 32
        return c

    def bad_lower(r):
        c = read_completion(r, r.addr, r.addr + r.size, REQ_ID, env.rng)
        c.hdr ^= 1 << 66
        return c

    def off_rcb(r):
        c = read_completion(r, r.addr, r.addr + 32, REQ_ID, env.rng)
        return c

    def long_len(r):
        c = read_completion(r, r.addr, r.addr + r.size, REQ_ID, env.rng)
        c.hdr += 1
        c.payload.append(0xDEADBEEF)
        return c

    def no_data(r):
        return Completion(hdr=cpl_header(FT_CPL, 0, CPL_SC, r.remain, REQ_ID, r.tag, r.lower),
                          payload=[], request=r)

    for build in (bad_bc, bad_lower, off_rcb, long_len, no_data):
        req = env.new_read(size=100, addr=0x400 + 12)
        cpl = await one(req, build)
        assert cpl.result == "malformed", (build.__name__, cpl.result)
        good = read_completion(req, req.addr, req.addr + req.size, REQ_ID, env.rng)
        env.send(good)
        await wait_for(env, lambda: req.freed)
        assert req.outcome == ["OK"]

    # Unexpected: wrong requester ID, free tag, locked type, extended tag bits
    req = env.new_read(size=16, addr=0x800)
    await wait_txnp(env, req)
    for change in ((0x0001 << 80), 0, (FT_CPLDLK ^ FT_CPLD) << 24, 0x20 << 72):
        cpl = read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng)
        if change == 0:
            cpl.hdr ^= ((req.tag ^ 30) & 31) << 72
        else:
            cpl.hdr ^= change
        env.send(cpl)
        await wait_for(env, lambda: hasattr(cpl, "result"))
        assert cpl.result == "unexpected"

    # Beats past the header length never reach the ring, even in a bad TLP
    near = env.new_read(size=16, addr=0xA000)
    after = env.new_read(size=16, addr=0xB000)
    await wait_txnp(env, after)
    env.send(read_completion(after, after.addr, after.addr + 16, REQ_ID, env.rng))
    await wait_for(env, lambda: after.freed and after.reads_left == 0)
    over = read_completion(near, near.addr, near.addr + 16, REQ_ID, env.rng)
    over.payload += [env.rng.getrandbits(32) for _ in range(4)]
    env.send(over, bad=True)
    await wait_for(env, lambda: hasattr(over, "result"))
    assert over.result == "bad"
    env.reads.append(((after.line) % RING_LINES, after, 0))
    after.reads_left += 1
    await env.step(4)
    env.send(read_completion(near, near.addr, near.addr + 16, REQ_ID, env.rng))
    await wait_for(env, lambda: near.freed)

    # A bad TLP changes nothing and reports nothing here
    cpl = read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng)
    env.send(cpl, bad=True)
    await wait_for(env, lambda: hasattr(cpl, "result"))
    await env.step(4)
    assert not req.freed
    env.send(read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng))
    await env.drain()
    env.finish()


@cocotb.test()
async def flush_mid_traffic(dut):
    """Flush ends every tag with no release, and values wait for the RX TLP in progress."""
    period = 5
    env = Env(dut, SEED + 10, cto=30, tick_period=period)
    env.fence_auto = False
    await env.start()

    # Sixteen values in quarantine leave only the tags in flight to come back
    lost = [env.new_read(size=16, addr=0x100 * i) for i in range(TAGS_IN_FLIGHT)]
    await wait_for(env, lambda: all(r.freed for r in lost), limit=1000)
    env.post_seq = 40
    reqs = [env.new_read(size=256, addr=0x10000 + 0x200 * i) for i in range(TAGS_IN_FLIGHT)]
    for req in reqs:
        await wait_txnp(env, req)
    assert int(dut.alloc_ready.value) == 0

    # Pending releases held by the fence, and a long completion in progress
    for req in reqs[:3]:
        env.send(read_completion(req, req.addr, req.addr + 64, REQ_ID, env.rng), stamp=30)
    target = reqs[4]
    long_cpl = read_completion(target, target.addr, target.addr + 256, REQ_ID, env.rng)
    env.send(long_cpl, gaps=0.7)
    await wait_for(env, lambda: env.in_tlp)
    await env.step(3)
    # The held releases become ready in the flush cycle itself
    env.flush_at.add(env.cycle + 1)
    env.retired = 40
    await env.step(2)
    assert int(dut.busy.value) == 0 and int(dut.idle.value) == 1
    assert all(r.tag in env.model.quarantine for r in lost)
    more = [env.new_read(size=16, addr=0x20000 + 0x40 * i) for i in range(4)]
    while env.rx or env.in_tlp:
        await env.one_cycle()
    in_progress_end = env.cycle
    assert long_cpl.result == "unexpected"
    await wait_for(env, lambda: all(r.tag >= 0 for r in more))
    assert all(r.alloc_cycle > in_progress_end for r in more), \
        f"flushed value reused before RX ended at {in_progress_end}"
    assert {r.tag for r in more} <= {r.tag for r in reqs}
    for req in more:
        await wait_txnp(env, req)
        env.send(read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng))
    await env.drain()

    # The flush leaves the timed-out values out of use, also four periods on
    await env.step(4 * (env.cto + 1) * period)
    assert all(r.tag in env.model.quarantine for r in lost)
    for round_index in range(2):
        later = [env.new_read(size=16, addr=0x30000 + 0x1000 * round_index + 0x40 * i)
                 for i in range(TAGS_IN_FLIGHT)]
        for req in later:
            await wait_txnp(env, req)
            env.send(read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng))
        await env.drain()
        assert {r.tag for r in later} == {r.tag for r in reqs}

    # Link down returns them
    back = await link_down(env)
    assert not env.model.quarantine
    await reuse_every_value(env, back)
    env.finish()


@cocotb.test()
async def pool_runs_dry(dut):
    """Every value timed out raises one host stall, and link down returns the pool."""
    period = 6
    cto = 4
    timeout_period = (cto + 1) * period
    env = Env(dut, SEED + 11, cto=cto, tick_period=period)
    env.fence_auto = False
    await env.start()

    # Two rounds of sixteen requests, every one timing out
    lost = []
    for round_index in range(2):
        batch = [env.new_read(size=16, addr=0x4000 * round_index + 0x100 * i)
                 for i in range(TAGS_IN_FLIGHT)]
        lost += batch
        await wait_for(env, lambda batch=batch: all(r.freed for r in batch), limit=2000)
        await env.step(4)
        if round_index == 0:
            assert int(dut.alloc_ready.value) == 1, "pool dry after sixteen timeouts"
            assert not any(e & (1 << ERR_HOST_STALL) for _, e in env.err_log)
    assert all(r.outcome == ["TIMEOUT"] for r in lost)
    assert sorted(r.tag for r in lost) == list(range(TAG_VALUES))
    assert env.model.quarantine == set(range(TAG_VALUES))

    # One host stall, in the cycle after the last expiry with its timeout error
    stall_at = max(r.expire_cycle for r in lost) + 1
    stalls = [c for c, e in env.err_log if e & (1 << ERR_HOST_STALL)]
    assert stalls == [stall_at], f"host stall at {stalls}, last timeout error at {stall_at}"
    assert dict(env.err_log)[stall_at] & (1 << ERR_CPL_TIMEOUT)

    # Nothing is allocated for five periods, and late completions are dropped
    waiting = env.new_read(size=16, addr=0x9000)
    for index in range(5 * timeout_period):
        assert int(dut.alloc_ready.value) == 0, f"alloc_ready while dry, cycle {env.cycle}"
        if index in (10, 90):
            req = lost[index % TAG_VALUES]
            stale = read_completion(req, req.addr, req.addr + 16, REQ_ID, env.rng)
            env.send(stale)
        await env.one_cycle()
    assert waiting.tag < 0
    assert env.model.counts["unexpected"] == 2
    stalls = [c for c, e in env.err_log if e & (1 << ERR_HOST_STALL)]
    assert stalls == [stall_at], f"host stall at {stalls}"

    # Link down returns every value, and allocation goes on
    back = await link_down(env)
    assert not env.model.quarantine
    await wait_txnp(env, waiting)
    env.send(read_completion(waiting, waiting.addr, waiting.addr + 16, REQ_ID, env.rng))
    await env.drain()
    assert waiting.outcome == ["OK"], waiting.outcome
    await reuse_every_value(env, back)
    stalls = [c for c, e in env.err_log if e & (1 << ERR_HOST_STALL)]
    assert stalls == [stall_at] and env.model.counts["host_stall"] == 1, stalls
    env.finish()


@cocotb.test()
async def reuse_under_stream(dut):
    """After link down returns the whole pool, a steady read stream reaches every value."""
    period = 6
    cto = 4
    env = Env(dut, SEED + 12, cto=cto, tick_period=period)
    env.fence_auto = False
    await env.start()
    for round_index in range(2):
        batch = [env.new_read(size=16, addr=0x4000 * round_index + 0x100 * i)
                 for i in range(TAGS_IN_FLIGHT)]
        await wait_for(env, lambda batch=batch: all(r.freed for r in batch), limit=2000)
    await env.step(4)
    assert env.model.quarantine == set(range(TAG_VALUES))
    back = await link_down(env)

    # Reads answered at once, so a value is released in nearly every cycle.
    # Values are reused as late as possible, so two rounds of the pool must
    # reach every value.
    device = Device(env, gaps=0.0)
    made = 0
    while made < 2 * TAG_VALUES:
        if env.entries[False] and len(env.alloc_q) < 2:
            env.new_read(size=8)
            made += 1
        device.poll()
        await env.one_cycle()
    await wait_device(env, device)
    await env.drain()
    reused = [t for c, t in env.alloc_log if c > back]
    assert set(reused) == set(range(TAG_VALUES)), \
        f"{len(reused)} allocations after link down reached only {sorted(set(reused))}"
    env.finish()


@cocotb.test()
async def completion_before_request_sent(dut):
    """A completion for an allocated tag is unexpected until the request's first TX beat."""
    env = Env(dut, SEED + 13)
    await env.start()

    # One-DW completions for every value while a read and a configuration read wait on TX
    for req in (env.new_read(size=4, addr=0x1000, txnp=False), env.new_cfg(txnp=False)):
        await wait_alloc(env, req)
        strays = []
        for value in range(TAG_VALUES):
            hdr = cpl_header(FT_CPLD, 1, CPL_SC, 4, REQ_ID, value, 0)
            strays.append(Completion(hdr=hdr, payload=[0x5A5A0000]))
            env.send(strays[-1])
        await wait_for(env, lambda strays=strays: all(hasattr(c, "result") for c in strays))
        assert [c.result for c in strays] == ["unexpected"] * TAG_VALUES
        assert not req.releases and req.outcome == []
        env.txnp_q.append((env.cycle + 1, req.tag))
        await wait_txnp(env, req)
        env.send(read_completion(req, req.addr, req.addr + 4, REQ_ID, env.rng) if not req.cfg
                 else cfg_completion(req, REQ_ID))
        await wait_for(env, lambda req=req: req.freed)
        assert req.outcome == ["OK"], req.outcome

    # First beat in the cycle of the first TX beat, and one beat before with its last after
    for size, lead in ((4, 0), (64, 1)):
        req = env.new_read(size=size, addr=0x2000, txnp=False)
        await wait_alloc(env, req)
        await wait_for(env, lambda: env.rx_idle())
        early = read_completion(req, req.addr, req.addr + size, REQ_ID, env.rng)
        env.txnp_q.append((env.cycle + 1 + lead, req.tag))
        env.send(early)
        await wait_for(env, lambda early=early: hasattr(early, "result"))
        assert early.result == "unexpected" and req.txnp_cycle >= 0
        first_beat = early.eop_cycle - (size + 15) // 16 + 1
        assert first_beat <= req.txnp_cycle <= early.eop_cycle, (first_beat, req.txnp_cycle)
        env.send(read_completion(req, req.addr, req.addr + size, REQ_ID, env.rng))
        await wait_for(env, lambda req=req: req.freed)
        assert req.outcome == ["OK"], req.outcome
    await env.drain()
    assert env.model.counts["unexpected"] == 2 * TAG_VALUES + 2
    env.finish()


@cocotb.test()
async def split_64_at_rcb128(dut):
    """With RCB 128, completions that end on 64-byte boundaries are accepted and reassembled."""
    env = Env(dut, SEED + 14, rcb=128)
    env.fence_auto = False
    await env.start()
    for addr, size in ((0x500040, 384), (0x60011C, 200), (0x700000, 512)):
        req = env.new_read(size=size, addr=addr)
        await wait_txnp(env, req)
        end = addr + size
        bounds = [addr] + list(range((addr // 64 + 1) * 64, end, 64)) + [end]
        parts = list(zip(bounds[:-1], bounds[1:]))
        for start, stop in parts:
            env.send(read_completion(req, start, stop, REQ_ID, env.rng))
        await wait_for(env, lambda req=req: req.freed and req.reads_left == 0)
        assert req.outcome == ["OK"] * len(parts), req.outcome
    await env.drain()
    assert env.model.counts["malformed"] == 0
    env.finish()


# =============================================================================
# Runner
# =============================================================================
def test_tracker():
    from cocotb_tools.runner import get_runner

    sources = [
        RTL / "pkg" / "snd_pkg.sv",
        RTL / "if" / "snd_cfg_if.sv",
        RTL / "if" / "snd_ctl_if.sv",
        RTL / "if" / "snd_tag_if.sv",
        RTL / "if" / "snd_rxc_if.sv",
        RTL / "if" / "snd_txnp_if.sv",
        RTL / "if" / "snd_fence_if.sv",
        RTL / "if" / "snd_err_if.sv",
        RTL / "lib" / "snd_ram_2p.sv",
        RTL / "lib" / "snd_rr_arb.sv",
        RTL / "tracker" / "snd_cpl_free_list.sv",
        RTL / "tracker" / "snd_cpl_ring.sv",
        RTL / "tracker" / "snd_cpl_tracker.sv",
        RTL / "tracker" / "snd_cpl_tracker_chk.sv",
        HERE / "tb_tracker.sv",
    ]
    runner = get_runner(os.environ.get("SIM", "verilator"))
    runner.build(
        sources=sources,
        hdl_toplevel="tb_tracker",
        build_dir=BUILD,
        build_args=["--assert", "--timing", "--x-assign", "unique", "--x-initial", "unique",
                    "-j", os.environ.get("SND_JOBS", "0"), "-Wno-fatal"],
        always=True,
    )
    runner.test(
        hdl_toplevel="tb_tracker",
        test_module="test_tracker",
        build_dir=BUILD,
        test_dir=BUILD,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{POWER_UP_SEED}"],
    )


if __name__ == "__main__":
    test_tracker()
