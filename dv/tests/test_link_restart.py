# =============================================================================
# test_link_restart.py
# Port restart after a link down: credits, short drops and drain errors
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from model import config as cfg
from tb.common import now
from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import is_cpl, make_mrd, make_mwr

from .cont_support import HeldCompleter, HostTracker, beat_matches_model, check_healthy, fill_region, join
from .cr_support import PortTraffic, check_device_reads, check_device_writes
from .dma_answers_support import SlowBresp, write_records
from .err_support import STATE_DRAINING, PinMonitor, run_seed
from .test_review_cases import retrain_while_disabled
from .trk_support import (
    OKAY, SLVERR, STATE_CONTAINED, STATE_NORMAL, ctrl_value, detach_scoreboard, device_write, port_state, relink, settle, start,
    wait_for,
)

SEEDS = {
    "credit_counts_at_port_up": [1, 2],
    "one_cycle_link_down": [1, 2],
    "drain_error_after_retrain": [1, 2],
}

# Advertised credits (Interface Specification, section 3.2)
ADVERTISED = {"ph": 16, "pd": 128, "nph": 32, "npd": 8}
MODULUS = {"ph": 1 << 8, "pd": 1 << 12, "nph": 1 << 8, "npd": 1 << 12}

WRITES = 20
WRITE_BYTES = 64
READS = 4
QUIET_CYCLES = 100
READ_AREA = 0x40000
READ_SIZE = 0x2000
STREAM_CYCLES = 600
STATUS_CONTAINED = 1 << 1
STATUS_RELEASE_PENDING = 1 << 5
DRAIN_AREA = SYSTEM_MEMORY + 0x1E0000


# =============================================================================
# Credit counters from the first cycle the port is up
# =============================================================================
class CreditWatch:
    """RX handshake and allocated credit counters of one port, sampled at every clock edge."""

    def __init__(self, env, port):
        dut = env.dut
        self.clk = dut.clk
        self.ready = getattr(dut, f"pcie{port}_rx_ready")
        self.valid = getattr(dut, f"pcie{port}_rx_valid")
        self.alloc = {name: getattr(dut, f"pcie{port}_fc_{name}_alloc") for name in ADVERTISED}
        self.samples = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            counts = {name: int(signal.value) for name, signal in self.alloc.items()}
            self.samples.append((now(), int(self.ready.value), int(self.valid.value), counts))

    def first_rise(self, after):
        """Index of the first sample after cycle after at which RX ready is high following a low."""
        low = False
        for index, (cycle, ready, _, _) in enumerate(self.samples):
            if cycle <= after:
                continue
            if not ready:
                low = True
            elif low:
                return index
        return None


def allocated(env, port):
    return {name: int(getattr(env.dut, f"pcie{port}_fc_{name}_alloc").value) for name in ADVERTISED}


async def device_traffic(env, port, base, tag_base):
    """Device writes and reads whose credits all return; answers the memory the writes should leave."""
    link = env.links[port]
    writes = [device_write(env, port, base + WRITE_BYTES * index, WRITE_BYTES) for index in range(WRITES)]
    mark = len(link.tx_log)
    for index in range(READS):
        link.send(make_mrd(base + 0x8000 + 0x100 * index, 64, env.device_id(port), tag_base + index))
    await wait_for(env, lambda: all(env.memory.memory.read(base + WRITE_BYTES * index, WRITE_BYTES) == data
                                    for index, (_, data) in enumerate(writes)), 4000, "device writes in memory")
    await wait_for(env, lambda: sum(1 for record in link.tx_log[mark:] if is_cpl(record.tlp)) >= READS, 4000,
                   "completions of the device reads")
    await settle(env, 40)
    return writes


def advanced(writes, reads):
    counts = {"ph": ADVERTISED["ph"] + writes, "pd": ADVERTISED["pd"] + writes * WRITE_BYTES // 16,
              "nph": ADVERTISED["nph"] + reads, "npd": ADVERTISED["npd"]}
    return {name: value % MODULUS[name] for name, value in counts.items()}


@cocotb.test()
async def credit_counts_at_port_up(dut):
    """fc_*_alloc read the advertised values from the cycle RX ready rises after a surprise link down."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    port = 0
    trigger = cfg.TRIG_ANY_UNCOR if run_seed() % 2 else cfg.TRIG_OFF
    await start(env, ctrl_value(trigger=trigger))
    watch = CreditWatch(env, port)

    # Counters moved away from their initial values
    await device_traffic(env, port, SYSTEM_MEMORY + 0x10000, 0)
    check.equal(allocated(env, port), advanced(WRITES, READS), "credit counts before the link down")

    # Surprise link down, released if contained
    fall = now()
    env.log.info("surprise link down under trigger %d, released %s", trigger, trigger != cfg.TRIG_OFF)
    await relink(env, port, down=40, release=trigger != cfg.TRIG_OFF, what="surprise link down")
    await settle(env, QUIET_CYCLES)

    # The rise of RX ready and the quiet cycles after it
    rise = watch.first_rise(fall)
    if check.expect(rise is not None, "RX ready rises after the link down"):
        cycle, _, _, counts = watch.samples[rise]
        check.equal(counts, ADVERTISED, f"credit counts at the edge where RX ready is first high (cycle {int(cycle)})")
        quiet = []
        for cycle, ready, valid, counts in watch.samples[rise + 1:]:
            if ready and valid:
                break
            quiet.append(cycle)
            if counts != ADVERTISED:
                check.equal(counts, ADVERTISED, f"credit counts at cycle {int(cycle)}, no TLP received since the rise")
                break
        check.expect(len(quiet) >= QUIET_CYCLES, f"{len(quiet)} quiet cycles sampled after the rise")
    check.equal(await port_state(env, port), STATE_NORMAL, "port state after the link returned")
    errors = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
    check.equal(errors, 1 << cfg.ERR_LINK_DOWN, "ERR_STATUS after the surprise link down")

    # Counters advance from the advertised values again
    await device_traffic(env, port, SYSTEM_MEMORY + 0x20000, READS)
    check.equal(allocated(env, port), advanced(WRITES, READS), "credit counts after traffic on the new link")
    check.final(minimum_checks=10)


# =============================================================================
# Link drops of one cycle, two cycles and a long time
# =============================================================================
class LinkDrop:
    """Drops dl_up of a link model for a chosen number of cycles, then raises it whatever link_disable is.

    dl_up then stays high until link_disable has risen and fallen, as a data
    link layer that retrains at once would. The model's own link state stays
    down until then, so no beat of the old link is taken on TX and no TLP is
    presented on RX before the port may come up.
    """

    def __init__(self, link, limit=6000):
        self.link = link
        self.limit = limit
        self.original = link._link_step
        link._link_step = self._step
        self.active = False
        self.low_left = 0
        self.disable_seen = False
        self.fall = None
        self.rise = None
        self.restart = None

    def drop(self, cycles):
        self.active = True
        self.low_left = cycles
        self.disable_seen = False
        self.fall = None
        self.rise = None
        self.restart = None

    def _step(self, cycle, in_reset):
        link = self.link
        if not self.active or in_reset:
            self.original(cycle, in_reset)
            return
        disable = int(link.link_disable.value)

        # Low phase
        if self.fall is None:
            link.forced_down = 1
            self.original(cycle, in_reset)
            self.fall = cycle
            self.low_left -= 1
            return
        self.disable_seen |= bool(disable)
        if self.low_left > 0:
            self.low_left -= 1
            return

        # High again, the model's link state follows once link_disable has fallen
        if self.rise is None:
            link.dl_up.value = 1
            self.rise = cycle
        if (self.disable_seen and not disable) or cycle - self.rise > self.limit:
            link.up = True
            link.train_count = 0
            link.epoch += 1
            link._link_reset()
            link.up_cycles.append(cycle)
            self.restart = cycle
            self.active = False


def first_edge_after(edges, level, after):
    return next((cycle for cycle, value in edges if cycle > after and value == level), None)


def check_round_requests(env, tracker, port, begin, end, back, what):
    """Requests to the dropped port: answered, and from the port's return with the model's data."""
    check = env.checker
    counts = {"before": 0, "contained": 0, "after": 0}
    for request in tracker.to_port(port):
        if not begin <= request.issue < end:
            continue
        if not check.expect(request.answered, f"{what}: {request} never answered"):
            continue
        after = back is not None and request.issue >= back
        if request.kind == "read":
            # Beats presented before the link down keep their data, and the rest carry SLVERR
            served = 0
            while served < len(request.beats) and beat_matches_model(env, request, served):
                served += 1
            contained = served < len(request.beats)
            responses = [entry["resp"] for entry in request.beats]
            if after:
                check.equal(served, len(request.beats),
                            f"{what}: {request} issued after the port returned, beats matching the model {responses}")
            else:
                check.equal(responses[served:], [SLVERR] * (len(responses) - served),
                            f"{what}: {request} beats after the {served} matching the model")
        else:
            resp = request.b["resp"]
            contained = resp == SLVERR
            if after:
                check.equal(resp, OKAY, f"{what}: {request} BRESP after the port returned")
            else:
                check.expect(resp in (OKAY, SLVERR), f"{what}: {request} BRESP {resp}")
        counts["after" if after else "before"] += 1
        counts["contained"] += int(contained and not after)
    return counts


@cocotb.test()
async def one_cycle_link_down(dut):
    """dl_up low for one cycle, two cycles and a long time: the port drains and returns without a release."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    port = run_seed() % 2
    other = 1 - port
    link = env.links[port]
    pins = PinMonitor(env)
    tracker = HostTracker(env)
    for each in env.links:
        completer = HeldCompleter(each)
        completer.hold = False
        each.responder = completer
    drop = LinkDrop(link)
    ready = getattr(dut, f"pcie{port}_rx_ready")
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF))
    for number in range(2):
        fill_region(env, number, 0, READ_AREA, READ_SIZE)

    for low in (1, 2, 300):
        what = f"dl_up low for {low} cycles"
        begin = now()
        traffic = [PortTraffic(env, number, (READ_AREA, READ_SIZE)) for number in range(2)]
        for stream in traffic:
            stream.start()
        await settle(env, STREAM_CYCLES)

        # The drop, with host traffic to the port paused until it returns
        mark = now()
        drop.drop(low)
        traffic[port].host_enabled = False
        if not await wait_for(env, lambda: not drop.active, low + 8000, f"{what}: link_disable rises and falls"):
            break
        if not await wait_for(env, lambda: int(ready.value), 200, f"{what}: RX ready rises"):
            break
        back = now()
        await env.wait_normal(ports=(port,), timeout=400)
        traffic[port].host_enabled = True
        await settle(env, STREAM_CYCLES)
        for stream in traffic:
            stream.stop()
        await join(env, [task for stream in traffic for _, task in stream.host_tasks], 6000,
                   f"{what}: host requests answered")
        await settle(env, 400)
        end = now()

        # dl_up and link_disable
        falls = [cycle for cycle, value in pins.dl_up[port] if cycle > mark and value == 0]
        rises = [cycle for cycle, value in pins.dl_up[port] if cycle > mark and value == 1]
        check.expect(len(falls) == 1 and len(rises) == 1 and rises[0] - falls[0] == low,
                     f"{what}: dl_up falls at {falls} and rises at {rises}")
        disable_rise = first_edge_after(pins.link_disable[port], 1, mark)
        disable_fall = first_edge_after(pins.link_disable[port], 0, disable_rise or mark)
        check.expect(disable_rise is not None and disable_fall is not None,
                     f"{what}: link_disable rises at {disable_rise} and falls at {disable_fall}")
        late = [cycle for cycle, value in pins.link_disable[port] if value == 1 and disable_fall is not None
                and cycle > disable_fall]
        check.equal(late, [], f"{what}: link_disable rising again after the port returned")
        env.log.info("%s: dl_up %s to %s, link_disable %s to %s, RX ready %d", what, falls, rises, disable_rise,
                     disable_fall, back)

        # Port state, no release written
        status = await env.read_reg(cfg.port_base(port) + cfg.STATUS)
        check.equal(((status >> 2) & 3, status & (STATUS_CONTAINED | STATUS_RELEASE_PENDING)), (STATE_NORMAL, 0),
                    f"{what}: port state and contained and release pending bits")
        errors = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
        check.equal(errors, 1 << cfg.ERR_LINK_DOWN, f"{what}: port {port} ERR_STATUS")
        check.equal(await env.read_reg(cfg.port_base(other) + cfg.ERR_STATUS), 0, f"{what}: port {other} ERR_STATUS")

        # Traffic across the drop and after the return
        counts = check_round_requests(env, tracker, port, begin, end, back, what)
        check.expect(counts["after"] > 0, f"{what}: no host request to port {port} after it returned")
        written = check_device_writes(env, traffic[port].device_writes, f"{what}: port {port}", after=back)
        read = check_device_reads(env, link, traffic[port].device_reads, f"{what}: port {port}", after=back)
        check.expect(written > 0 and read > 0,
                     f"{what}: {written} device writes and {read} device reads after the port returned")
        check_device_writes(env, traffic[other].device_writes, f"{what}: port {other}")
        check_device_reads(env, env.links[other], traffic[other].device_reads, f"{what}: port {other}")
        env.log.info("%s: host requests %s", what, counts)
        await env.write_reg(cfg.port_base(port) + cfg.ERR_STATUS, 1 << cfg.ERR_LINK_DOWN)

    check_healthy(env, tracker, other, f"port {other}")
    check.final(minimum_checks=50)


# =============================================================================
# Memory write error during a drain, after the link retrained
# =============================================================================
def pin(env, port, name):
    return int(getattr(env.dut, f"pcie{port}_{name}").value)


@cocotb.test()
async def drain_error_after_retrain(dut):
    """A BRESP error contains a draining port whose link retrained under link_disable; one release restores it."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    port = env.rng.randrange(2)
    link = env.links[port]
    rid = env.device_id(port)
    retrain = retrain_while_disabled(link)
    await env.start(ctrl=ctrl_value(cfg.TRIG_OFF))
    slow = SlowBresp(env, port, (600, 700))
    late = [DRAIN_AREA + 0x100 * index for index in range(3)]
    for address in late:
        slow.add(address)
        link.send(make_mwr(address, bytes(WRITE_BYTES), rid))
    await wait_for(env, lambda: len(write_records(env, port, late)) == len(late), 2000, "writes on the memory port")

    # Surprise link down, and the link trains up again under link_disable
    retrain["on"] = True
    link.forced_down = 40
    await wait_for(env, lambda: not pin(env, port, "dl_up"), 200, "dl_up falls")
    await wait_for(env, lambda: pin(env, port, "dl_up"), 500, "dl_up rises again")
    check.equal(await port_state(env, port), STATE_DRAINING, "state with the BRESPs still owed")
    check.expect(not slow.answered(late), "BRESPs still owed after the retrain")

    # The trigger is raised, and the drain's SLVERRs contain the port
    await env.write_reg(cfg.port_base(port) + cfg.CTRL, ctrl_value(cfg.TRIG_ANY_UNCOR))
    await wait_for(env, lambda: slow.answered(late), 2000, "late BRESPs")
    await settle(env, 300)
    status = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
    check.equal(status, (1 << cfg.ERR_LINK_DOWN) | (1 << cfg.ERR_MEM_WRITE), "ERR_STATUS after the drain")
    check.equal(await port_state(env, port), STATE_CONTAINED, "state after the SLVERRs")
    check.equal(pin(env, port, "link_disable"), 1, "link_disable held without release")
    check.equal(pin(env, port, "dl_up"), 1, "dl_up stays up under link_disable")

    # dl_up was low after link_disable rose and the drain is over, so the release alone ends the hold-down
    await env.write_reg(cfg.port_base(port) + cfg.LINK_CTRL, 1)
    await wait_for(env, lambda: not pin(env, port, "link_disable"), 200, "link_disable falls after the release")
    retrain["on"] = False
    await env.wait_normal(ports=(port,), timeout=200)
    check.equal(await port_state(env, port), STATE_NORMAL, "state after the release")
    await env.write_reg(cfg.port_base(port) + cfg.ERR_STATUS, status)

    # Device writes flow again
    data = bytes(env.rng.getrandbits(8) for _ in range(WRITE_BYTES))
    address = DRAIN_AREA + 0x1000
    link.send(make_mwr(address, data, rid))
    await wait_for(env, lambda: env.memory.memory.read(address, WRITE_BYTES) == data, 3000, "device write after the release")
    check.final(minimum_checks=8)
