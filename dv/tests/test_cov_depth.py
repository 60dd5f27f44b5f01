# =============================================================================
# test_cov_depth.py
# Full write-order queue, ring use bound and 32 reads on the memory port
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from tb.common import now
from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import is_mrd, make_mrd

from .cont_support import fill_region
from .err_support import wait_for

SEEDS = {
    "write_order_queue_full": [1],
    "thirty_two_reads_outstanding": [1],
    "long_read_ring_use_bound": [1],
}

WQ_DEPTH = 16
READS_MAX = 32
READ_BYTES = 512

# 256 beats of 8 bytes from an odd 8-byte address touch 129 ring lines
LONG_READ_OFFSET = 0x1008
LONG_READ_BYTES = 2048


# =============================================================================
# Write-order queue
# =============================================================================
@cocotb.test()
async def write_order_queue_full(dut):
    """BREADY low: the 17th write to a port waits for a write-order entry, then every write completes."""
    env = Env(dut)
    await env.start()
    check = env.checker
    env.host.backpressure(b=1.0)
    tasks = []
    for index in range(WQ_DEPTH + 4):
        data = bytes(env.rng.getrandbits(8) for _ in range(16))
        tasks.append(env.host.start_write(env.host_address(0, 0, 0x3000 + 0x40 * index), data, awid=index % 4))
    await env.cycles(300)

    # The AW register and the B output register hold one write each beyond the queue
    stalled = True
    for _ in range(100):
        await RisingEdge(dut.clk)
        stalled = stalled and bool(int(dut.s_axi_awvalid.value)) and not int(dut.s_axi_awready.value)
    accepted = len(env.host.monitor.aw_log)
    check.expect(stalled, "AW channel stalled while no B is accepted")
    check.expect(WQ_DEPTH <= accepted <= WQ_DEPTH + 2, f"{accepted} AWs taken while no B is accepted")
    check.equal(len(env.host.monitor.b_log), 0, "B handshakes with BREADY low")
    # Clearing a pause generator leaves the channel paused, so the pause is dropped by hand
    env.host.backpressure()
    env.host.axi.write_if.b_channel.pause = False
    start = now()
    while not all(task.done() for task in tasks) and now() - start < 4000:
        await RisingEdge(dut.clk)
    check.expect(all(task.done() for task in tasks), "every write answered after BREADY returns")
    await env.finish()


# =============================================================================
# Completion ring use
# =============================================================================
@cocotb.test()
async def long_read_ring_use_bound(dut):
    """R held: a 256-beat read from an odd 8-byte address has every MRd on TX, then returns its data."""
    env = Env(dut)
    await env.start()
    check = env.checker
    link = env.links[0]
    data = fill_region(env, 0, 0, LONG_READ_OFFSET, LONG_READ_BYTES)
    first = len(link.tx_log)
    env.host.backpressure(r=1.0)
    task = env.host.start_read(env.host_address(0, 0, LONG_READ_OFFSET), LONG_READ_BYTES, arid=1)

    def requested():
        return 4 * sum(entry.tlp.length for entry in link.tx_log[first:] if is_mrd(entry.tlp))

    await wait_for(env, lambda: requested() >= LONG_READ_BYTES, 2000, "every MRd of the long read on TX")
    check.equal(requested(), LONG_READ_BYTES, "bytes requested by the MRds of the long read")
    await env.cycles(200)
    check.equal(len(env.host.monitor.r_log), 0, "R handshakes with RREADY low")

    env.host.backpressure()
    start = now()
    while not task.done() and now() - start < 4000:
        await RisingEdge(dut.clk)
    check.expect(task.done(), "long read answered after RREADY returns")
    if task.done():
        check.equal(bytes(task.result().data), data, "long read data")
    await env.finish()


# =============================================================================
# Memory read depth
# =============================================================================
@cocotb.test()
async def thirty_two_reads_outstanding(dut):
    """Slow memory reads: both ports fill their 16 staging slots, 32 ARs outstanding, data still correct."""
    env = Env(dut)
    env.memory.r_latency = (1500, 1500)
    await env.start()
    check = env.checker
    ars = {"open": 0, "most": 0}

    async def count():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                ars["open"] += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                ars["open"] -= 1
            ars["most"] = max(ars["most"], ars["open"])

    cocotb.start_soon(count())
    for port in range(2):
        for index in range(20):
            address = SYSTEM_MEMORY + 0x40000 * (port + 1) + READ_BYTES * index
            env.links[port].send(make_mrd(address, READ_BYTES, env.device_id(port), index))
    await env.quiesce(timeout=40000)
    check.equal(ars["most"], READS_MAX, "most reads outstanding on the memory port")
    await env.finish()
