# =============================================================================
# test_postbuf_cases.py
# Posted buffer reads past the end of a TLP
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge

from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import make_mwr

SEEDS = {
    "high_lane_writes_back_to_back": [1, 2, 3],
}

AREA = SYSTEM_MEMORY + 0x180000
PORT_SPAN = 0x20000
TOP_CONTIGUOUS = (0xF, 0xE, 0xC, 0x8)
BOTTOM_CONTIGUOUS = (0xF, 0x7, 0x3, 0x1)
ROUNDS = 160


# =============================================================================
# Extra-beat monitor
# =============================================================================
class ExtraBeatWatch:
    """Counts W-path beats at the half that RX of the same port writes, and those of them that read the buffer."""

    def __init__(self, dut):
        wr = dut.u_us_dma.u_wr
        self.clk = dut.clk
        self.issue = wr.issue
        self.order = wr.order
        self.half = dut.u_us_dma.wr_rd_half
        self.read = dut.u_us_dma.wr_rd_en
        self.rx = [dut.g_port[port].u_rx_check for port in range(2)]
        self.half_bits = len(self.rx[0].buf_wr_half)
        self.hits = [0, 0]
        self.reads = [0, 0]
        self.running = True

    async def run(self):
        while self.running:
            await FallingEdge(self.clk)
            if not int(self.issue.value):
                continue
            port = int(self.order.value) >> (len(self.order) - 1)
            half = int(self.half.value) & ((1 << self.half_bits) - 1)
            rx = self.rx[port]
            if int(rx.buf_wr_en.value) and int(rx.buf_wr_half.value) == half:
                self.hits[port] += 1
                self.reads[port] += (int(self.read.value) >> port) & 1


# =============================================================================
# Stimulus
# =============================================================================
def head_write(env, port, index):
    """MemWr from lane 5 to 7 whose last memory beat holds only payload of the line before."""
    rng = env.rng
    lane = rng.choice((5, 6, 7))
    dws = rng.randint(9 - lane, 8) + 8 * rng.choice((0, 0, 0, 1))
    address = AREA + PORT_SPAN * port + 0x80 * index + 4 * lane
    data = bytes(rng.getrandbits(8) for _ in range(4 * dws))
    return make_mwr(address, data, env.device_id(port), rng.choice(TOP_CONTIGUOUS), rng.choice(BOTTOM_CONTIGUOUS))


def follower(env, port, index, slot):
    """Short posted write packed right behind the head TLP in the buffer."""
    rng = env.rng
    dws = rng.choice((1, 1, 2, 4, 5, 8, 12))
    address = AREA + PORT_SPAN * port + 0x8000 + 0x100 * index + 0x40 * slot
    data = bytes(rng.getrandbits(8) for _ in range(4 * dws))
    return make_mwr(address, data, env.device_id(port), 0xF, 0xF if dws > 1 else 0)


@cocotb.test()
async def high_lane_writes_back_to_back(dut):
    """A high-lane device write takes one memory beat more than its buffer lines while RX writes the next TLPs."""
    env = Env(dut)
    rng = env.rng
    env.memory.b_delay = (1, 4)
    await env.start()
    watch = ExtraBeatWatch(dut)
    cocotb.start_soon(watch.run())

    for index in range(ROUNDS):
        ports = (0, 1) if index % 4 == 0 else (rng.randrange(2),)
        for port in ports:
            link = env.links[port]
            link.send(head_write(env, port, index))
            for slot in range(rng.randint(1, 3)):
                link.send(follower(env, port, index, slot))

        # Drain now and then, so that the W path meets the next head TLP at
        # a different point of the RX stream
        if rng.random() < 0.5:
            while not all(link.idle() for link in env.links):
                await env.cycles(1)
            await env.cycles(rng.randint(0, 24))

    await env.quiesce()
    watch.running = False
    env.log.info("W beats at the half RX writes: port 0 %d, port 1 %d", *watch.hits)
    env.checker.expect(sum(watch.hits) > 0, "no W beat met the half RX writes, so the case was not reached")
    for port in range(2):
        env.checker.equal(watch.reads[port], 0, f"port {port} buffer reads of the half RX writes")
    await env.finish()
