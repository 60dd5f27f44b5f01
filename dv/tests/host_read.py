# =============================================================================
# host_read.py
# Host memory reads with split completions back to R
# =============================================================================

import cocotb
from cocotb.triggers import Combine

from tb.device import SplitCompleter
from tb.env import BAR_SIZE, Env

SEEDS = {"host_memory_reads": [1, 2], "host_read_after_write": [4]}

FILL_BYTES = 0x4000


def fill_devices(env):
    regions = []
    for port in range(2):
        for window in range(2):
            base = env.rng.randrange(0, BAR_SIZE - FILL_BYTES, 0x1000)
            data = bytes(env.rng.getrandbits(8) for _ in range(FILL_BYTES))
            env.fill_bar(port, env.pcie_address(port, window, base), data)
            regions.append((port, window, base))
    return regions


def random_read(env, regions):
    rng = env.rng
    port, window, base = rng.choice(regions)
    choice = rng.random()
    if choice < 0.15:
        size = rng.choice((0, 1, 2))
        beats = rng.randint(1, 8)
    elif choice < 0.9:
        size = 3
        beats = rng.randint(1, 32)
    else:
        size = 3
        beats = rng.randint(33, 64)
    offset = rng.randrange(0, FILL_BYTES - 8 * beats - 8)
    if rng.random() < 0.6:
        offset &= ~((1 << size) - 1)
    length = beats * (1 << size) - (offset % (1 << size))
    return env.host_address(port, window, base + offset), length, size


async def read_batch(env, regions, count, max_ids=16):
    tasks = []
    for _ in range(count):
        address, length, size = random_read(env, regions)
        tasks.append(env.host.start_read(address, length, arid=env.rng.randrange(max_ids), size=size))
    await Combine(*tasks)


@cocotb.test()
async def host_memory_reads(dut):
    env = Env(dut)
    env.host.backpressure(ar=0.2, r=0.3)
    completers = []
    for link in env.links:
        link.tx_pacer.busy = 0.2
        link.rx_gap = 0.2
        completer = SplitCompleter(link, env.rng, rcb=64, mps=128)
        link.responder = completer
        completers.append(completer)
    await env.start(ctrl=(0x0 << 1))
    regions = fill_devices(env)
    await read_batch(env, regions, 60)
    await env.quiesce()

    # RCB 128 splits, MPS 256 and MRRS 256
    for port in range(2):
        await env.write_reg(0x100 * (port + 1), 0x1 | (1 << 1))
        completers[port].rcb = 128
        completers[port].mps = 256
    await read_batch(env, regions, 60)
    await env.quiesce()

    # MRRS 512
    for port in range(2):
        await env.write_reg(0x100 * (port + 1), 0x1 | (2 << 1))
    await read_batch(env, regions, 40)
    await env.finish()


@cocotb.test()
async def host_read_after_write(dut):
    """A read issued after the B of a write to the same port returns the new data."""
    env = Env(dut)
    for link in env.links:
        link.responder = SplitCompleter(link, env.rng, rcb=64, mps=128)
        link.tx_pacer.busy = 0.3
    await env.start()
    for _ in range(30):
        port = env.rng.randrange(2)
        offset = env.rng.randrange(0, 0x10000)
        length = env.rng.randint(1, 200)
        address = env.host_address(port, env.rng.randrange(2), offset)
        data = bytes(env.rng.getrandbits(8) for _ in range(length))
        await env.host.write(address, data, awid=env.rng.randrange(4))
        result = await env.host.read(address, length, arid=env.rng.randrange(4))
        env.checker.equal(bytes(result.data), data, f"read after write at {address:#x}")
    await env.finish()
