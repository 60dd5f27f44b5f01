# =============================================================================
# device_dma.py
# Device writes to memory, device reads and MSI after writes
# =============================================================================

import cocotb

from tb.env import DOORBELL, SYSTEM_MEMORY, Env
from tb.tlp import make_mrd, make_mwr

SEEDS = {
    "device_memory_writes": [1, 2],
    "device_memory_reads": [1, 2],
    "msi_after_writes": [1, 2, 3],
}

TOP_CONTIGUOUS = (0xF, 0xE, 0xC, 0x8)
BOTTOM_CONTIGUOUS = (0xF, 0x7, 0x3, 0x1)
ADDRESS_4GB = 1 << 32


def random_enables(rng, address, length):
    if length == 1:
        return rng.choice((0xF, 0xF, 0x1, 0x6, 0x8, 0x3, 0xC, 0x5, 0x0)), 0
    if length == 2 and address % 8 == 0 and rng.random() < 0.3:
        return rng.randint(1, 15), rng.randint(1, 15)
    return rng.choice(TOP_CONTIGUOUS), rng.choice(BOTTOM_CONTIGUOUS)


def random_memwr(env, port, mps, base=SYSTEM_MEMORY, span=1 << 20):
    rng = env.rng
    length = rng.choice((1, 1, 2, 3, rng.randint(1, mps // 4), mps // 4))
    while True:
        address = base + rng.randrange(0, span, 4)
        if rng.random() < 0.25:
            address += ADDRESS_4GB * rng.randint(1, 15)
        if (address % 4096) + 4 * length <= 4096:
            break
    first_be, last_be = random_enables(rng, address, length)
    data = bytes(rng.getrandbits(8) for _ in range(4 * length))
    return make_mwr(address, data, env.device_id(port), first_be, last_be)


def msi_write(env, port, vector):
    data = (0xC0DE0000 | (port << 12) | vector).to_bytes(4, "little")
    return make_mwr(DOORBELL + 4 * (vector % 1024), data, env.device_id(port), 0xF, 0)


@cocotb.test()
async def device_memory_writes(dut):
    env = Env(dut)
    env.memory.aw_pacer.busy = 0.2
    env.memory.w_pacer.busy = 0.2
    env.memory.b_delay = (1, 200)
    for link in env.links:
        link.rx_gap = 0.15
    await env.start(ctrl=(0x4, 0x5))
    for _ in range(150):
        port = env.rng.randrange(2)
        env.links[port].send(random_memwr(env, port, 128 if port == 0 else 256))
    await env.finish()


@cocotb.test()
async def device_memory_reads(dut):
    env = Env(dut)
    env.memory.r_latency = (2, 60)
    env.memory.reorder = True
    env.memory.r_pacer.busy = 0.2
    env.memory.ar_pacer.busy = 0.2
    for link in env.links:
        link.tx_pacer.busy = 0.2
    settings = ((0x0, 0x1 | 0x8), (0x8, 0x1))
    for ctrl in settings:
        await env.start(ctrl=(ctrl[0] | 0x4, ctrl[1] | 0x4))
        tags = [0, 0]
        for _ in range(80):
            port = env.rng.randrange(2)
            rng = env.rng
            length = rng.choice((1, 2, rng.randint(1, 32), rng.randint(1, 128)))
            while True:
                address = SYSTEM_MEMORY + rng.randrange(0, 1 << 20, 4)
                if (address % 4096) + 4 * length <= 4096:
                    break
            tlp = make_mrd(address, 4 * length, env.device_id(port), tags[port] % 256)
            if length == 1 and rng.random() < 0.1:
                tlp.first_be = 0
            else:
                tlp.first_be, tlp.last_be = random_enables(rng, address, length)
            tags[port] += 1
            env.links[port].send(tlp)
        await env.quiesce()
        env.scoreboard.final()
    await env.finish()


@cocotb.test()
async def msi_after_writes(dut):
    """Random write bursts with BRESP delayed up to 200 cycles; no MSI may pass a write."""
    env = Env(dut)
    env.memory.b_delay = (1, 200)
    env.memory.w_pacer.busy = 0.1
    env.irq.pacer.busy = 0.3
    await env.start()
    vector = [0, 0]
    for _ in range(40):
        port = env.rng.randrange(2)
        for _ in range(env.rng.randint(0, 6)):
            env.links[port].send(random_memwr(env, port, 128))
        env.links[port].send(msi_write(env, port, vector[port]))
        vector[port] += 1
        if env.rng.random() < 0.3:
            await env.cycles(env.rng.randint(1, 300))
    await env.finish()
    env.checker.equal(len(env.irq.messages), sum(vector), "MSI messages raised")
