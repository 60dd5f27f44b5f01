# =============================================================================
# trk_support.py
# Completer, beat holds and host read records
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import TlpAttr

from model import config as cfg
from model.rc_model import beat_lanes
from tb.common import now
from tb.tlp import CplStatus, PcieId, Tlp, is_cfg, is_mrd, make_mwr

OKAY, SLVERR, DECERR = 0, 2, 3
TICK = 80

# CTRL fields
CTRL_MPS_256 = 1 << 0
CTRL_RCB_128 = 1 << 3
CTRL_RO_EN = 1 << 4
CTRL_IDO_EN = 1 << 5
CTRL_CRS_VIS = 1 << 6
TRIGGER_SHIFT = 8
MRRS_CODES = {128: 0, 256: 1, 512: 2}

ALL_ERRORS = (1 << (cfg.ERR_MSG_COR + 1)) - 1


def ctrl_value(trigger=cfg.TRIG_OFF, mps=128, mrrs=512, rcb=64, ro=False, ido=False, crs_vis=False):
    value = (trigger << TRIGGER_SHIFT) | (MRRS_CODES[mrrs] << 1)
    if mps == 256:
        value |= CTRL_MPS_256
    if rcb == 128:
        value |= CTRL_RCB_128
    if ro:
        value |= CTRL_RO_EN
    if ido:
        value |= CTRL_IDO_EN
    if crs_vis:
        value |= CTRL_CRS_VIS
    return value


def bits(*numbers):
    value = 0
    for number in numbers:
        value |= 1 << number
    return value


# =============================================================================
# Waiting
# =============================================================================
async def settle(env, cycles):
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)


async def until_cycle(env, cycle):
    while now() < cycle:
        await RisingEdge(env.dut.clk)


async def wait_for(env, condition, timeout, what):
    start = now()
    while not condition():
        if now() - start > timeout:
            env.checker.expect(False, f"timed out after {timeout} cycles waiting for {what}")
            return False
        await RisingEdge(env.dut.clk)
    return True


# =============================================================================
# Scoreboard detachment
# =============================================================================
def detach_scoreboard(env):
    """Take the shared scoreboard off every monitor, for tests that expect timeouts or drops."""
    board = env.scoreboard
    monitor = env.host.monitor
    groups = [monitor.aw_listeners, monitor.w_listeners, monitor.b_listeners, monitor.ar_listeners,
              monitor.r_listeners, env.memory.write_listeners, env.memory.b_listeners,
              env.memory.read_listeners, env.irq.present_listeners]
    for link in env.links:
        groups += [link.tx_listeners, link.rx_listeners]
    for listeners in groups:
        for method in list(listeners):
            cells = [cell.cell_contents for cell in (getattr(method, "__closure__", None) or ())]
            if getattr(method, "__self__", None) is board or board in cells:
                listeners.remove(method)


# =============================================================================
# Host reads
# =============================================================================
class HostRead:
    def __init__(self, entry, model):
        self.id = entry["id"]
        self.address = entry["addr"]
        self.length = entry["len"]
        self.size = entry["size"]
        self.ar_cycle = entry["cycle"]
        self.model = model
        self.port = model.port
        self.beats = []

    @property
    def done(self):
        return len(self.beats) > self.length

    @property
    def resps(self):
        return [beat["resp"] for beat in self.beats]

    @property
    def first_present(self):
        return self.beats[0]["present"] if self.beats else None

    @property
    def last_present(self):
        return self.beats[-1]["present"] if self.done else None

    def __repr__(self):
        return f"read(id={self.id}, addr={self.address:#x}, beats={self.length + 1}, ar@{self.ar_cycle})"


class ReadBook:
    """Every host read from its AR, with its R beats in ID order."""

    def __init__(self, env):
        self.env = env
        self.check = env.checker
        self.reads = []
        self.open = {}
        env.host.monitor.ar_listeners.append(self._on_ar)
        env.host.monitor.r_listeners.append(self._on_r)

    def _on_ar(self, entry):
        model = self.env.model.host_read(entry["id"], entry["addr"], entry["len"], entry["size"], entry["burst"])
        read = HostRead(entry, model)
        self.reads.append(read)
        self.open.setdefault(entry["id"], deque()).append(read)

    def _on_r(self, entry):
        queue = self.open.get(entry["id"])
        if not self.check.expect(bool(queue), f"R beat for ID {entry['id']} at {entry['cycle']} with no read open"):
            return
        read = queue[0]
        index = len(read.beats)
        read.beats.append(entry)
        self.check.equal(entry["last"], int(index == read.length), f"{read} beat {index} RLAST")
        if read.done:
            queue.popleft()

    def find(self, address, arid=None):
        found = [read for read in self.reads if read.address == address and (arid is None or read.id == arid)]
        return found[-1] if found else None

    def mismatches(self, read):
        """Beats whose response or data differ from the reference model."""
        expected = self.env.model.expected_beats(read.model)
        wrong = []
        for index, entry in enumerate(read.beats):
            lanes, data, resp = expected[index]
            if entry["resp"] != resp:
                wrong.append((index, f"resp {entry['resp']} instead of {resp}"))
                continue
            if data is None:
                continue
            seen = entry["data"].to_bytes(8, "little")
            for lane in lanes:
                if seen[lane] != data[lane]:
                    wrong.append((index, f"lane {lane} {seen[lane]:#04x} instead of {data[lane]:#04x}"))
                    break
        return wrong

    def expect_model(self, read, what):
        self.check.expect(read.done, f"{what}: {read} not answered ({len(read.beats)} beats)")
        wrong = self.mismatches(read)
        self.check.expect(not wrong, f"{what}: {read} differs from the model: {wrong[:3]}")

    def expect_failed(self, read, what, resp=SLVERR):
        self.check.expect(read.done, f"{what}: {read} not answered ({len(read.beats)} beats)")
        self.check.equal(read.resps, [resp] * (read.length + 1), f"{what}: {read} responses")

    def data_of(self, read):
        out = bytearray()
        for index, entry in enumerate(read.beats):
            seen = entry["data"].to_bytes(8, "little")
            for lane in beat_lanes(read.address, read.size, index):
                out.append(seen[lane])
        return bytes(out)


# =============================================================================
# TLPs sent by the block
# =============================================================================
class TxBook:
    """Non-posted requests sent on each port, with their tags and first-beat cycles."""

    def __init__(self, env):
        self.requests = [[], []]
        self.all = [[], []]
        for link in env.links:
            link.tx_listeners.append(lambda record, port=link.port: self._on_tx(port, record))

    def _on_tx(self, port, record):
        self.all[port].append(record)
        if is_mrd(record.tlp) or is_cfg(record.tlp):
            self.requests[port].append(record)

    def tags(self, port, after=0):
        return [int(record.tlp.tag) for record in self.requests[port] if record.sop_cycle >= after]

    def for_address(self, port, address):
        return [record for record in self.requests[port] if int(record.tlp.address) == address]

    def tags_between(self, port, first, last):
        return [int(record.tlp.tag) for record in self.requests[port] if first <= record.sop_cycle <= last]


# =============================================================================
# Device side
# =============================================================================
def completer_id(link):
    return PcieId(link.endpoint.bus_num, 0, 0)


def build_completions(link, tlp, rcb=64, mps=128, rng=None, ends=None, attrs=None, completer=None, split_bias=0.0):
    """Completions of a memory read from the endpoint memory.

    Each completion ends on an RCB boundary no further than MPS from its start,
    at the largest one unless rng picks one at random or ends gives them.
    split_bias is the chance that rng leaves out the request end while an RCB
    boundary comes before it.
    """
    endpoint = link.endpoint
    region, offset = endpoint.match_bar(tlp.address)
    data = bytes(endpoint.regions[region][offset:offset + 4 * tlp.length])
    start = tlp.address + tlp.get_first_be_offset()
    end = start + tlp.get_be_byte_count()
    cid = completer if completer is not None else completer_id(link)
    cuts = list(ends) if ends is not None else None
    completions = []
    current = start
    while current < end:
        limit = (current & ~3) + mps
        edges = [edge for edge in range((current // rcb + 1) * rcb, min(end, limit) + 1, rcb) if edge < end]
        if end <= limit:
            edges.append(end)
        if cuts:
            stop = min(cuts.pop(0), end)
        elif rng is not None:
            inner = [edge for edge in edges if edge < end]
            stop = rng.choice(inner if inner and rng.random() < split_bias else edges)
        else:
            stop = edges[-1]
        dw_start = current & ~3
        dw_end = (stop + 3) & ~3
        cpl = Tlp.create_completion_data_for_tlp(tlp, cid)
        cpl.byte_count = end - current
        cpl.lower_address = current & 0x7F
        cpl.set_data(data[dw_start - tlp.address:dw_end - tlp.address])
        if attrs is not None:
            cpl.attr = TlpAttr(attrs[len(completions)])
        completions.append(cpl)
        current = stop
    return completions


class Completer:
    """Answers memory reads from the endpoint memory, or holds them for the test to answer."""

    def __init__(self, env, port, rcb=64, mps=128, random_split=False, split_bias=0.0):
        self.env = env
        self.split_bias = split_bias
        self.link = env.links[port]
        self.rcb = rcb
        self.mps = mps
        self.random_split = random_split
        self.hold = False
        self.held = []
        self.seen = []
        self.link.responder = self

    async def __call__(self, tlp):
        if not is_mrd(tlp) or not self.link.endpoint.match_bar(tlp.address):
            return False
        self.seen.append(tlp)
        if self.hold:
            self.held.append(tlp)
            return True
        for cpl in self.completions(tlp):
            self.link.send(cpl)
        return True

    def completions(self, tlp, **options):
        options.setdefault("rcb", self.rcb)
        options.setdefault("mps", self.mps)
        if self.random_split:
            options.setdefault("rng", self.env.rng)
            options.setdefault("split_bias", self.split_bias)
        return build_completions(self.link, tlp, **options)

    def answer(self, tlp, **options):
        return [self.link.send(cpl) for cpl in self.completions(tlp, **options)]

    def take(self, address=None):
        """Remove and return the oldest held read, or the one at a PCIe address."""
        for index, tlp in enumerate(self.held):
            if address is None or int(tlp.address) == address:
                return self.held.pop(index)
        return None


def install_hold(link):
    """Lets a queued TLP hold its last beat: item.hold_last(cycle) is true while it waits."""
    if getattr(link, "_trk_hold", False):
        return
    original = link._rx_next

    def rx_next(cycle, in_reset):
        item = link.rx_current
        if (not in_reset and link.up and item is not None and not link.rx_presented
                and link.rx_beats is not None and link.rx_index == len(link.rx_beats) - 1
                and link.rx_index > 0 and getattr(item, "hold_last", None) is not None
                and item.hold_last(cycle)):
            link._add_budget()
            link._drive_idle_rx()
            return 0
        return original(cycle, in_reset)

    link._rx_next = rx_next
    link._trk_hold = True


# =============================================================================
# Setup helpers
# =============================================================================
async def start(env, ctrl, cto=None, ports=(0, 1)):
    await env.start(ports=ports, ctrl=ctrl, cto=cto)
    for link in env.links:
        install_hold(link)


def fill(env, port, offset, size, window=0, base=0):
    """Fills device memory with bytes that differ from every other fill of the test."""
    data = bytes((base + env.rng.getrandbits(8)) & 0xFF for _ in range(size))
    env.fill_bar(port, env.pcie_address(port, window, offset), data)
    return data


async def read_errors(env, port):
    return (await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)) & ALL_ERRORS


async def clear_errors(env, port):
    await env.write_reg(cfg.port_base(port) + cfg.ERR_STATUS, ALL_ERRORS)
    await env.write_reg(cfg.port_base(port) + cfg.LOG_CTRL, 1)


async def expect_errors(env, port, expected, what):
    status = await read_errors(env, port)
    env.checker.equal(f"{status:#06x}", f"{expected:#06x}", f"{what}: port {port} ERR_STATUS")
    return status


async def port_state(env, port):
    return ((await env.read_reg(cfg.port_base(port) + cfg.STATUS)) >> 2) & 3


def device_write(env, port, address, size, function=0, data=None):
    rid = int(PcieId(env.endpoints[port].pcie_id.bus, 0, function))
    payload = data if data is not None else bytes(env.rng.getrandbits(8) for _ in range(size))
    return env.links[port].send(make_mwr(address, payload, rid)), payload


def config_completion(tlp, completer, status=CplStatus.SC, data=None):
    """A configuration completion with a chosen completer ID."""
    if data is not None:
        cpl = Tlp.create_completion_data_for_tlp(tlp, completer)
        cpl.set_data(data)
    else:
        cpl = Tlp.create_completion_for_tlp(tlp, completer, False, status)
    cpl.byte_count = 4
    cpl.lower_address = 0
    return cpl


class MemoryBresp:
    """Holds memory write responses until the test releases them."""

    def __init__(self, env):
        self.env = env
        self.records = []
        self.holding = False
        env.memory.write_listeners.append(self._on_write)

    def _on_write(self, record):
        self.records.append(record)
        if self.holding:
            record.due = 1 << 40

    def release(self, record, cycle):
        """The response becomes due at cycle, and is presented once older ones of its ID have left."""
        record.due = cycle


class PinWatch:
    """Per-cycle record of irq_err rises and link_disable edges."""

    def __init__(self, env):
        self.env = env
        self.irq_rise = []
        self.link_disable = [[], []]
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        irq = 0
        disable = [None, None]
        while True:
            await RisingEdge(dut.clk)
            cycle = now()
            level = int(dut.irq_err.value)
            if level and not irq:
                self.irq_rise.append(cycle)
            irq = level
            for port in range(2):
                value = int(getattr(dut, f"pcie{port}_link_disable").value)
                if value != disable[port]:
                    self.link_disable[port].append((cycle, value))
                    disable[port] = value

    def irq_after(self, cycle):
        return next((rise for rise in self.irq_rise if rise >= cycle), None)

    def disable_falls(self, port, after):
        return [cycle for cycle, value in self.link_disable[port] if value == 0 and cycle >= after]


async def wait_tasks(env, tasks, timeout, what):
    """Waits for host tasks with a cycle limit, so that a lost answer fails instead of hanging."""
    start_cycle = now()
    while not all(task.done() for task in tasks):
        if now() - start_cycle > timeout:
            pending = sum(1 for task in tasks if not task.done())
            env.checker.expect(False, f"{what}: {pending} of {len(tasks)} host requests unanswered after "
                                      f"{timeout} cycles")
            for task in tasks:
                if not task.done():
                    task.cancel()
            return False
        await RisingEdge(env.dut.clk)
    return True


async def read_stream(env, port, count, size=32, in_flight=4, base=0x80000, low=0x40, stop=None, arid_base=32,
                      timeout=6000, what="reads"):
    """Reads of one shape, a few at a time, each at its own 512-byte slot; returns their host addresses."""
    tasks = []
    addresses = []
    for index in range(count):
        if stop is not None and stop():
            break
        start_cycle = now()
        while sum(1 for task in tasks if not task.done()) >= in_flight:
            if now() - start_cycle > timeout:
                env.checker.expect(False, f"{what}: reads stopped returning")
                return addresses
            await RisingEdge(env.dut.clk)
        offset = base + 0x200 * index + low
        fill(env, port, offset, size)
        address = env.host_address(port, 0, offset)
        addresses.append(address)
        tasks.append(env.host.start_read(address, size, arid=arid_base + index % 8))
    await wait_tasks(env, tasks, timeout, what)
    return addresses


# =============================================================================
# Timed-out tag values
# =============================================================================
TAG_VALUES = frozenset(range(32))
STATE_NORMAL, STATE_CONTAINED = 1, 2


async def logged_error(env, port):
    """Log valid bit, logged error bit and the four logged header DWs."""
    base = cfg.port_base(port)
    log_ctrl = await env.read_reg(base + cfg.LOG_CTRL)
    header = [await env.read_reg(base + cfg.LOG_HDR0 + 4 * index) for index in range(4)]
    return log_ctrl & 1, (log_ctrl >> 4) & 0xF, header


def header_words(item):
    """The four DWs the error log holds for an RX item, DW3 zero for a 3DW header."""
    words = [int.from_bytes(item.header[4 * index:4 * index + 4], "big") for index in range(len(item.header) // 4)]
    return (words + [0, 0, 0, 0])[:4]


async def expect_dropped(env, port, item, what, others=0):
    """ERR_STATUS holds the unexpected completion bit (and others), and the log holds item's header."""
    check = env.checker
    await expect_errors(env, port, bits(cfg.ERR_UNEXP_CPL) | others, what)
    valid, code, header = await logged_error(env, port)
    check.equal((valid, code), (1, cfg.ERR_UNEXP_CPL), f"{what}: log valid and logged error bit")
    check.equal([f"{word:08x}" for word in header], [f"{word:08x}" for word in header_words(item)],
                f"{what}: logged header")


async def wait_state(env, port, state, timeout, what):
    start_cycle = now()
    while await port_state(env, port) != state:
        if now() - start_cycle > timeout:
            env.checker.expect(False, f"{what}: port {port} not in state {state} after {timeout} cycles")
            return False
        await settle(env, 4)
    return True


async def relink(env, port, down=40, release=False, timeout=8000, what="relink"):
    """Takes the link of a port down, releases the port if it is contained, and waits for NORMAL.

    With down at 0 the link is expected to go down on its own, because
    link_disable is already high.
    """
    link = env.links[port]
    epoch = link.epoch
    if down:
        link.forced_down = down
    if release:
        await wait_state(env, port, STATE_CONTAINED, timeout, f"{what}: containment before the release")
        await env.write_reg(cfg.port_base(port) + cfg.LINK_CTRL, 1)
    if await wait_for(env, lambda: link.epoch > epoch, timeout, f"{what}: dl_up rising again"):
        await env.wait_normal(ports=(port,), timeout=timeout)


async def paced_reads(env, port, until, base, batch=8, gap=600, size=16, low=0x40, arid_base=32, what="reads"):
    """Batches of reads of one shape, answered by the completer, until a cycle; returns the next free offset."""
    while now() < until:
        await read_stream(env, port, batch, size=size, in_flight=batch, base=base, low=low, arid_base=arid_base,
                          what=what)
        base += 0x200 * batch
        await settle(env, int(min(gap, max(until - now(), 0))))
    return base


class HeldBatch:
    """Reads of one shape whose MRds the completer holds until the test answers them."""

    def __init__(self, env, completer, port, count, base, size=16, low=0x40, arid_base=32):
        self.env = env
        self.completer = completer
        self.port = port
        self.count = count
        self.offsets = [base + 0x200 * index + low for index in range(count)]
        self.size = size
        self.arid_base = arid_base
        self.tasks = []
        self.mrds = []
        self.issued = None

    @property
    def next_base(self):
        return self.offsets[-1] - self.offsets[-1] % 0x200 + 0x200

    async def issue(self, tx):
        env = self.env
        self.completer.hold = True
        self.completer.held.clear()
        self.issued = now()
        for index, offset in enumerate(self.offsets):
            fill(env, self.port, offset, self.size)
            self.tasks.append(env.host.start_read(env.host_address(self.port, 0, offset), self.size,
                                                  arid=self.arid_base + index % 16))
        await wait_for(env, lambda: len(self.completer.held) >= self.count, 2000, f"{self.count} MRds held")
        self.mrds = list(self.completer.held)
        self.completer.held.clear()
        self.completer.hold = False
        return tx.tags_between(self.port, self.issued, now())

    def completions(self):
        return [self.completer.completions(mrd) for mrd in self.mrds]

    async def answer(self, extra=(), before_tag=None, timeout=3000, what="held reads"):
        """Sends the batch's completions in random order with the extra ones among them; returns the extra items."""
        items = await send_mixed(self.env, self.completer.link, self.completions(), extra, what, before_tag)
        await wait_tasks(self.env, self.tasks, timeout, what)
        return items


async def send_mixed(env, link, groups, extra, what, before_tag=None):
    """Interleaves groups of completions, each kept in its own order, with the extra ones among them, and returns
    the extra RX items once RX has taken every one.

    The extra ones go just ahead of the first completion on before_tag if
    there is one, so that a request holding that tag would take them.
    """
    pending = [list(group) for group in groups if group]
    ordered = []
    while pending:
        group = env.rng.choice(pending)
        ordered.append(group.pop(0))
        if not group:
            pending.remove(group)
    on_tag = [index for index, cpl in enumerate(ordered) if before_tag is not None and int(cpl.tag) == before_tag]
    position = on_tag[0] if on_tag else env.rng.randrange(1, len(ordered) + 1) if ordered else 0
    ordered[position:position] = list(extra)
    items = [link.send(cpl) for cpl in ordered]
    await wait_for(env, lambda: all(item.eop_cycle is not None for item in items), 1000, f"{what}: RX taken")
    return [item for item in items if any(item.tlp is cpl for cpl in extra)]
