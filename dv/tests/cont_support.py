# =============================================================================
# cont_support.py
# Host request tracking, held completions and containment checks
# =============================================================================

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from model.rc_model import ROUTE_CONTAINED, ROUTE_PORT, beat_lanes
from tb.common import now
from tb.env import BAR_SIZE, SYSTEM_MEMORY
from tb.tlp import CplStatus, PcieId, Tlp, is_mrd, make_mwr

from .err_support import OKAY, SLVERR, wait_for

DETECT_TO_ANSWER = 128


# =============================================================================
# Scoreboard detachment
# =============================================================================
def detach_scoreboard(env):
    """Remove the shared scoreboard's listeners, for tests whose ports are contained."""
    monitor = env.host.monitor
    board = env.scoreboard
    for listeners in (monitor.aw_listeners, monitor.w_listeners, monitor.b_listeners, monitor.ar_listeners,
                      monitor.r_listeners):
        for method in list(listeners):
            if getattr(method, "__self__", None) is board:
                listeners.remove(method)
    for link in env.links:
        link.tx_listeners.clear()
        link.rx_listeners.clear()
    for listeners in (env.memory.write_listeners, env.memory.b_listeners, env.memory.read_listeners,
                      env.irq.present_listeners):
        for method in list(listeners):
            if getattr(method, "__self__", None) is board:
                listeners.remove(method)


# =============================================================================
# Host requests
# =============================================================================
class HostRequest:
    def __init__(self, kind, entry, model):
        self.kind = kind
        self.id = entry["id"]
        self.address = entry["addr"]
        self.length = entry["len"]
        self.size = entry["size"]
        self.issue = entry["cycle"]
        self.model = model
        self.route = model.route
        self.port = model.port
        self.beats = []
        self.b = None
        self.wlast = None
        self.done = None

    @property
    def answered(self):
        return self.done is not None

    def __repr__(self):
        return (f"{self.kind}(id={self.id}, addr={self.address:#x}, len={self.length}, route={self.route}, "
                f"port={self.port}, issued@{self.issue}, done@{self.done})")


class HostTracker:
    """Pairs every host request with its answers, in ID order, on the host monitor."""

    def __init__(self, env):
        self.env = env
        self.check = env.checker
        self.requests = []
        self.reads = {}
        self.writes = {}
        self.aw_pending = deque()
        self.w_bursts = deque()
        self.w_current = []
        monitor = env.host.monitor
        monitor.ar_listeners.append(self._on_ar)
        monitor.aw_listeners.append(self._on_aw)
        monitor.w_listeners.append(self._on_w)
        monitor.r_listeners.append(self._on_r)
        monitor.b_listeners.append(self._on_b)

    def reset(self):
        """Forget everything in flight, as the host port does at a reset."""
        for request in self.requests:
            if not request.answered:
                request.done = "reset"
        self.reads = {}
        self.writes = {}
        self.aw_pending.clear()
        self.w_bursts.clear()
        self.w_current = []

    def _on_ar(self, entry):
        model = self.env.model.host_read(entry["id"], entry["addr"], entry["len"], entry["size"], entry["burst"])
        request = HostRequest("read", entry, model)
        self.requests.append(request)
        self.reads.setdefault(entry["id"], deque()).append(request)

    def _on_aw(self, entry):
        self.aw_pending.append(entry)
        self._pair()

    def _on_w(self, entry):
        self.w_current.append(entry)
        if entry["last"]:
            self.w_bursts.append(self.w_current)
            self.w_current = []
            self._pair()

    def _pair(self):
        while self.aw_pending and self.w_bursts:
            aw = self.aw_pending.popleft()
            beats = self.w_bursts.popleft()
            model = self.env.model.host_write(aw["id"], aw["addr"], aw["len"], aw["size"], aw["burst"],
                                              [(beat["data"], beat["strb"]) for beat in beats])
            request = HostRequest("write", aw, model)
            request.wlast = beats[-1]["cycle"]
            self.requests.append(request)
            self.writes.setdefault(aw["id"], deque()).append(request)

    def _on_r(self, entry):
        queue = self.reads.get(entry["id"])
        if not self.check.expect(bool(queue), f"host R for ID {entry['id']} with no read outstanding"):
            return
        request = queue[0]
        index = len(request.beats)
        request.beats.append(entry)
        self.check.equal(entry["last"], int(index == request.length), f"{request} beat {index} RLAST")
        if index >= request.length:
            queue.popleft()
            request.done = entry["present"]

    def _on_b(self, entry):
        queue = self.writes.get(entry["id"])
        if not queue:
            # B may precede the W pairing only if the AW is pending, which is a protocol error
            self.check.expect(False, f"host B for ID {entry['id']} with no write whose data is in")
            return
        request = queue.popleft()
        request.b = entry
        request.done = entry["cycle"]

    def read_of(self, entry):
        """The read that an R beat answers, found among the reads already answered or in flight."""
        for request in self.requests:
            if request.kind == "read" and entry in request.beats:
                return request
        return None

    def to_port(self, port):
        return [request for request in self.requests if request.port == port]

    def pending(self):
        return [request for request in self.requests if not request.answered]


def contained_beat(request, entry, resp_ones):
    """True when an R beat carries the contained response of its port."""
    if not resp_ones:
        return entry["resp"] == SLVERR
    if entry["resp"] != OKAY:
        return False
    index = request.beats.index(entry)
    data = entry["data"].to_bytes(8, "little")
    return all(data[lane] == 0xFF for lane in beat_lanes(request.address, request.size, index))


def beat_matches_model(env, request, index):
    """True when a beat equals the reference model's expected response and data."""
    beats = env.model.expected_beats(request.model)
    lanes, data, resp = beats[index]
    entry = request.beats[index]
    if entry["resp"] != resp:
        return False
    if data is None:
        return True
    seen = entry["data"].to_bytes(8, "little")
    return all(seen[lane] == data[lane] for lane in lanes)


# =============================================================================
# Device side
# =============================================================================
def split_completions(link, tlp, rcb=64, mps=128):
    """Completions of a memory read from the endpoint memory, each ending at the largest RCB boundary."""
    endpoint = link.endpoint
    region, offset = endpoint.match_bar(tlp.address)
    data = bytes(endpoint.regions[region][offset:offset + 4 * tlp.length])
    completer_id = PcieId(endpoint.bus_num, 0, 0)
    start = tlp.address + tlp.get_first_be_offset()
    end = start + tlp.get_be_byte_count()
    completions = []
    current = start
    while current < end:
        limit = min(end, (current & ~3) + mps)
        stop = end if end <= limit else (limit // rcb) * rcb
        dw_start = current & ~3
        dw_end = (stop + 3) & ~3
        cpl = Tlp.create_completion_data_for_tlp(tlp, completer_id)
        cpl.byte_count = end - current
        cpl.lower_address = current & 0x7F
        cpl.set_data(data[dw_start - tlp.address:dw_end - tlp.address])
        completions.append(cpl)
        current = stop
    return completions


class HeldCompleter:
    """Captures memory and configuration reads so that the test sends their completions."""

    def __init__(self, link, rcb=64, mps=128):
        self.link = link
        self.rcb = rcb
        self.mps = mps
        self.hold = True
        self.held = []

    async def __call__(self, tlp):
        if not is_mrd(tlp):
            return False
        if self.hold:
            self.held.append(tlp)
            return True
        for cpl in split_completions(self.link, tlp, self.rcb, self.mps):
            self.link.send(cpl)
        return True

    def completions(self, tlp):
        return split_completions(self.link, tlp, self.rcb, self.mps)

    def answer(self, tlp, count=None, poison_index=None):
        cpls = self.completions(tlp)
        items = []
        for index, cpl in enumerate(cpls[:count]):
            if index == poison_index:
                cpl.ep = True
            items.append(self.link.send(cpl))
        return items

    def error_completion(self, tlp, status):
        cpl = Tlp.create_completion_for_tlp(tlp, PcieId(self.link.endpoint.bus_num, 0, 0), False,
                                            CplStatus(status))
        cpl.byte_count = tlp.get_be_byte_count()
        cpl.lower_address = 0
        return self.link.send(cpl)


def hold_link_up(link, cycles):
    """Keep dl_up high for a number of cycles after link_disable rises or reset is asserted."""
    original = link._link_step
    state = {"held": 0}

    def step(cycle, in_reset):
        disable = int(link.link_disable.value)
        if link.up and (disable or in_reset) and link.forced_down == 0:
            if state["held"] < cycles:
                state["held"] += 1
                return
        elif not (disable or in_reset):
            state["held"] = 0
        original(cycle, in_reset)

    link._link_step = step
    return state


# =============================================================================
# Background traffic on the port that must keep running
# =============================================================================
class Streamer:
    """Device writes and host reads on one port, checked against memory and the model."""

    def __init__(self, env, tracker, port, base=SYSTEM_MEMORY + 0x80000, write_bytes=128, read_bytes=64):
        self.env = env
        self.tracker = tracker
        self.port = port
        self.base = base
        self.write_bytes = write_bytes
        self.read_bytes = read_bytes
        self.running = False
        self.writes = []
        self.read_tasks = []
        self.offset = 0
        self.fill = None

    def prepare(self, bar_offset=0x40000, size=0x4000):
        data = bytes(self.env.rng.getrandbits(8) for _ in range(size))
        self.env.fill_bar(self.port, self.env.pcie_address(self.port, 0, bar_offset), data)
        self.fill = (bar_offset, size)

    def start(self, writes=True, reads=True):
        self.running = True
        if writes:
            cocotb.start_soon(self._writes())
        if reads:
            cocotb.start_soon(self._reads())

    def stop(self):
        self.running = False

    async def _writes(self):
        env = self.env
        link = env.links[self.port]
        while self.running:
            if len(link.rx_queue) < 4:
                address = self.base + self.offset
                self.offset = (self.offset + self.write_bytes) % 0x40000
                data = bytes(env.rng.getrandbits(8) for _ in range(self.write_bytes))
                link.send(make_mwr(address, data, env.device_id(self.port)))
                self.writes.append((address, data))
            await RisingEdge(env.dut.clk)

    async def _reads(self):
        env = self.env
        bar_offset, size = self.fill
        while self.running:
            active = [task for task in self.read_tasks if not task.done()]
            if len(active) < 4:
                offset = bar_offset + env.rng.randrange(0, size - self.read_bytes, 8)
                self.read_tasks.append(env.host.start_read(env.host_address(self.port, 0, offset), self.read_bytes,
                                                           arid=40 + self.port * 8 + env.rng.randrange(8)))
            await RisingEdge(env.dut.clk)

    def check_memory(self):
        check = self.env.checker
        latest = {}
        for address, data in self.writes:
            for index in range(0, len(data), 32):
                latest[address + index] = data[index:index + 32]
        bad = 0
        for address, data in latest.items():
            if self.env.memory.memory.read(address, len(data)) != data:
                bad += 1
        check.equal(bad, 0, f"port {self.port} streamed device writes wrong in memory")
        check.expect(len(self.writes) > 0, f"port {self.port} streamed no device writes")


# =============================================================================
# Containment checks
# =============================================================================
def check_containment(env, tracker, pins, port, detect, resp_ones, what, bound=DETECT_TO_ANSWER,
                      check_bound=True, gate=True):
    """The d+2 gate on every output, and every outstanding request to port answered once in time."""
    check = env.checker

    def r_violation(entry):
        request = tracker.read_of(entry)
        if request is None or request.port != port or request.route not in (ROUTE_PORT, ROUTE_CONTAINED):
            return False
        return not contained_beat(request, entry, resp_ones)

    if gate:
        violations = pins.gate_violations(port, detect + 2, r_violation)
        check.expect(not violations, f"{what}: port {port} transfers first presented from d+2 = {detect + 2}: "
                                     f"{violations[:4]}")

    outstanding = [request for request in tracker.to_port(port)
                   if request.issue <= detect and (request.done is None or request.done == "reset"
                                                   or request.done > detect)]
    for request in outstanding:
        if not check.expect(request.answered and request.done != "reset", f"{what}: {request} never answered"):
            continue
        if check_bound:
            check.expect(request.done <= detect + bound,
                         f"{what}: {request} answered {request.done - detect} cycles after detection, "
                         f"bound {bound}")
        if request.kind == "write" and request.wlast is not None and request.wlast > detect:
            expected = OKAY if resp_ones else SLVERR
            check.equal(request.b["resp"], expected, f"{what}: {request} BRESP after containment")
    later = [request for request in tracker.to_port(port) if request.issue > detect]
    for request in later:
        if not check.expect(request.answered, f"{what}: {request} issued after containment never answered"):
            continue
        if request.kind == "read":
            for entry in request.beats:
                check.expect(contained_beat(request, entry, resp_ones),
                             f"{what}: {request} beat not the contained response: resp {entry['resp']}")
        else:
            check.equal(request.b["resp"], OKAY if resp_ones else SLVERR, f"{what}: {request} BRESP")
    return outstanding


def check_healthy(env, tracker, port, what):
    """Every request to a healthy port answered with the model's data."""
    check = env.checker
    for request in tracker.to_port(port):
        if request.route != ROUTE_PORT or request.done == "reset":
            continue
        if not check.expect(request.answered, f"{what}: {request} never answered"):
            continue
        if request.kind == "read":
            wrong = [index for index in range(len(request.beats)) if not beat_matches_model(env, request, index)]
            check.expect(not wrong, f"{what}: {request} beats {wrong[:4]} differ from the model")
        else:
            check.equal(request.b["resp"], OKAY, f"{what}: {request} BRESP")


def estimate_detection(pins, after):
    """Detection cycle d from the first irq_err rise: the status bit is a register, so d <= rise - 1."""
    rise = pins.irq_after(after)
    return None if rise is None else rise - 1


async def join(env, tasks, timeout, what):
    """Wait for host tasks with a cycle bound, so that a hung design fails instead of stalling the run."""
    return await wait_for(env, lambda: all(task.done() for task in tasks), timeout, what)


def release_backpressure(env):
    """Clear host backpressure; a cleared pause generator leaves its last value, so unpause explicitly."""
    env.host.backpressure()
    for channel in (env.host.axi.write_if.b_channel, env.host.axi.read_if.r_channel):
        channel.pause = False


async def settle(env, cycles):
    for _ in range(cycles):
        await RisingEdge(env.dut.clk)


def fill_region(env, port, window, offset, size):
    data = bytes((env.rng.getrandbits(8) & 0x7F) for _ in range(size))
    env.fill_bar(port, env.pcie_address(port, window, offset), data)
    return data


def bar_offset(env, size=0x1000):
    return env.rng.randrange(0, BAR_SIZE - 2 * size, 0x1000)


def since(cycle):
    return now() - cycle
