# =============================================================================
# test_rates.py
# Device write and device read completion streaming rates
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from tb.common import metric, now
from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import is_cpl, make_mrd, make_mwr, to_beats, wire_bytes

SEEDS = {
    "memwr_rate_256": [1],
    "memwr_rate_128": [1],
    "memwr_rate_unaligned": [1],
    "completion_rate": [1],
}

# =============================================================================
# Line rate and bounds
# =============================================================================
LINE_BYTES_PER_CYCLE = 12.5
MEMORY_BYTES = 32
HEADER_3DW = 12
ACCEPT_TARGET = 94.0
WRITE_TLPS = 120
STREAM_TIMEOUT = 20000
WRITE_AREA = (SYSTEM_MEMORY + 0x100000, SYSTEM_MEMORY + 0x180000)
READ_AREA = SYSTEM_MEMORY + 0x40000

CTRL_MPS_256 = 0x1
CTRL_MRRS_512 = 0x4
CTRL_RCB_128 = 0x8


# =============================================================================
# Monitors
# =============================================================================
class WriteBurst:
    def __init__(self, present):
        self.present = present
        self.beats = []
        self.valid_gaps = []
        self.ready_low = []


class WriteChannelMonitor:
    """W bursts of the memory port with every cycle between presentation and WLAST."""

    def __init__(self, dut):
        self.clk = dut.clk
        self.wvalid = dut.m_axi_wvalid
        self.wready = dut.m_axi_wready
        self.wlast = dut.m_axi_wlast
        self.bursts = []
        self.current = None
        cocotb.start_soon(self._run())

    def clear(self):
        self.bursts = []

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            cycle = int(now())
            valid = int(self.wvalid.value)
            ready = int(self.wready.value)
            if self.current is None:
                if not valid:
                    continue
                self.current = WriteBurst(cycle)
            burst = self.current
            if valid and ready:
                burst.beats.append(cycle)
                if int(self.wlast.value):
                    self.bursts.append(burst)
                    self.current = None
            elif not valid and ready:
                burst.valid_gaps.append(cycle)
            else:
                burst.ready_low.append(cycle)


class TxReadyMonitor:
    """Cycles in which the link model held TX ready low on a port that is up."""

    def __init__(self, dut, link):
        self.clk = dut.clk
        self.link = link
        self.ready = getattr(dut, f"pcie{link.port}_tx_ready")
        self.low = []
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.clk)
            if self.link.up and not int(self.ready.value):
                self.low.append(int(now()))


# =============================================================================
# Helpers
# =============================================================================
def burst_beats(address, size):
    return (address % MEMORY_BYTES + size + MEMORY_BYTES - 1) // MEMORY_BYTES


def line_rate_w_share(address, size):
    """W beats per cycle that one port at line rate asks of the memory port."""
    return burst_beats(address, size) * LINE_BYTES_PER_CYCLE / wire_bytes(HEADER_3DW, size)


async def wait_until(env, condition, timeout, what):
    start = now()
    while not condition():
        if now() - start > timeout:
            raise AssertionError(f"{what} not done within {timeout} cycles")
        await env.cycles(10)


def check_bursts(env, bursts, label):
    check = env.checker
    for burst in bursts:
        span = burst.beats[-1] - burst.present + 1
        check.expect(
            span == len(burst.beats),
            f"{label}: W burst presented at {burst.present} took {span} cycles for {len(burst.beats)} beats "
            f"(WVALID low with WREADY high at {burst.valid_gaps[:4]}, WREADY low at {burst.ready_low[:4]})",
        )
        check.equal(burst.valid_gaps, [], f"{label}: WVALID gaps inside the burst presented at {burst.present}")


async def stream_phase(env, monitor, ports, address_offset, size, first_be, last_be, label):
    check = env.checker
    accepted = {port: [] for port in ports}
    listeners = []
    for port in ports:
        link = env.links[port]
        listener = (lambda item, port=port: accepted[port].append((item.sop_cycle, item.eop_cycle)))
        link.rx_listeners.append(listener)
        listeners.append((link, listener))
    writes_before = len(env.memory.writes)
    monitor.clear()

    for port in ports:
        rid = env.device_id(port)
        for index in range(WRITE_TLPS):
            address = WRITE_AREA[port] + index * 512 + address_offset
            data = bytes(env.rng.getrandbits(8) for _ in range(size))
            env.links[port].send(make_mwr(address, data, rid, first_be, last_be))
    await wait_until(env, lambda: all(env.links[port].idle() for port in ports), STREAM_TIMEOUT,
                     f"{label} RX stream")
    await env.quiesce()
    for link, listener in listeners:
        link.rx_listeners.remove(listener)

    # RX acceptance
    address = WRITE_AREA[0] + address_offset
    wire = wire_bytes(HEADER_3DW, size)
    rx_beats = len(to_beats(bytes(HEADER_3DW), bytes(size)))
    for port in ports:
        items = accepted[port]
        if not check.equal(len(items), WRITE_TLPS, f"{label}: TLPs accepted on port {port}"):
            continue
        window = items[-1][1] - items[0][0] + 1
        ratio = 100.0 * len(items) * wire / (LINE_BYTES_PER_CYCLE * window)
        env.log.info("%s: port %d accepted %d beats in %d cycles, %.1f %% of the line rate (credit stalls %d, "
                     "ready low %d)", label, port, len(items) * rx_beats, window, ratio,
                     env.links[port].credit_stalls, env.links[port].ready_stalls)
        check.expect(ratio >= ACCEPT_TARGET, f"{label}: port {port} accepted {ratio:.1f} % of the line-rate beats")
        metric("memwr_rx_accept_ratio", round(ratio, 1), "%", kind="min")

    # W bursts
    bursts = list(monitor.bursts)
    writes = env.memory.writes[writes_before:]
    check.equal(len(bursts), len(ports) * WRITE_TLPS, f"{label}: W bursts")
    check.equal(len(writes), len(ports) * WRITE_TLPS, f"{label}: memory writes")
    expected_beats = burst_beats(address, size)
    for record in writes:
        check.equal(record.length + 1, expected_beats, f"{label}: beats of {record}")
        check.expect(getattr(record, "device_write", None) is not None, f"{label}: {record} matched no device write")
    check_bursts(env, bursts, label)

    # W utilisation
    if not bursts:
        return
    beats = sum(len(burst.beats) for burst in bursts)
    first = min(burst.beats[0] for burst in bursts)
    last = max(burst.beats[-1] for burst in bursts)
    utilisation = beats / (last - first + 1)
    line_rate = len(ports) * line_rate_w_share(address, size)
    # Line rate needs at most 2.0 of the 2.56 GB/s, so W must keep pace with the 94 % RX acceptance target
    bound = ACCEPT_TARGET / 100.0 * line_rate
    env.log.info("%s: %d W beats in %d cycles, utilisation %.1f %% (line rate %.1f %%, bound %.1f %%)",
                 label, beats, last - first + 1, 100.0 * utilisation, 100.0 * line_rate, 100.0 * bound)
    check.expect(utilisation >= bound,
                 f"{label}: W utilisation {100.0 * utilisation:.1f} % under {100.0 * bound:.1f} %")
    metric(f"w_utilisation_{label}", round(100.0 * utilisation, 1), "%", kind="min")


async def memwr_rate(dut, size, address_offset, first_be, last_be, name):
    env = Env(dut)
    env.memory.b_delay = (40, 40)
    await env.start(ctrl=CTRL_MPS_256 | CTRL_MRRS_512)
    monitor = WriteChannelMonitor(dut)
    await stream_phase(env, monitor, (0,), address_offset, size, first_be, last_be, f"{name}_one_port")
    await stream_phase(env, monitor, (0, 1), address_offset, size, first_be, last_be, f"{name}_two_ports")
    await env.finish()


# =============================================================================
# Device writes
# =============================================================================
@cocotb.test()
async def memwr_rate_256(dut):
    """Back-to-back 256-byte MemWr at the line rate on one port, then on both."""
    await memwr_rate(dut, 256, 0, 0xF, 0xF, "256B")


@cocotb.test()
async def memwr_rate_128(dut):
    """Back-to-back 128-byte MemWr at the line rate on one port, then on both."""
    await memwr_rate(dut, 128, 0, 0xF, 0xF, "128B")


@cocotb.test()
async def memwr_rate_unaligned(dut):
    """256-byte MemWr from byte 29 of a memory beat, so that each takes 9 W beats."""
    await memwr_rate(dut, 256, 0x1C, 0xE, 0x7, "256B_lane28")


# =============================================================================
# Device read completions
# =============================================================================
def completion_points(start, end, mps, rcb):
    points = []
    current = start
    while current < end:
        stop = min(end, (current + mps) // rcb * rcb)
        points.append((current, stop))
        current = stop
    return points


async def one_read(env, tx_monitor, port, address, size, tag, mps, rcb, label):
    check = env.checker
    link = env.links[port]
    sent = []

    def on_tx(record):
        if is_cpl(record.tlp):
            sent.append(record)

    link.tx_listeners.append(on_tx)
    low_before = len(tx_monitor.low)
    item = link.send(make_mrd(address, size, env.device_id(port), tag))
    points = completion_points(address, address + size, mps, rcb)
    await wait_until(env, lambda: item.eop_cycle is not None and len(sent) >= len(points), 4000,
                     f"{label} completions")
    await env.quiesce()
    link.tx_listeners.remove(on_tx)
    check.equal(tx_monitor.low[low_before:], [], f"{label}: TX ready low while completions were sent")

    # Split points and data
    check.equal(len(sent), len(points), f"{label}: completions")
    end = address + size
    for record, (start, stop) in zip(sent, points):
        tlp = record.tlp
        seen_start = end - (int(tlp.byte_count) % 4096 or 4096)
        check.equal(seen_start, start, f"{label}: completion start from its byte count")
        check.equal(int(tlp.lower_address), start & 0x7F, f"{label}: lower address of completion at {start:#x}")
        dw_start = start & ~3
        length = ((stop + 3) & ~3) - dw_start
        check.equal(4 * int(tlp.length), length, f"{label}: payload of completion at {start:#x}")
        offset = start - dw_start
        payload = bytes(tlp.data)[offset:offset + stop - start]
        check.expect(payload == env.memory.memory.read(start, stop - start),
                     f"{label}: completion at {start:#x} data differs from memory")

        # Beats of one TLP back to back
        beats = (int(tlp.length) + 3) // 4
        span = int(record.eop_cycle - record.sop_cycle + 1)
        check.equal(span, beats, f"{label}: TX cycles of the completion at {start:#x} from sop to eop")

    if sent:
        first = int(sent[0].sop_cycle - item.eop_cycle)
        total = int(sent[-1].eop_cycle - sent[0].sop_cycle + 1)
        data_beats = sum((int(record.tlp.length) + 3) // 4 for record in sent)
        env.log.info("%s: %d completions, first TX beat %d cycles after the last RX beat, %d TX cycles for %d "
                     "data beats", label, len(sent), first, total, data_beats)
        metric(f"read_{label}_first_cpl", first, "cycles")
        metric(f"read_{label}_tx_cycles", total, "cycles")


@cocotb.test()
async def completion_rate(dut):
    """512-byte and 4 KB device reads on an idle port, completions back to back on TX."""
    env = Env(dut)
    port = 0
    settings = ((256, 128, CTRL_MPS_256 | CTRL_RCB_128), (128, 64, 0))
    reads = ((0x0, 512, "512B"), (0x1C4, 512, "512B_at_1c4"), (0x1000, 4096, "4KB"))
    tx_monitor = TxReadyMonitor(dut, env.links[port])
    tag = 0
    for mps, rcb, ctrl in settings:
        await env.start(ctrl=ctrl | CTRL_MRRS_512)
        for offset, size, name in reads:
            await one_read(env, tx_monitor, port, READ_AREA + offset, size, tag, mps, rcb,
                           f"{name}_mps{mps}_rcb{rcb}")
            tag += 1
            await env.cycles(20)
        env.scoreboard.final()
    await env.finish()
