# =============================================================================
# err_support.py
# Faulty TLPs, error registers, pin monitor and timer expiry
# =============================================================================

import os
import struct

import cocotb
from cocotb.triggers import Event, RisingEdge

from model import config as cfg
from tb.common import now
from tb.tlp import PcieId, Tlp, TlpType, make_mrd, make_mwr

from .trk_support import TICK, PinWatch, fill, settle, until_cycle, wait_tasks

# Fmt values
FMT_3DW = 0b000
FMT_4DW = 0b001
FMT_3DW_DATA = 0b010
FMT_4DW_DATA = 0b011

# Type values
TYPE_MEM = 0b00000
TYPE_CPL = 0b01010

OKAY, SLVERR, DECERR = 0, 2, 3
CPL_SC, CPL_UR, CPL_CRS, CPL_CA = 0, 1, 2, 4

# Port states in STATUS[3:2]
STATE_DOWN, STATE_NORMAL, STATE_CONTAINED, STATE_DRAINING = 0, 1, 2, 3

# CTRL fields
CTRL_MPS_256 = 1 << 0
CTRL_RCB_128 = 1 << 3
CTRL_RESP_ONES = 1 << 10
CTRL_MRRS_512 = 2 << 1
TRIGGER_SHIFT = 8
STATUS_RELEASE_PENDING = 1 << 5

ALL_ERRORS = (1 << cfg.ERR_MSG_COR + 1) - 1


def run_seed():
    """The seed of this run, which the per-test cocotb seed is derived from."""
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def ctrl_value(trigger=cfg.TRIG_ANY_UNCOR, resp_ones=False, mps256=False, rcb128=False, mrrs=2):
    value = (trigger << TRIGGER_SHIFT) | (mrrs << 1)
    if resp_ones:
        value |= CTRL_RESP_ONES
    if mps256:
        value |= CTRL_MPS_256
    if rcb128:
        value |= CTRL_RCB_128
    return value


# =============================================================================
# Raw TLP headers
# =============================================================================
def dw0(fmt, kind, length, tc=0, attr=0, td=0, ep=0):
    value = (fmt & 7) << 29 | (kind & 0x1F) << 24 | (tc & 7) << 20 | ((attr >> 2) & 1) << 18
    value |= (td & 1) << 15 | (ep & 1) << 14 | (attr & 3) << 12 | (length & 0x3FF)
    return value


def header_bytes(dwords):
    return b"".join(struct.pack(">L", dword & 0xFFFFFFFF) for dword in dwords)


def request_header(fmt, kind, length, requester_id, tag, first_be, last_be, address, td=0, ep=0):
    dw1 = (requester_id & 0xFFFF) << 16 | (tag & 0xFF) << 8 | (last_be & 0xF) << 4 | (first_be & 0xF)
    if fmt & 1:
        return header_bytes([dw0(fmt, kind, length, td=td, ep=ep), dw1, address >> 32, address & 0xFFFFFFFC])
    return header_bytes([dw0(fmt, kind, length, td=td, ep=ep), dw1, address & 0xFFFFFFFC])


def completion_header(length, completer_id, status, byte_count, requester_id, tag, lower_address,
                      with_data=True, ep=0, tc=0, attr=0):
    fmt = FMT_3DW_DATA if with_data else FMT_3DW
    dw1 = (completer_id & 0xFFFF) << 16 | (status & 7) << 13 | (byte_count & 0xFFF)
    dw2 = (requester_id & 0xFFFF) << 16 | (tag & 0xFF) << 8 | (lower_address & 0x7F)
    return header_bytes([dw0(fmt, TYPE_CPL, length if with_data else 0, tc=tc, attr=attr, ep=ep), dw1, dw2])


def header_dwords(header):
    """The four DWs a header log holds, DW3 zero for a 3DW header."""
    words = [int.from_bytes(header[4 * index:4 * index + 4], "big") for index in range(len(header) // 4)]
    return (words + [0, 0, 0, 0])[:4]


def posted_carrier(address=0, length=1):
    """A library TLP of the posted class, for the link model's credit accounting."""
    return make_mwr(address, bytes(4 * max(length, 1)), 0)


def nonposted_carrier(address=0):
    return make_mrd(address, 4, 0, 0)


def completion_carrier():
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA
    return tlp


SKIP_FLAGS = ("malformed", "unexpected", "dropped")


def send_raw(link, carrier, header, payload=b"", flags=SKIP_FLAGS):
    """Queue a TLP with a hand-made header; flags tell the shared scoreboard to skip it."""
    item = link.send(carrier, header=header, payload=payload)
    item.done = Event()
    for flag in flags:
        setattr(item, flag, True)
    return item


def memwr_item(link, address, payload, requester_id, first_be=0xF, last_be=None, length=None, td=0, ep=0,
               four_dw=None, flags=SKIP_FLAGS):
    dwords = length if length is not None else len(payload) // 4
    if last_be is None:
        last_be = 0xF if dwords > 1 else 0
    four = four_dw if four_dw is not None else address >= (1 << 32)
    fmt = FMT_4DW_DATA if four else FMT_3DW_DATA
    header = request_header(fmt, TYPE_MEM, dwords, requester_id, 0, first_be, last_be, address, td=td, ep=ep)
    return send_raw(link, posted_carrier(address, dwords), header, payload, flags)


# =============================================================================
# Error registers
# =============================================================================
async def read_errors(env, port):
    base = cfg.port_base(port)
    status = await env.read_reg(base + cfg.ERR_STATUS)
    log_ctrl = await env.read_reg(base + cfg.LOG_CTRL)
    header = [await env.read_reg(base + cfg.LOG_HDR0 + 4 * index) for index in range(4)]
    return status, log_ctrl, header


async def clear_errors(env, port):
    base = cfg.port_base(port)
    await env.write_reg(base + cfg.ERR_STATUS, ALL_ERRORS)
    await env.write_reg(base + cfg.LOG_CTRL, 1)


async def expect_errors(env, port, bits, log_bit=None, header=None, what=""):
    """ERR_STATUS equal to bits, and the log holding log_bit with header (None: log empty)."""
    check = env.checker
    status, log_ctrl, logged = await read_errors(env, port)
    expected = 0
    for bit in bits:
        expected |= 1 << bit
    check.equal(status & ALL_ERRORS, expected, f"{what}: port {port} ERR_STATUS")
    if log_bit is None:
        check.equal(log_ctrl & 1, 0, f"{what}: port {port} log valid")
        return status
    check.equal(log_ctrl & 1, 1, f"{what}: port {port} log valid")
    check.equal((log_ctrl >> 4) & 0xF, log_bit, f"{what}: port {port} logged error bit")
    if header is not None:
        expected_dwords = header_dwords(header)
        check.equal([f"{word:08x}" for word in logged], [f"{word:08x}" for word in expected_dwords],
                    f"{what}: port {port} logged header")
    return status


async def port_status(env, port):
    return await env.read_reg(cfg.port_base(port) + cfg.STATUS)


async def port_state(env, port):
    return ((await port_status(env, port)) >> 2) & 3


async def program_ctrl(env, port, value):
    await env.write_reg(cfg.port_base(port) + cfg.CTRL, value)


async def release(env, port):
    await env.write_reg(cfg.port_base(port) + cfg.LINK_CTRL, 1)


# =============================================================================
# Pin presentation monitor
# =============================================================================
class Presentation:
    """One transfer on an output channel: first presentation and handshake cycles."""

    __slots__ = ("present", "cycle", "fields", "port")

    def __init__(self, present, fields):
        self.present = present
        self.cycle = None
        self.fields = fields
        self.port = None

    def __repr__(self):
        shown = ", ".join(f"{key}={value:#x}" for key, value in self.fields.items() if isinstance(value, int))
        return f"<presented @{self.present} taken @{self.cycle} port {self.port} {shown}>"


class Channel:
    def __init__(self, valid, ready, fields, tag=None):
        self.valid = valid
        self.ready = ready
        self.fields = fields
        self.tag = tag
        self.current = None
        self.log = []

    def sample(self, cycle):
        taken = None
        if int(self.valid.value):
            if self.current is None:
                self.current = Presentation(cycle, {name: int(signal.value) for name, signal in self.fields.items()})
                if self.tag is not None:
                    self.current.port = self.tag(self.current.fields)
                self.log.append(self.current)
            if int(self.ready.value):
                self.current.cycle = cycle
                taken = self.current
                self.current = None
        return taken

    def reset(self):
        self.current = None


class PinMonitor:
    """First presentations on the memory port, host R and the interrupt stream, with link pins.

    Every transfer is tagged with the PCIe port whose TLP it carries: AWID for
    memory writes (W beats through the AW order), the ARID slot range for
    memory reads, msi_port for interrupts and the decoded route for host R.
    """

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.dut = dut

        def channel(prefix, valid, ready, names, tag=None):
            return Channel(getattr(dut, prefix + valid), getattr(dut, prefix + ready),
                           {name: getattr(dut, prefix + name) for name in names}, tag)

        self.aw = channel("m_axi_", "awvalid", "awready", ("awid", "awaddr", "awlen"),
                          lambda fields: fields["awid"])
        self.w = channel("m_axi_", "wvalid", "wready", ("wstrb", "wlast", "wdata"))
        self.ar = channel("m_axi_", "arvalid", "arready", ("arid", "araddr", "arlen"),
                          lambda fields: fields["arid"] // 16)
        self.msi = channel("", "msi_valid", "msi_ready", ("msi_port", "msi_rid", "msi_offset", "msi_data"),
                           lambda fields: fields["msi_port"])
        self.aw_order = []
        self.w_burst = 0
        self.irq_rise = []
        self.link_disable = [[], []]
        self.dl_up = [[], []]
        self.resets = []
        self.r_beats = []
        env.host.monitor.r_listeners.append(self._on_r)
        cocotb.start_soon(self._run())

    def _on_r(self, entry):
        self.r_beats.append(entry)

    async def _run(self):
        dut = self.dut
        irq = 0
        disable = [None, None]
        up = [None, None]
        in_reset = True
        while True:
            await RisingEdge(dut.clk)
            cycle = now()
            if not int(dut.rst_n.value):
                if not in_reset:
                    self.resets.append(cycle)
                in_reset = True
                for chan in (self.aw, self.w, self.ar, self.msi):
                    chan.reset()
                self.w_burst = len(self.aw_order)
                continue
            in_reset = False
            taken = self.aw.sample(cycle)
            if taken is not None:
                self.aw_order.append(taken)
            count = len(self.w.log)
            beat = self.w.sample(cycle)
            if len(self.w.log) > count:
                self.w.log[-1].fields["burst"] = self.w_burst
            if beat is not None and beat.fields["wlast"]:
                self.w_burst += 1
            self.ar.sample(cycle)
            self.msi.sample(cycle)
            level = int(dut.irq_err.value)
            if level and not irq:
                self.irq_rise.append(cycle)
            irq = level
            for port in range(2):
                value = int(getattr(dut, f"pcie{port}_link_disable").value)
                if value != disable[port]:
                    self.link_disable[port].append((cycle, value))
                    disable[port] = value
                value = int(getattr(dut, f"pcie{port}_dl_up").value)
                if value != up[port]:
                    self.dl_up[port].append((cycle, value))
                    up[port] = value

    def _w_port(self, burst):
        if burst < len(self.aw_order):
            return self.aw_order[burst].port
        return None

    def fix_w_ports(self):
        """W beats presented ahead of their AW get their port once the AW is known."""
        for beat in self.w.log:
            if beat.port is None:
                burst = beat.fields.get("burst")
                if burst is not None:
                    beat.port = self._w_port(burst)

    def irq_after(self, cycle):
        for rise in self.irq_rise:
            if rise >= cycle:
                return rise
        return None

    def level_at(self, edges, cycle):
        value = None
        for when, level in edges:
            if when > cycle:
                break
            value = level
        return value

    def first_edge(self, edges, level, after):
        for when, value in edges:
            if when >= after and value == level:
                return when
        return None

    def gate_violations(self, port, start, r_violation=None):
        """Transfers of port first presented at or after start that carry a TLP of that port.

        r_violation(entry) tells whether a host R beat carries data of the port
        rather than its contained response.
        """
        self.fix_w_ports()
        found = []
        for item in self.aw.log:
            if item.port == port and item.present >= start:
                found.append(("memory AW", item))
        for item in self.ar.log:
            if item.port == port and item.present >= start:
                found.append(("memory AR", item))
        for item in self.w.log:
            if item.port == port and item.present >= start and item.fields["wstrb"] != 0:
                found.append(("memory W with strobes", item))
        for item in self.msi.log:
            if item.port == port and item.present >= start:
                found.append(("MSI", item))
        if r_violation is not None:
            for entry in self.r_beats:
                if entry["present"] >= start and r_violation(entry):
                    found.append(("host R", entry))
        return found


async def wait_for(env, condition, timeout, what):
    start = now()
    while not condition():
        if now() - start > timeout:
            env.checker.expect(False, f"timed out after {timeout} cycles waiting for {what}")
            return False
        await RisingEdge(env.dut.clk)
    return True


def device_id(env, port):
    return int(PcieId(env.endpoints[port].pcie_id.bus, 0, 0))


# =============================================================================
# Completion timer expiry
# =============================================================================
SWEEP_READS = 16
SWEEP_ATTEMPTS = 3

# Offsets inside a tick interval that are far enough from both ticks for the
# interval of a timer start to be certain
SAFE_FIRST = 4
SAFE_LAST = TICK - 8


def start_host_read(env, port, offset, size, arid):
    fill(env, port, offset, size)
    return env.host.start_read(env.host_address(port, 0, offset), size, arid=arid)


def mrd_record(env, tx, port, offset):
    records = tx.for_address(port, env.pcie_address(port, 0, offset))
    return records[-1] if records else None


class ExpiryClock:
    """Tick phase of one port's completion timers, taken from the expiry cycle.

    Sixteen reads started in one tick interval get one-beat completions, one a
    cycle across the expiry. The last accepted beat is the expiry, which is a
    tick, so every later expiry follows from its MRd's start cycle. The
    timeout bit alone drives irq_err meanwhile, which gives timeout_delay.
    """

    def __init__(self, env, port, completer, book, tx, cto):
        self.env = env
        self.port = port
        self.completer = completer
        self.book = book
        self.tx = tx
        self.period = cto * TICK
        self.phase = None
        self.timed_out = []
        self.first_mrd = None
        self.first_delay = None
        self.timeout_delay = None
        self.pins = PinWatch(env)

    def offset_in_tick(self, cycle):
        return (cycle - self.phase) % TICK

    def expiry(self, start_cycle):
        """Expiry cycle of a timer whose MRd's first beat left TX at start_cycle."""
        return start_cycle - self.offset_in_tick(start_cycle) + self.period + TICK

    def safe(self, start_cycle):
        return SAFE_FIRST <= self.offset_in_tick(start_cycle) <= SAFE_LAST

    async def unmask_only(self, bit):
        """Clears the port's status and log and lets only one error bit drive irq_err; returns the cycle."""
        await self.env.write_reg(cfg.port_base(self.port) + cfg.ERR_MASK, ALL_ERRORS & ~(1 << bit))
        await clear_errors(self.env, self.port)
        await settle(self.env, 2)
        self.env.checker.equal(int(self.env.dut.irq_err.value), 0, f"irq_err with only bit {bit} unmasked and cleared")
        return now()

    async def irq_delay(self, watch_from, item, what):
        """Cycles from the last beat of an RX TLP to the first rise of irq_err after watch_from."""
        if not await wait_for(self.env, lambda: item.eop_cycle is not None, 400, f"{what}: last beat"):
            return None
        await settle(self.env, 40)
        rise = self.pins.irq_after(watch_from)
        if not self.env.checker.expect(rise is not None, f"{what}: irq_err rise"):
            return None
        self.env.log.info("%s: irq_err %d cycles after the last beat", what, rise - item.eop_cycle)
        return rise - item.eop_cycle

    async def align(self, offset, phase=None):
        phase = self.phase if phase is None else phase
        while (now() - phase) % TICK != offset:
            await settle(self.env, 1)

    async def learn(self, base):
        env = self.env
        check = env.checker
        port = self.port
        completer = self.completer
        link = env.links[port]

        # Rough phase
        offset = base + 0x40
        task = start_host_read(env, port, offset, 8, arid=20)
        if not await wait_for(env, lambda: len(completer.held) >= 1, 500, "calibration MRd"):
            return False
        self.first_mrd = completer.held.pop(0)
        if not await wait_tasks(env, [task], self.period + TICK + 400, "calibration read"):
            return False
        first = self.book.find(env.host_address(port, 0, offset))
        self.book.expect_failed(first, "calibration read")
        first_record = mrd_record(env, self.tx, port, offset)
        self.timed_out.append(first_record)
        # SLVERR leaves a few cycles after the expiry tick
        rough = (first.first_present - 3) % TICK

        # Sweep across the expiry
        shift = 0
        for attempt in range(SWEEP_ATTEMPTS):
            watch_from = await self.unmask_only(cfg.ERR_CPL_TIMEOUT)
            await self.align(8, rough)
            offsets = [base + 0x20000 * (attempt + 1) + 0x1000 * index + 0x40 for index in range(SWEEP_READS)]
            tasks = [start_host_read(env, port, offset, 8, arid=index) for index, offset in enumerate(offsets)]
            if not await wait_for(env, lambda: len(completer.held) >= SWEEP_READS, 600, "sweep MRds on TX"):
                return False
            mrds = {int(tlp.address): tlp for tlp in completer.held}
            completer.held.clear()
            records = [mrd_record(env, self.tx, port, offset) for offset in offsets]
            if not check.expect(None not in records and len(mrds) == SWEEP_READS,
                                f"sweep attempt {attempt}: {SWEEP_READS} MRds"):
                return False
            guess = records[0].sop_cycle - (records[0].sop_cycle - rough) % TICK + self.period + TICK + shift

            # One completion a cycle around the guess
            await until_cycle(env, guess - SWEEP_READS // 2 - 2)
            items = []
            for offset in offsets:
                completions = completer.completions(mrds[env.pcie_address(port, 0, offset)])
                check.equal(len(completions), 1, "one completion for an eight-byte read")
                items.append(link.send(completions[0]))
            if not await wait_tasks(env, tasks, 1000, f"sweep attempt {attempt}"):
                return False
            if not await wait_for(env, lambda: all(item.eop_cycle is not None for item in items), 200,
                                  "sweep completions taken"):
                return False
            await settle(env, 20)

            accepted = []
            timed_out = []
            for offset, record, item in zip(offsets, records, items):
                read = self.book.find(env.host_address(port, 0, offset))
                if read.resps == [OKAY]:
                    self.book.expect_model(read, f"sweep attempt {attempt}: accepted")
                    accepted.append(item.eop_cycle)
                else:
                    check.equal(read.resps, [SLVERR], f"sweep attempt {attempt}: {read} response")
                    timed_out.append(item.eop_cycle)
                    self.timed_out.append(record)
            last_beats = [item.eop_cycle for item in items]
            env.log.info("sweep attempt %d: last beats %d to %d, %d accepted, %d timed out", attempt,
                         min(last_beats), max(last_beats), len(accepted), len(timed_out))
            if not (accepted and timed_out):
                shift += 16 if accepted else -16
                continue

            # Exact expiry
            check.expect(max(accepted) < min(timed_out),
                         f"sweep outcome not monotonic in the last-beat cycle: accepted {sorted(accepted)}, "
                         f"timed out {sorted(timed_out)}")
            if not check.equal(min(timed_out) - max(accepted), 1,
                               "cycles between the last accepted and the first timed-out beat"):
                return False
            expiry = max(accepted)
            self.phase = expiry % TICK
            for record in records:
                check.expect(self.safe(record.sop_cycle),
                             f"sweep MRd at cycle {record.sop_cycle} is {self.offset_in_tick(record.sop_cycle)} "
                             f"cycles after a tick")
                check.equal(self.expiry(record.sop_cycle), expiry,
                            f"expiry of the sweep MRd at cycle {record.sop_cycle}")
            if self.safe(first_record.sop_cycle):
                self.first_delay = int(first.first_present - self.expiry(first_record.sop_cycle))
            rise = self.pins.irq_after(watch_from)
            if not check.expect(rise is not None and rise > expiry, f"irq_err rise after the expiry {expiry}: {rise}"):
                return False
            self.timeout_delay = rise - expiry
            env.log.info("port %d: expiry at cycle %d, ticks at %d modulo %d, SLVERR %s and irq_err %d cycles after it",
                         port, expiry, self.phase, TICK, self.first_delay, self.timeout_delay)
            return True
        check.expect(False, f"no sweep of {SWEEP_ATTEMPTS} gave both outcomes")
        return False
