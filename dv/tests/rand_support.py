# =============================================================================
# rand_support.py
# Constrained-random agents for full-chip traffic
# =============================================================================

import json
import os
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi.constants import AxiBurstType

from model import config as cfg
from tb.common import now
from tb.env import BAR32, BAR64, DOORBELL, ECAM_HOST, SYSTEM_MEMORY
from tb.link import CREDIT_NAMES
from tb.tlp import (
    MSG_ASSERT_INTA, MSG_DEASSERT_INTA, ROUTE_LOCAL, MessageTlp, PcieId, Tlp, is_cpl, is_mrd, is_mwr, make_mrd,
    make_mwr,
)

# CTRL fields
MPS_256 = 1 << 0
MRRS_SHIFT = 1
RCB_128 = 1 << 3
RO_EN = 1 << 4
IDO_EN = 1 << 5
CRS_VIS = 1 << 6
TRIGGER_SHIFT = 8
RESP_ONES = 1 << 10
STATUS_IDLE = 1 << 4
MRRS_CODE = {128: 0, 256: 1, 512: 2}

# TLP attributes
ATTR_NS = 0b001
ATTR_RO = 0b010
ATTR_IDO = 0b100

# Address plan
HOST_REGION = 0x10000
PORT_AREA = (SYSTEM_MEMORY + 0x100000, SYSTEM_MEMORY + 0x200000)
AREA_BYTES = 0x8000
SHARED_READ_AREA = SYSTEM_MEMORY + 0x800000
DECERR_BASE = 0x30_0000_0000
TOP_CONTIGUOUS = (0xF, 0xE, 0xC, 0x8)
BOTTOM_CONTIGUOUS = (0xF, 0x7, 0x3, 0x1)

# AXI IDs: each port has its own, and a shared pool meets every destination
PORT_IDS = (range(0, 12), range(12, 24))
SHARED_IDS = range(24, 32)
LOCAL_IDS = range(32, 40)

# Configuration registers that a random write may touch without moving a BAR
CFG_WRITABLE = (0, 2, 3, 13, 15)


# =============================================================================
# Modes and settings drawn per seed
# =============================================================================
class Modes:
    def __init__(self, mps=128, mrrs=128, rcb=64, ro=False, ido=False, crs_vis=False, trigger=cfg.TRIG_ANY_UNCOR,
                 resp_ones=False, cto=cfg.CTO_MAX):
        self.mps = mps
        self.mrrs = mrrs
        self.rcb = rcb
        self.ro = ro
        self.ido = ido
        self.crs_vis = crs_vis
        self.trigger = trigger
        self.resp_ones = resp_ones
        self.cto = cto

    @classmethod
    def draw(cls, rng, cto_choices):
        return cls(
            mps=rng.choice((128, 256)), mrrs=rng.choice((128, 256, 512)), rcb=rng.choice((64, 128)),
            ro=rng.random() < 0.5, ido=rng.random() < 0.5, crs_vis=rng.random() < 0.3,
            trigger=rng.choice((cfg.TRIG_ANY_UNCOR, cfg.TRIG_FATAL_ONLY, cfg.TRIG_OFF)),
            resp_ones=rng.random() < 0.5, cto=rng.choice(cto_choices),
        )

    @property
    def ctrl(self):
        value = MRRS_CODE[self.mrrs] << MRRS_SHIFT | self.trigger << TRIGGER_SHIFT
        value |= MPS_256 if self.mps == 256 else 0
        value |= RCB_128 if self.rcb == 128 else 0
        value |= RO_EN if self.ro else 0
        value |= IDO_EN if self.ido else 0
        value |= CRS_VIS if self.crs_vis else 0
        value |= RESP_ONES if self.resp_ones else 0
        return value

    def fields(self):
        return {"MPS": self.mps, "MRRS": self.mrrs, "RCB": self.rcb, "RO": int(self.ro), "IDO": int(self.ido),
                "CRS_VIS": int(self.crs_vis), "trigger": ("ANY_UNCOR", "FATAL_ONLY", "OFF")[self.trigger],
                "RESP_ONES": int(self.resp_ones), "CTO": self.cto}

    def __repr__(self):
        trigger = ("ANY_UNCOR", "FATAL_ONLY", "OFF")[self.trigger]
        return (f"MPS {self.mps} MRRS {self.mrrs} RCB {self.rcb} RO {int(self.ro)} IDO {int(self.ido)} "
                f"CRS_VIS {int(self.crs_vis)} trigger {trigger} ones {int(self.resp_ones)} CTO {self.cto} us")


def draw_credits(rng):
    """Partner credit limits, from tight to infinite, per type (0 is infinite)."""
    style = rng.choice(("tight", "medium", "default", "infinite", "mixed"))
    credits = {}
    for name in CREDIT_NAMES:
        if name in ("cplh", "cpld"):
            tight, medium, default = (1, 4, 0) if name == "cplh" else (16, 48, 0)
        elif name.endswith("h"):
            tight, medium, default = 1 if name == "nph" else 2, 8, 32
        else:
            tight, medium, default = (16, 64, 1024) if name == "pd" else (1, 4, 64)
        pick = style if style != "mixed" else rng.choice(("tight", "medium", "default", "infinite"))
        credits[name] = {"tight": tight, "medium": medium, "default": default, "infinite": 0}[pick]
    return style, credits


class Pressure:
    """Backpressure of every channel around the block."""

    def __init__(self, rng, heavy=False):
        level = (0.0, 0.1, 0.3, 0.5) if heavy else (0.0, 0.1, 0.3)
        self.host = {name: rng.choice(level) for name in ("aw", "w", "b", "ar", "r")}
        self.memory = {name: rng.choice(level) for name in ("aw", "w", "ar", "r")}
        self.b_delay = (1, rng.choice((4, 40, 200)))
        self.r_latency = (2, rng.choice((8, 60, 200)))
        self.reorder = rng.random() < 0.5
        self.tx = [rng.choice(level) for _ in range(2)]
        self.rx_gap = [rng.choice((0.0, 0.1, 0.3)) for _ in range(2)]
        self.msi = rng.choice(level)

        # Stalls of several cycles in a row, kept rare so that a port still drains within its pause
        self.burst = rng.choice((1, 1, 4, 16))
        if self.burst > 1:
            self.memory = {name: min(busy, 0.1) for name, busy in self.memory.items()}
            self.tx = [min(busy, 0.1) for busy in self.tx]
            self.msi = min(self.msi, 0.1)

    def apply(self, env):
        env.host.backpressure(**self.host)
        memory = env.memory
        pacers = [memory.aw_pacer, memory.w_pacer, memory.ar_pacer, memory.r_pacer, env.irq.pacer]
        pacers += [link.tx_pacer for link in env.links]
        for pacer in pacers:
            pacer.burst = self.burst
        memory.aw_pacer.busy = self.memory["aw"]
        memory.w_pacer.busy = self.memory["w"]
        memory.ar_pacer.busy = self.memory["ar"]
        memory.r_pacer.busy = self.memory["r"]
        memory.b_delay = self.b_delay
        memory.r_latency = self.r_latency
        memory.reorder = self.reorder
        for port, link in enumerate(env.links):
            link.tx_pacer.busy = self.tx[port]
            link.rx_gap = self.rx_gap[port]
        env.irq.pacer.busy = self.msi

    def __repr__(self):
        return (f"host {self.host} memory {self.memory} B delay {self.b_delay} R latency {self.r_latency} "
                f"reorder {int(self.reorder)} TX {self.tx} RX gap {self.rx_gap} MSI {self.msi} stall run "
                f"up to {self.burst}")


# =============================================================================
# Address ranges in use
# =============================================================================
class RangeLocks:
    """Reads and writes in flight per key: a read never overlaps a write in flight, nor a write a read."""

    def __init__(self):
        self.entries = {}

    def _overlaps(self, key, kind, start, end):
        for other_kind, other_start, other_end in self.entries.get(key, {}).values():
            if other_kind != kind and start < other_end and other_start < end:
                return True
        return False

    def take(self, key, kind, start, end, token):
        if self._overlaps(key, kind, start, end):
            return False
        self.entries.setdefault(key, {})[token] = (kind, start, end)
        return True

    def free(self, key, token):
        self.entries.get(key, {}).pop(token, None)

    def clear(self):
        self.entries = {}


# =============================================================================
# Device completer for host reads
# =============================================================================
class InterleavedCompleter:
    """Answers BAR reads split at random RCB points, with the completions of different tags interleaved."""

    def __init__(self, env, port, stats):
        self.env = env
        self.port = port
        self.link = env.links[port]
        self.rng = env.rng
        self.stats = stats
        self.rcb = 64
        self.mps = 128
        self.attr_chance = 0.0
        self.pending = []
        self.fault = None
        self.held = []
        self.last_sent = None
        self.split_sent = False
        self.link.responder = self
        cocotb.start_soon(self._run())

    async def __call__(self, tlp):
        if not is_mrd(tlp):
            return False
        endpoint = self.link.endpoint
        if not endpoint.match_bar(tlp.address):
            return False
        completions = self.completions(tlp)
        fault = self.fault(tlp, completions) if self.fault else None
        self.stats.split(f"host read completions per MRd, port {self.port}", len(completions))
        if self.crosses_rcb(tlp):
            self.stats.count("host read completions", f"RCB crossed port {self.port}")
        if len(completions) > 1:
            self.stats.count("host read completions", f"split port {self.port}")
            self.split_sent = True
        if fault == "hang":
            self.held.append((tlp, completions))
            return True
        if fault == "partial":
            self.held.append((tlp, completions[1:]))
            completions = completions[:1]
        if fault == "poison":
            completions[0].ep = True
        if fault in ("ur", "ca"):
            completions = [self.error_completion(tlp, fault)]
        attr = 0
        if self.rng.random() < self.attr_chance:
            attr = self.rng.choice((ATTR_RO, ATTR_IDO, ATTR_RO | ATTR_IDO))
        for cpl in completions:
            cpl.attr = attr
        self.pending.append([now() + self.rng.randint(0, 40), completions, self.link.epoch])
        return True

    def error_completion(self, tlp, fault):
        from tb.tlp import CplStatus
        status = CplStatus.UR if fault == "ur" else CplStatus.CA
        cpl = Tlp.create_completion_for_tlp(tlp, PcieId(self.link.endpoint.bus_num, 0, 0), False, status)
        cpl.byte_count = tlp.get_be_byte_count()
        cpl.lower_address = 0
        return cpl

    def crosses_rcb(self, tlp):
        start = tlp.address + tlp.get_first_be_offset()
        end = start + (tlp.get_be_byte_count() if tlp.first_be else 1)
        return (start // self.rcb + 1) * self.rcb < end

    def completions(self, tlp):
        endpoint = self.link.endpoint
        region, offset = endpoint.match_bar(tlp.address)
        data = bytes(endpoint.regions[region][offset:offset + 4 * tlp.length])
        completer_id = PcieId(endpoint.bus_num, 0, 0)
        start = tlp.address + tlp.get_first_be_offset()
        end = start + (tlp.get_be_byte_count() if tlp.first_be else 1)
        out = []
        current = start
        while current < end:
            limit = min(end, (current & ~3) + self.mps)
            boundaries = list(range((current // self.rcb + 1) * self.rcb, limit + 1, self.rcb))
            if end <= limit and (not boundaries or self.rng.random() < 0.25):
                stop = end
            elif boundaries:
                stop = self.rng.choice(boundaries)
            else:
                stop = end

            # The first request of a port that crosses an RCB boundary is always split, so every seed that
            # can reach a split completion does
            inside = [boundary for boundary in boundaries if boundary < end]
            if not out and stop >= end and inside and not self.split_sent:
                stop = inside[0]

            dw_start = current & ~3
            dw_end = (stop + 3) & ~3
            cpl = Tlp.create_completion_data_for_tlp(tlp, completer_id)
            cpl.byte_count = end - current
            cpl.lower_address = current & 0x7F
            cpl.set_data(data[dw_start - tlp.address:dw_end - tlp.address])
            out.append(cpl)
            current = stop
        return out

    def idle(self):
        return not self.pending

    def clear(self):
        self.pending = []
        self.held = []
        self.last_sent = None

    async def _run(self):
        clk = self.env.dut.clk
        while True:
            await RisingEdge(clk)
            if not self.pending or len(self.link.rx_queue) > 2:
                continue
            cycle = now()
            ready = [entry for entry in self.pending if entry[0] <= cycle]
            if not ready:
                continue
            entry = self.rng.choice(ready)
            # Completions of a link that went down since their request are lost with it
            if entry[2] != self.link.epoch or not self.link.up:
                self.pending.remove(entry)
                continue
            last = self.last_sent
            if last is not None and last is not entry and last in self.pending:
                self.stats.count("host read completions", f"interleaved across tags port {self.port}")
                self.stats.count("host read completions", "interleaved across tags")
            self.last_sent = entry
            self.link.send(entry[1].pop(0))
            if not entry[1]:
                self.pending.remove(entry)
            else:
                entry[0] = cycle + self.rng.randint(0, 6)


# =============================================================================
# INTx levels against the messages and their fences
# =============================================================================
class IntxChecker:
    """Every INTx level change matches the next message that changes it, after every earlier write's BRESP."""

    def __init__(self, env, stats):
        self.env = env
        self.check = env.checker
        self.stats = stats
        self.board = env.scoreboard
        self.expected = [deque(), deque()]
        self.level = [0, 0]
        self.observed = [0, 0]
        self.relaxed = [False, False]
        self.signals = (env.dut.pcie0_intx, env.dut.pcie1_intx)
        for link in env.links:
            link.rx_listeners.append(lambda item, port=link.port: self._on_rx(port, item))
        cocotb.start_soon(self._run())

    def _on_rx(self, port, item):
        tlp = item.tlp
        if item.dropped or not isinstance(tlp, MessageTlp) or getattr(item, "malformed", False):
            return
        code = tlp.message_code
        if not MSG_ASSERT_INTA <= code <= MSG_DEASSERT_INTA + 3:
            return
        self.stats.count(f"RX port {port}", "Assert_INTx" if code < MSG_DEASSERT_INTA else "Deassert_INTx")
        if self.relaxed[port]:
            return
        pin = code & 3
        if code < MSG_DEASSERT_INTA:
            level = self.level[port] | (1 << pin)
        else:
            level = self.level[port] & ~(1 << pin)
        if level != self.level[port]:
            writes = [write for write in self.board.dev_write_log[port] if write.kind == "mem"]
            self.expected[port].append((level, item.eop_cycle, writes))
            self.level[port] = level

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            cycle = now()
            for port in range(2):
                level = int(self.signals[port].value)
                if level == self.observed[port]:
                    continue
                self.observed[port] = level
                if self.relaxed[port]:
                    continue
                queue = self.expected[port]
                if not self.check.expect(bool(queue), f"port {port} INTx level {level:#x} at {cycle} with no "
                                                      f"message that changes it"):
                    continue
                expected, eop, writes = queue.popleft()
                self.check.equal(level, expected, f"port {port} INTx level at {cycle}")
                self.check.expect(cycle > eop, f"port {port} INTx change at {cycle} before its message ended")
                late = [write for write in writes if write.b_cycle is None or write.b_cycle >= cycle]
                self.check.expect(not late, f"port {port} INTx change at {cycle} before the BRESP of earlier "
                                            f"device writes {late[:2]}")
                self.stats.count("INTx level changes", f"port {port}")

    def relax(self, port):
        self.relaxed[port] = True
        self.expected[port].clear()

    def reset(self):
        """rst_n clears every level, and nothing of the old traffic is left to apply."""
        for port in range(2):
            self.expected[port].clear()
            self.level[port] = 0
            self.observed[port] = 0

    def unrelax(self, port):
        self.level[port] = int(self.signals[port].value)
        self.observed[port] = self.level[port]
        self.relaxed[port] = False

    def final(self):
        for port in range(2):
            self.check.expect(not self.expected[port], f"port {port} INTx changes never seen: "
                                                      f"{[entry[0] for entry in self.expected[port]]}")


# =============================================================================
# Errors nobody injected
# =============================================================================
class IrqWatch:
    """Cycles where irq_err rises: in clean traffic every rise is an error that no fault explains."""

    def __init__(self, env):
        self.env = env
        self.rises = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        level = 0
        while True:
            await RisingEdge(dut.clk)
            value = int(dut.irq_err.value) if int(dut.rst_n.value) else 0
            if value and not level:
                self.rises.append(now())
            level = value

    async def report(self, what):
        """Fails with both ports' error registers when irq_err rose; returns True when it did."""
        if not self.rises:
            return False
        env = self.env
        details = []
        for port in range(2):
            base = cfg.port_base(port)
            status = await env.read_reg(base + cfg.ERR_STATUS)
            state = await env.read_reg(base + cfg.STATUS)
            log = await env.read_reg(base + cfg.LOG_CTRL)
            header = [await env.read_reg(base + cfg.LOG_HDR0 + 4 * index) for index in range(4)]
            details.append(f"port {port} ERR_STATUS {status:#06x} STATUS {state:#x} LOG_CTRL {log:#x} header "
                           f"{' '.join(f'{word:08x}' for word in header)}")
        env.checker.expect(False, f"{what}: irq_err rose at cycles {self.rises[:4]} with no error injected: "
                                  f"{'; '.join(details)}")
        return True


# =============================================================================
# What each seed reached
# =============================================================================
class Stats:
    def __init__(self):
        self.counters = {}
        self.splits = {}
        self.modes = []
        self.errors = Counter()
        self.notes = []

    def count(self, group, name, amount=1):
        self.counters.setdefault(group, Counter())[name] += amount

    def split(self, group, pieces):
        self.splits.setdefault(group, Counter())[pieces] += 1

    def drawn(self, modes):
        for name, value in modes.fields().items():
            self.count("modes", f"{name} {value}")

    def reached(self):
        points = {(group, name) for group, values in self.counters.items() for name, amount in values.items()
                  if amount}
        points |= {("errors injected", name) for name, amount in self.errors.items() if amount}
        return points

    def check_cover(self, env, test):
        """Every cover point that each seed of this test must reach."""
        wanted = set(SEED_COVER.get(test, ()))

        # A split is not required of a port whose MRds never crossed an RCB boundary, because a completer
        # splits only at one (MRRS and RCB both 128 B for the whole seed)
        crossed = self.counters.get("host read completions", Counter())
        for port in range(2):
            point = ("host read completions", f"split port {port}")
            if point in wanted and not crossed[f"RCB crossed port {port}"]:
                wanted.discard(point)
                env.log.info("port %d: no MRd crossed an RCB boundary, split completions not required", port)
        missing = sorted(wanted - self.reached())
        env.checker.expect(not missing, f"{test}: cover points not reached by this seed: {missing}")

    def collect(self, env):
        """TLP kinds on each link and burst shapes on the host and memory ports, from the monitors' logs."""
        for port, link in enumerate(env.links):
            for record in link.tx_log:
                self.count(f"TX port {port}", tlp_name(record.tlp))
            for item in link.rx_log:
                if item.dropped:
                    continue
                name = tlp_name(item.tlp)
                if getattr(item, "malformed", False):
                    name += " (faulty header)"
                self.count(f"RX port {port}", name)
        for request in env.scoreboard.dev_reads[0] + env.scoreboard.dev_reads[1]:
            self.split(f"device read completions per MRd, port {request.port}", len(request.completions))
        monitor = env.host.monitor
        for entry in monitor.aw_log:
            self.count("host AW", f"size {entry['size']} burst {entry['burst']}")
            self.count("host AW length", length_bin(entry["len"] + 1))
        for entry in monitor.ar_log:
            self.count("host AR", f"size {entry['size']} burst {entry['burst']}")
            self.count("host AR length", length_bin(entry["len"] + 1))
        for entry in monitor.b_log:
            self.count("host B", ("OKAY", "EXOKAY", "SLVERR", "DECERR")[entry["resp"]])
        for entry in monitor.r_log:
            if entry["last"]:
                self.count("host R last beat", ("OKAY", "EXOKAY", "SLVERR", "DECERR")[entry["resp"]])
        for record in env.memory.writes:
            self.count("memory writes", f"port {record.awid} len {length_bin(record.length + 1)}")
        for record in env.memory.read_log:
            self.count("memory reads", f"port {record.arid // 16} len {length_bin(record.length + 1)}")
        self.count("MSI", "messages", len(env.irq.messages))
        self.count("answers checked against the outcomes a fault allows", "host beats and B",
                   env.scoreboard.lenient_answers)

    def report(self, log, name):
        lines = [f"{name} reached:"]
        for group in sorted(self.counters):
            items = ", ".join(f"{key} {value}" for key, value in sorted(self.counters[group].items(), key=str))
            lines.append(f"  {group}: {items}")
        for group in sorted(self.splits):
            items = ", ".join(f"{pieces}: {value}" for pieces, value in sorted(self.splits[group].items()))
            lines.append(f"  {group}: {items}")
        for index, entry in enumerate(self.modes):
            lines.append(f"  modes {index}: {entry}")
        lines.append(f"  errors injected: {dict(self.errors) if self.errors else 'none'}")
        for note in self.notes:
            lines.append(f"  {note}")
        log.info("\n".join(lines))
        path = os.environ.get("SND_METRICS")
        if path:
            record = {
                "test": name, "seed": os.environ.get("COCOTB_RANDOM_SEED"),
                "counters": {group: dict(values) for group, values in self.counters.items()},
                "splits": {group: {str(key): value for key, value in values.items()}
                           for group, values in self.splits.items()},
                "modes": self.modes, "errors": dict(self.errors), "notes": self.notes,
            }
            with open(os.path.join(os.path.dirname(path), "coverage.json"), "w") as handle:
                json.dump(record, handle, indent=1, sort_keys=True)


# =============================================================================
# Cover points
# =============================================================================
def _traffic_points():
    points = []
    for port in range(2):
        for window in range(2):
            points += [("host writes", f"port {port} window {window}"), ("host reads", f"port {port} window {window}")]
        points += [("host read completions", f"split port {port}")]
    for size in range(4):
        points += [("host writes", f"size {size}"), ("host reads", f"size {size}")]
    points += [("host writes", "unaligned start"), ("host reads", "unaligned start"),
               ("host write strobes", "random drop"), ("host write strobes", "from address and length"),
               ("ECAM", "Type 0 read"), ("ECAM", "Type 0 write"), ("ECAM", "Type 1 read"),
               ("host read completions", "interleaved across tags")]
    points += [("device writes", name) for name in ("one DW", "above 4 GB", "MPS", "unaligned, several memory beats")]
    points += [("device reads", name) for name in ("one DW", "above 4 GB", "above 512 B")]
    points += [("interrupts", "MSI sent"), ("interrupts", "INTx message sent"), ("MSI", "messages")]
    points += [("host B", "OKAY"), ("host B", "SLVERR"), ("host B", "DECERR"),
               ("host R last beat", "OKAY"), ("host R last beat", "SLVERR"), ("host R last beat", "DECERR")]
    return points


LOCAL_ANSWERS = ("DECERR read", "DECERR write", "ECAM not routed read", "ECAM no device write", "ECAM too wide or long",
                 "ECAM too wide or long write", "FIXED burst write", "FIXED burst read", "WRAP burst read",
                 "WRAP burst write")
MODE_VALUES = {"MPS": (128, 256), "MRRS": (128, 256, 512), "RCB": (64, 128), "RO": (0, 1), "IDO": (0, 1),
               "CRS_VIS": (0, 1), "trigger": ("ANY_UNCOR", "FATAL_ONLY", "OFF"), "RESP_ONES": (0, 1)}
CREDIT_STYLES = ("tight", "medium", "default", "infinite", "mixed")

# Points that every seed must reach
SEED_COVER = {
    "random_traffic": _traffic_points() + [("mode changes", "while idle")],
    "random_errors": [("host writes", f"port {port} window {window}") for port in range(2) for window in range(2)],
    "reset_pulses_under_traffic": [("rst_n under traffic", "host and device traffic in flight")],
}

# Points that the fixed seeds of a test reach together
MERGED_COVER = {
    "random_traffic": (
        [("local answers", name) for name in LOCAL_ANSWERS]
        + [("modes", f"{name} {value}") for name, values in MODE_VALUES.items() for value in values]
        + [("modes", f"CTO {value}") for value in (50, 80, 200, 1000, 50000)]
        + [("partner credits", style) for style in CREDIT_STYLES]
        + [("backpressure", f"memory B delay up to {cycles}") for cycles in (4, 40, 200)]
        + [("backpressure", f"memory R latency up to {cycles}") for cycles in (8, 60, 200)]
        + [("backpressure", f"stall run up to {cycles}") for cycles in (1, 4, 16)]
        + [("device writes", name)
           for name in ("zero length", "one DW, enables with a hole", "QW pair, enables with a hole")]
        + [("device reads", "zero length"), ("ECAM", "CRS answers armed"), ("INTx level changes", "port 0"),
           ("ECAM", "Type 1 write port 1"), ("ECAM", "Type 1 read port 0"), ("ECAM", "Type 1 write port 0"),
           ("ECAM", "Type 1 read port 1"), ("ECAM", "Type 0 read port 0"), ("ECAM", "Type 0 write port 0"),
           ("ECAM", "Type 0 read port 1"), ("ECAM", "Type 0 write port 1"),
           ("host read completions", "interleaved across tags port 0"),
           ("host read completions", "interleaved across tags port 1"),
           ("INTx level changes", "port 1")]
    ),
    "random_errors": [("errors injected", name) for name in (
        "poisoned device write", "poisoned completion", "unexpected completion", "malformed completion",
        "completion timeout", "unsupported request",
        "malformed device write", "credits withheld", "surprise link down", "rst_n under traffic",
        "memory write error", "memory read error", "UR completion to a host read", "CA completion to a host read")]
        + [("fault outcome", "port contained"), ("fault outcome", "port not contained"),
           ("completion timeout", "after a first split"), ("completion timeout", "whole request"),
           ("completion timeout", "late completion 2 to 3 periods after its request"),
           ("completion timeout", "late completion with a read of the same shape in flight"),
           ("rst_n under traffic", "host and device traffic in flight")],
    "reset_pulses_under_traffic": [("rst_n low", "one cycle"), ("rst_n low", "several cycles")],
}


def merged_cover(records):
    """Cover points of MERGED_COVER and SEED_COVER that no record of a test reached, per test."""
    reached = {}
    for record in records:
        points = reached.setdefault(record["test"], set())
        points |= {(group, name) for group, values in record["counters"].items() for name, amount in values.items()
                   if amount}
        points |= {("errors injected", name) for name, amount in record["errors"].items() if amount}
    missing = {}
    for test in MERGED_COVER:
        wanted = set(MERGED_COVER[test]) | set(SEED_COVER.get(test, ()))
        missing[test] = sorted(wanted - reached.get(test, set())) if test in reached else ["no run found"]
    return missing


def main(arguments):
    """Merged cover of the random tests over the run folders given, non-zero when a point is missed."""
    records = []
    for folder in arguments:
        path = Path(folder) / "coverage.json"
        if path.exists():
            records.append(json.loads(path.read_text()))
        else:
            print(f"{folder}: no coverage.json (run did not finish)")
    failed = 0
    for test, missing in merged_cover(records).items():
        seeds = sorted(str(record.get("seed")) for record in records if record["test"] == test)
        print(f"{test}: seeds {', '.join(seeds) or 'none'}; {len(missing)} cover points missed")
        for point in missing:
            print(f"  missed {point}")
        failed += len(missing)
    return 1 if failed else 0


def length_bin(beats):
    for limit in (1, 2, 4, 8, 16, 32, 60, 64, 128, 256):
        if beats <= limit:
            return f"<={limit}"
    return ">256"


def tlp_name(tlp):
    if isinstance(tlp, MessageTlp):
        return f"Msg {tlp.message_code:#04x}"
    name = tlp.fmt_type.name
    if is_cpl(tlp):
        name += f" {tlp.status.name}"
    if tlp.ep:
        name += " poisoned"
    if (is_mwr(tlp) or is_mrd(tlp)) and int(tlp.attr):
        name += f" attr {int(tlp.attr)}"
    return name


# =============================================================================
# Traffic generation
# =============================================================================
def random_enables(rng, address, length):
    if length == 1:
        return rng.choice((0xF, 0xF, 0x1, 0x6, 0x8, 0x3, 0xC, 0x5, 0x9, 0x0)), 0
    if length == 2 and address % 8 == 0 and rng.random() < 0.3:
        return rng.randint(1, 15), rng.randint(1, 15)
    return rng.choice(TOP_CONTIGUOUS), rng.choice(BOTTOM_CONTIGUOUS)


class Traffic:
    """Host, local and device traffic on both ports at once, with per-port pause for mode changes."""

    def __init__(self, env, stats):
        self.env = env
        self.rng = env.rng
        self.stats = stats
        self.board = env.scoreboard
        self.modes = [Modes(), Modes()]
        self.running = False
        self.paused = [False, False]
        self.host_paused = [False, False]
        self.device_paused = [False, False]
        self.local_enabled = True
        self.host_limit = [4, 4]
        self.device_depth = 3
        self.locks = RangeLocks()
        self.host_tasks = [[], []]
        self.local_tasks = []
        self.device_reads = [[], []]
        self.tags = [set(), set()]
        self.next_tag = [0, 0]
        self.vendor_answers = []
        self.buses = ((1, 1), (2, 3))
        self.watch = None
        self.completers = [InterleavedCompleter(env, port, stats) for port in range(2)]
        self.token = 0
        self.ecam_chance = 0.1
        self.intx_chance = 0.04
        self.msi_chance = 0.1
        self.tasks = []

    # -------------------------------------------------------------------------
    # Control
    # -------------------------------------------------------------------------
    def start(self):
        self.running = True
        self.tasks = [cocotb.start_soon(self._host(port)) for port in range(2)]
        self.tasks += [cocotb.start_soon(self._device(port)) for port in range(2)]
        self.tasks.append(cocotb.start_soon(self._local()))

    def stop(self):
        self.running = False

    def set_modes(self, port, modes):
        self.modes[port] = modes
        self.stats.drawn(modes)
        completer = self.completers[port]
        completer.rcb = modes.rcb
        completer.mps = self.rng.choice([size for size in (64, 128, 256) if size <= modes.mps and size >= modes.rcb])
        completer.attr_chance = 0.3

    def forget(self, port=None):
        """Drop the agents' own records of requests that a reset or link loss ended."""
        ports = range(2) if port is None else (port,)
        for number in ports:
            self.host_tasks[number] = [entry for entry in self.host_tasks[number] if not entry[0].done()]
            self.device_reads[number] = []
            self.tags[number] = set()
            self.completers[number].clear()
        for key in list(self.locks.entries):
            if port is None or key[0] == port:
                self.locks.entries.pop(key)

    def host_busy(self, port):
        self._reap(port)
        return bool(self.host_tasks[port])

    def device_busy(self, port):
        self._reap_reads(port)
        return bool(self.device_reads[port])

    def _reap(self, port):
        kept = []
        for task, key, token in self.host_tasks[port]:
            if task.done():
                self.locks.free(key, token)
            else:
                kept.append((task, key, token))
        self.host_tasks[port] = kept

    def _reap_reads(self, port):
        kept = []
        for request_tlp, key, token in self.device_reads[port]:
            request = self._board_read(port, request_tlp)
            done = request is not None and (request.aborted or len(request.sent) >= len(request.completions))
            if done or (request is None and self._dropped(port, request_tlp)):
                self.locks.free(key, token)
                self.tags[port].discard(int(request_tlp.tag))
            else:
                kept.append((request_tlp, key, token))
        self.device_reads[port] = kept

    def _dropped(self, port, tlp):
        return getattr(tlp, "rx_item", None) is not None and tlp.rx_item.dropped

    @staticmethod
    def _board_read(port, tlp):
        return getattr(tlp, "board_request", None)

    def busy_reasons(self, port):
        """What of one port is still in flight, empty when the port is quiet."""
        link = self.env.links[port]
        board = self.board
        memory = self.env.memory
        reasons = {
            "host requests": self.host_busy(port),
            "device reads": self.device_busy(port),
            "link RX queue": not link.idle(),
            "TX TLP": link.tx_current is not None or not link.deliver_queue.empty() or link.delivering,
            "completer": not self.completers[port].idle(),
            "posted TLPs expected": bool(board.exp_p[port]),
            "NP TLPs expected": bool(board.exp_np_read[port] or board.exp_np_write[port] or board.retry_np[port]),
            "tags in flight": bool(board.tags[port]),
            "device read completions expected": bool(board.exp_cpl[port]),
            "device writes expected": bool(board.dev_writes[port]),
            "MSI expected": bool(board.msi_expect[port]),
            "memory writes": any(record.awid == port for queue in memory.b_queues.values() for record in queue)
            or any(record.awid == port for record in memory.pending_aw)
            or (memory.b_current is not None and memory.b_current.awid == port),
            "memory reads": any(record.arid // 16 == port for record in memory.reads)
            or (memory.r_current is not None and memory.r_current.arid // 16 == port),
        }
        return [name for name, busy in reasons.items() if busy]

    def port_quiet(self, port):
        return not self.busy_reasons(port)

    async def pause(self, port, timeout=10000, what="pause"):
        """Stop new traffic of one port and wait until everything of it has ended."""
        self.paused[port] = True
        start = now()
        while not self.port_quiet(port):
            if now() - start > timeout:
                board = self.board
                detail = {
                    "reasons": self.busy_reasons(port), "tags": board.tags[port],
                    "NP": list(board.exp_np_read[port])[:3] + list(board.exp_np_write[port])[:3],
                    "P": list(board.exp_p[port])[:3], "completions": [
                        (hex(int(request.tlp.address)), len(request.sent), len(request.completions))
                        for request in list(board.exp_cpl[port])[:3]],
                    "host": [task for task, _, _ in self.host_tasks[port]][:4],
                }
                self.env.checker.expect(False, f"{what}: port {port} traffic not drained in {timeout} cycles: "
                                               f"{detail}")
                # Nothing later can pass once a request is lost, so the run stops here
                if self.watch is not None:
                    await self.watch.report(what)
                self.env.checker.final()
            await ClockCycles(self.env.dut.clk, 8)
        return True

    def resume(self, port):
        self.paused[port] = False

    async def wait_idle_bit(self, port, timeout=3000):
        start = now()
        while True:
            status = await self.env.read_reg(cfg.port_base(port) + cfg.STATUS)
            if status & STATUS_IDLE:
                return True
            if now() - start > timeout:
                self.env.checker.expect(False, f"port {port} STATUS idle bit not set within {timeout} cycles "
                                               f"of a quiet port (STATUS {status:#x})")
                return False

    async def change_modes(self, port, modes, what="mode change"):
        if self.board.relaxed[port]:
            return False
        """New modes for one port, written only once the port is quiet and shows its idle bit."""
        if not await self.pause(port, what=what):
            return False
        ok = await self.wait_idle_bit(port)
        if ok:
            base = cfg.port_base(port)
            await self.env.write_reg(base + cfg.CTRL, modes.ctrl)
            await self.env.write_reg(base + cfg.CTO, modes.cto)
            self.set_modes(port, modes)
            self.stats.modes.append(f"port {port} at cycle {now()}: {modes}")
            self.stats.count("mode changes", "while idle")
        self.resume(port)
        return ok

    # -------------------------------------------------------------------------
    # Host requests to one port
    # -------------------------------------------------------------------------
    def _id(self, port, read):
        if self.rng.random() < 0.15:
            return self.rng.choice(SHARED_IDS)
        return self.rng.choice(PORT_IDS[port])

    async def _host(self, port):
        clk = self.env.dut.clk
        while self.running:
            await ClockCycles(clk, self.rng.randint(1, 6))
            if self.paused[port] or self.host_paused[port] or not self.running:
                continue
            self._reap(port)
            if len(self.host_tasks[port]) >= self.host_limit[port]:
                continue
            choice = self.rng.random()
            if choice < self.ecam_chance:
                self._ecam(port)
            elif choice < 0.55:
                self._host_write(port)
            else:
                self._host_read(port)

    def _shape(self, write):
        """Beat size, byte length and alignment of a host burst."""
        rng = self.rng
        size = rng.choice((0, 1, 2, 3, 3, 3, 3))
        pick = rng.random()
        if pick < 0.35:
            beats = rng.randint(1, 2)
        elif pick < 0.8:
            beats = rng.randint(3, 16)
        elif pick < 0.95:
            beats = rng.randint(17, 60)
        else:
            beats = rng.randint(61, 96)
        step = 1 << size
        misalign = rng.randrange(step) if rng.random() < 0.5 else 0
        length = beats * step - misalign
        if write and rng.random() < 0.2:
            length = max(1, length - rng.randrange(step))
        return size, length, misalign

    def _count_shape(self, group, port, window, size, misalign):
        self.stats.count(group, f"port {port} window {window}")
        self.stats.count(group, f"size {size}")
        if misalign:
            self.stats.count(group, "unaligned start")

    def _host_write(self, port):
        rng = self.rng
        size, length, misalign = self._shape(True)
        for _ in range(4):
            window = rng.randrange(2)
            offset = rng.randrange(0, HOST_REGION - length - 8, 1 << size) + misalign
            key = (port, window)
            self.token += 1
            if self.locks.take(key, "write", offset, offset + length, self.token):
                break
        else:
            return
        data = rng.randbytes(length)
        self._count_shape("host writes", port, window, size, misalign)
        mask = None
        style = rng.random()
        if style < 0.3:
            drop = rng.choice((0.05, 0.3, 0.7))
            mask = [rng.random() >= drop for _ in range(length)]
            self.stats.count("host write strobes", "random drop")
        elif style < 0.34:
            mask = [False] * length
            self.stats.count("host write strobes", "none enabled")
        else:
            self.stats.count("host write strobes", "from address and length")
        address = self.env.host_address(port, window, offset)
        task = self.env.host.start_write(address, data, awid=self._id(port, False), size=size, mask=mask)
        self.host_tasks[port].append((task, key, self.token))

    def _host_read(self, port):
        rng = self.rng
        size, length, misalign = self._shape(False)
        for _ in range(4):
            window = rng.randrange(2)
            offset = rng.randrange(0, HOST_REGION - length - 8, 1 << size) + misalign
            key = (port, window)
            self.token += 1
            if self.locks.take(key, "read", offset, offset + length, self.token):
                break
        else:
            return
        self._count_shape("host reads", port, window, size, misalign)
        address = self.env.host_address(port, window, offset)
        task = self.env.host.start_read(address, length, arid=self._id(port, True), size=size)
        self.host_tasks[port].append((task, key, self.token))

    def _ecam_address(self, bus, device, function, register, byte=0):
        return ECAM_HOST | bus << 20 | device << 15 | function << 12 | register << 2 | byte

    def _ecam(self, port):
        """Type 0 to the port's device, Type 1 below it, with CRS now and then."""
        rng = self.rng
        config = self.env.model.port(port)
        sec, sub = config.sec_bus, config.sub_bus
        kind = rng.random()
        if sub > sec and kind < 0.4:
            bus, device, function = rng.randint(sec + 1, sub), rng.randrange(32), rng.randrange(8)
            config_type = 1
        else:
            bus, device = sec, 0
            function = 0 if rng.random() < 0.8 else rng.randint(1, 7)
            config_type = 0
            self.stats.count("ECAM", f"Type 0 port {port} function {'0' if function == 0 else 'other'}")
            if rng.random() < 0.08 and self.env.links[port].crs_remaining == 0:
                self.env.links[port].crs_remaining = rng.randint(1, 2)
                self.stats.count("ECAM", "CRS answers armed")
        size = rng.choice((0, 1, 2))
        byte = rng.randrange(0, 4, 1 << size)
        write = rng.random() < 0.4
        self.stats.count("ECAM", f"Type {config_type} {'write' if write else 'read'} port {port}")
        self.stats.count("ECAM", f"Type {config_type} {'write' if write else 'read'}")
        register = rng.choice(CFG_WRITABLE) if write else rng.randrange(0, 64)
        address = self._ecam_address(bus, device, function, register, byte)
        arid = self._id(port, not write)
        if write:
            length = 1 << size
            mask = [rng.random() < 0.7 for _ in range(length)] if rng.random() < 0.3 else None
            task = self.env.host.start_write(address, rng.randbytes(length), awid=arid, size=size, mask=mask)
        elif register == 0 and function == 0 and bus == sec:
            task = cocotb.start_soon(self._vendor_read(port, address, size, arid))
        else:
            task = self.env.host.start_read(address, 1 << size, arid=arid, size=size)
        self.host_tasks[port].append((task, None, 0))

    async def _vendor_read(self, port, address, size, arid):
        # An answer given while the port is under a fault is left to the scoreboard, which knows the outcomes
        # the fault allows, such as the contained all-ones answer
        result = await self.env.host.read(address, 1 << size, arid=arid, size=size)
        if not self.env.scoreboard.relaxed[port]:
            self.vendor_answers.append((result, port, address))
        return result

    # -------------------------------------------------------------------------
    # Requests answered by the block itself
    # -------------------------------------------------------------------------
    async def _local(self):
        clk = self.env.dut.clk
        rng = self.rng
        host = self.env.host
        while self.running:
            await ClockCycles(clk, rng.randint(20, 120))
            if not self.local_enabled or not self.running:
                continue
            self.local_tasks = [task for task in self.local_tasks if not task.done()]
            if len(self.local_tasks) >= 3:
                continue
            ident = rng.choice(LOCAL_IDS) if rng.random() < 0.7 else rng.choice(SHARED_IDS)
            pick = rng.randrange(10)
            if pick == 0:
                address = DECERR_BASE + rng.randrange(0, 1 << 20)
                task = host.start_read(address, rng.randint(1, 200), arid=ident, size=rng.choice((0, 2, 3)))
                self.stats.count("local answers", "DECERR read")
            elif pick == 1:
                address = DECERR_BASE + rng.randrange(0, 1 << 20)
                task = host.start_write(address, rng.randbytes(rng.randint(1, 100)), awid=ident)
                self.stats.count("local answers", "DECERR write")
            elif pick == 2:
                bus = rng.choice((0, 0, 7, 200))
                address = self._ecam_address(bus, rng.randrange(32), rng.randrange(8), rng.randrange(64))
                task = host.start_read(address, 4, arid=ident, size=2)
                self.stats.count("local answers", "ECAM not routed read")
            elif pick == 3:
                sec = self.env.model.port(rng.randrange(2)).sec_bus
                address = self._ecam_address(sec, rng.randint(1, 31), 0, rng.randrange(64))
                task = host.start_write(address, rng.randbytes(4), awid=ident, size=2)
                self.stats.count("local answers", "ECAM no device write")
            elif pick == 4:
                sec = self.env.model.port(rng.randrange(2)).sec_bus
                address = self._ecam_address(sec, 0, 0, rng.randrange(64))
                task = host.start_read(address, 8 * rng.randint(1, 3), arid=ident, size=3)
                self.stats.count("local answers", "ECAM too wide or long")
            elif pick == 5:
                port = rng.randrange(2)
                address = self.env.host_address(port, rng.randrange(2), rng.randrange(0, HOST_REGION, 64))
                task = cocotb.start_soon(host.axi.write(address, rng.randbytes(16), awid=ident, size=3,
                                                        burst=AxiBurstType.FIXED))
                self.stats.count("local answers", "FIXED burst write")
            elif pick == 6:
                port = rng.randrange(2)
                address = self.env.host_address(port, rng.randrange(2), rng.randrange(0, HOST_REGION, 32))
                task = cocotb.start_soon(host.axi.read(address, 32, arid=ident, size=3, burst=AxiBurstType.WRAP))
                self.stats.count("local answers", "WRAP burst read")
            elif pick == 7:
                port = rng.randrange(2)
                address = self.env.host_address(port, rng.randrange(2), rng.randrange(0, HOST_REGION, 64))
                task = cocotb.start_soon(host.axi.read(address, 8 * rng.randint(1, 4), arid=ident, size=3,
                                                       burst=AxiBurstType.FIXED))
                self.stats.count("local answers", "FIXED burst read")
            elif pick == 8:
                port = rng.randrange(2)
                address = self.env.host_address(port, rng.randrange(2), rng.randrange(0, HOST_REGION, 32))
                task = cocotb.start_soon(host.axi.write(address, rng.randbytes(32), awid=ident, size=3,
                                                        burst=AxiBurstType.WRAP))
                self.stats.count("local answers", "WRAP burst write")
            else:
                sec = self.env.model.port(rng.randrange(2)).sec_bus
                address = self._ecam_address(sec, 0, 0, rng.choice(CFG_WRITABLE), rng.choice((0, 2)))
                task = host.start_write(address, rng.randbytes(8 * rng.randint(1, 2)), awid=ident, size=3)
                self.stats.count("local answers", "ECAM too wide or long write")
            self.local_tasks.append(task)

    # -------------------------------------------------------------------------
    # Device requests on one port
    # -------------------------------------------------------------------------
    def _rid(self, port):
        base = int(self.env.endpoints[port].pcie_id) & ~7
        return base | (self.rng.randrange(8) if self.rng.random() < 0.5 else 0)

    def _attr(self):
        roll = self.rng.random()
        if roll < 0.6:
            return 0
        return self.rng.choice((ATTR_RO, ATTR_IDO, ATTR_RO | ATTR_IDO, ATTR_NS))

    async def _device(self, port):
        clk = self.env.dut.clk
        link = self.env.links[port]
        rng = self.rng
        while self.running:
            await ClockCycles(clk, rng.randint(1, 8))
            if self.paused[port] or self.device_paused[port] or not self.running:
                continue
            if len(link.rx_queue) >= self.device_depth or not link.up:
                continue
            roll = rng.random()
            if roll < self.intx_chance:
                self._intx(port)
            elif roll < self.intx_chance + self.msi_chance:
                self._msi(port)
            elif roll < 0.7:
                self._device_write(port)
            else:
                self._device_read(port)

    def _area(self, port, high):
        base = PORT_AREA[port]
        if high:
            base += (self.rng.randint(1, 255) << 32)
        return base

    def _device_write(self, port):
        rng = self.rng
        mps = self.modes[port].mps
        pick = rng.random()
        if pick < 0.3:
            length = rng.choice((1, 1, 2, 3))
        elif pick < 0.8:
            length = rng.randint(1, mps // 4)
        else:
            length = mps // 4
        high = rng.random() < 0.25
        for _ in range(4):
            offset = rng.randrange(0, AREA_BYTES - 4 * length, 4)
            if (offset % 4096) + 4 * length > 4096:
                offset = (offset // 4096) * 4096 + 4096 - 4 * length
            address = self._area(port, high) + offset
            key = ("device", port, address >> 32)
            self.token += 1
            if not self.locks._overlaps(key, "write", address & 0xFFFFFFFF, (address & 0xFFFFFFFF) + 4 * length):
                break
        else:
            return
        first_be, last_be = random_enables(rng, address, length)
        tlp = make_mwr(address, rng.randbytes(4 * length), self._rid(port), first_be, last_be,
                       attr=self._attr(), force_64=high or rng.random() < 0.05)
        self._count_device("device writes", tlp, length, mps)
        self.env.links[port].send(tlp)

    def _count_device(self, group, tlp, length, mps=None):
        count = self.stats.count
        first_be, last_be = int(tlp.first_be), int(tlp.last_be)
        if length == 1:
            count(group, "zero length" if first_be == 0 else "one DW")
            if first_be in (0x5, 0x9):
                count(group, "one DW, enables with a hole")
        elif length == 2 and (first_be not in TOP_CONTIGUOUS or last_be not in BOTTOM_CONTIGUOUS):
            count(group, "QW pair, enables with a hole")
        elif mps is not None and 4 * length == mps:
            count(group, "MPS")
        elif length > 128:
            count(group, "above 512 B")
        if int(tlp.address) >> 32:
            count(group, "above 4 GB")
        if int(tlp.address) % 32 and 4 * length + int(tlp.address) % 32 > 32:
            count(group, "unaligned, several memory beats")

    def _device_read(self, port):
        rng = self.rng
        self._reap_reads(port)
        if len(self.device_reads[port]) >= 8:
            return
        pick = rng.random()
        if pick < 0.3:
            length = rng.choice((1, 1, 2, 3, 4))
        elif pick < 0.85:
            length = rng.randint(5, 128)
        else:
            length = rng.randint(129, 1024)
        attr = self._attr()
        # An IDO read waits only for its own function's writes, so it reads memory that no write touches
        shared = rng.random() < 0.4 or bool(attr & ATTR_IDO)
        high = rng.random() < 0.2
        base = SHARED_READ_AREA if shared else self._area(port, high)
        if shared and high:
            base += rng.randint(1, 255) << 32
        offset = rng.randrange(0, AREA_BYTES, 4)
        if (offset % 4096) + 4 * length > 4096:
            offset = (offset // 4096) * 4096 + 4096 - 4 * length
        address = base + offset
        free = [tag for tag in range(256) if tag not in self.tags[port]]
        tag = free[self.next_tag[port] % len(free)]
        self.next_tag[port] += rng.randint(1, 5)
        tlp = make_mrd(address, 4 * length, self._rid(port), tag, attr=attr,
                       force_64=high or rng.random() < 0.05)
        if length == 1 and rng.random() < 0.15:
            tlp.first_be = 0
            self.stats.count("device reads", "zero length")
        else:
            tlp.first_be, tlp.last_be = random_enables(rng, address, length)
        self._count_device("device reads", tlp, length)
        key = ("device", port, address >> 32)
        self.token += 1
        if not shared:
            self.locks.take(key, "read", address & 0xFFFFFFFF, (address & 0xFFFFFFFF) + 4 * length, self.token)
        self.tags[port].add(tag)
        item = self.env.links[port].send(tlp)
        tlp.rx_item = item
        self.device_reads[port].append((tlp, key, self.token))

    def _msi(self, port):
        rng = self.rng
        self.stats.count("interrupts", "MSI sent")
        vector = rng.randrange(1024)
        tlp = make_mwr(DOORBELL + 4 * vector, rng.randbytes(4), self._rid(port), 0xF, 0, attr=self._attr())
        self.env.links[port].send(tlp)

    def _intx(self, port):
        rng = self.rng
        self.stats.count("interrupts", "INTx message sent")
        code = (MSG_ASSERT_INTA if rng.random() < 0.5 else MSG_DEASSERT_INTA) + rng.randrange(4)
        self.env.links[port].send(MessageTlp(code, ROUTE_LOCAL, self._rid(port) & ~7))


# =============================================================================
# Device memory contents
# =============================================================================
def fill_devices(env):
    for port in range(2):
        for window in range(2):
            env.fill_bar(port, env.pcie_address(port, window, 0), env.rng.randbytes(HOST_REGION))


def endpoint_regions(env, port):
    endpoint = env.endpoints[port]
    return [(BAR32[port], endpoint.regions[0]), (BAR64[port], endpoint.regions[1])]


def check_vendor_reads(env, traffic):
    """Configuration reads of register 0 of a port's device give its vendor and device ID."""
    checked = 0
    for result, port, address in traffic.vendor_answers:
        if result is None or int(result.resp) != 0:
            continue
        seen = bytes(result.data)
        lane = address & 3
        value = (0x1D0F | (0x5300 + port) << 16).to_bytes(4, "little")[lane:lane + len(seen)]
        crs_visible = bytes([0x01, 0x00, 0xFF, 0xFF])[lane:lane + len(seen)]
        env.checker.expect(seen in (value, crs_visible), f"port {port} vendor and device ID read at {address:#x}: "
                                                         f"{seen.hex()} instead of {value.hex()}")
        checked += 1
    traffic.vendor_answers = []
    return checked


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
