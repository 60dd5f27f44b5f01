# =============================================================================
# test_gate.py
# Short main-path test of the synthesized netlist
# =============================================================================

import logging

import cocotb
from cocotb.triggers import Combine

from tb.env import DOORBELL, SYSTEM_MEMORY, Env
from tb.tlp import make_mrd, make_mwr

HOST_BYTES = 64
DEVICE_BYTES = 96
DEVICE_WRITES = 3
DEVICE_READ_DWORDS = 24
MIXED_HOST = 6
MIXED_DEVICE = 6
MIXED_ROUNDS = 3


def random_bytes(env, count):
    return bytes(env.rng.getrandbits(8) for _ in range(count))


def device_write(env, port, index, dwords=None):
    address = SYSTEM_MEMORY + 0x1000 * (2 * index + port) + 0x40
    data = random_bytes(env, 4 * (dwords or 4 + 8 * index))
    return make_mwr(address, data, env.device_id(port))


def msi_write(env, port, vector):
    data = (0xC0DE0000 | (port << 12) | vector).to_bytes(4, "little")
    return make_mwr(DOORBELL + 4 * vector, data, env.device_id(port), 0xF, 0)


async def directed(env):
    # Host write then read back, both windows of both ports
    for port in range(2):
        for window in range(2):
            address = env.host_address(port, window, 0x1000 + 0x100 * window)
            data = random_bytes(env, HOST_BYTES)
            await env.host.write(address, data, awid=port)
            result = await env.host.read(address, len(data), arid=port)
            env.checker.equal(bytes(result.data), data, f"host read after write at {address:#x}")

    # Host read of device memory from inside a 64-byte block
    for port in range(2):
        data = random_bytes(env, DEVICE_BYTES)
        env.fill_bar(port, env.pcie_address(port, 0, 0x2020), data)
        result = await env.host.read(env.host_address(port, 0, 0x2020), len(data), arid=2 + port)
        env.checker.equal(bytes(result.data), data, f"host read of port {port} BAR")

    # Device writes, an MSI behind them, then a device read
    for port in range(2):
        for index in range(DEVICE_WRITES):
            env.links[port].send(device_write(env, port, index))
        env.links[port].send(msi_write(env, port, port))
        address = SYSTEM_MEMORY + 0x8000 * (port + 1)
        env.links[port].send(make_mrd(address, 4 * DEVICE_READ_DWORDS, env.device_id(port), tag=port))
    await env.quiesce()


async def mixed(env, vector):
    """Host and device traffic on both ports at once."""
    fill = [random_bytes(env, 0x400) for _ in range(2)]
    for port in range(2):
        env.fill_bar(port, env.pcie_address(port, 1, 0x4000), fill[port])

    # Host reads of device memory and host writes, all in flight together
    tasks = []
    for index in range(MIXED_HOST):
        port = index % 2
        offset = 0x40 * env.rng.randrange(12)
        tasks.append(env.host.start_read(env.host_address(port, 1, 0x4000 + offset), 0x80, arid=4 + index))
        address = env.host_address(port, 0, 0x6000 + 0x100 * index)
        tasks.append(env.host.start_write(address, random_bytes(env, 8 * env.rng.randint(1, 16)), awid=4 + index))

    # Device writes with reads between them and one MSI per port
    for port in range(2):
        for index in range(MIXED_DEVICE):
            dwords = env.rng.choice((1, 2, 7, 16, 32))
            env.links[port].send(device_write(env, port, DEVICE_WRITES + index, dwords))
            if index % 2:
                address = SYSTEM_MEMORY + 0x10000 + 0x1000 * (2 * index + port)
                env.links[port].send(make_mrd(address, 4 * dwords, env.device_id(port), tag=8 + index))
        env.links[port].send(msi_write(env, port, vector + port))

    await Combine(*tasks)
    for index, task in enumerate(tasks[0::2]):
        port = index % 2
        read = task.result()
        offset = read.address - env.host_address(port, 1, 0x4000)
        env.checker.equal(bytes(read.data), fill[port][offset:offset + 0x80], f"host read at {read.address:#x}")
    await env.quiesce()


@cocotb.test()
async def gate_main_path(dut):
    """Host writes and reads and device writes, reads and MSI on both ports."""
    env = Env(dut)
    logging.getLogger(f"cocotb.{dut._name}.s_axi").setLevel(logging.WARNING)
    await env.start()

    await directed(env)
    env.checker.equal(len(env.irq.messages), 2, "MSI messages after the directed pass")

    # Backpressure on every sink, write responses up to 40 cycles late
    env.host.backpressure(r=0.3, b=0.3)
    env.memory.b_delay = (1, 40)
    env.memory.w_pacer.busy = 0.2
    env.irq.pacer.busy = 0.3
    for link in env.links:
        link.tx_pacer.busy = 0.2
        link.rx_gap = 0.2
    for round_index in range(MIXED_ROUNDS):
        await mixed(env, 2 + 2 * round_index)
    env.checker.equal(len(env.irq.messages), 2 + 2 * MIXED_ROUNDS, "MSI messages raised")
    await env.finish()
