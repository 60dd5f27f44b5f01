# =============================================================================
# test_random.py
# Constrained-random traffic on both ports at once
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from model import config as cfg
from model.config import RegisterModel
from tb.common import now
from tb.env import Env

from .host_write import check_device_memory
from .rand_support import (
    IntxChecker, Modes, Pressure, Stats, Traffic, check_vendor_reads, draw_credits, fill_devices,
)

SEEDS = {
    "random_traffic": [1, 2, 3, 4, 5, 6, 7, 8],
}

PHASES = 2
PHASE_CYCLES = 9000
CTO_CHOICES = (50, 80, 200, 1000, 50000)


# =============================================================================
# Phases
# =============================================================================
async def start_phase(env, traffic, stats, intx, phase):
    """Reset with new partner credits, then program both ports with modes drawn for this phase."""
    rng = env.rng
    dut = env.dut
    credits = [draw_credits(rng) for _ in range(2)]
    modes = [Modes.draw(rng, CTO_CHOICES) for _ in range(2)]
    pressure = Pressure(rng, heavy=phase > 0)

    # Credits change only while the link is down
    dut.rst_n.value = 0
    await env.cycles(2)
    for port in range(2):
        env.links[port].set_credits(**credits[port][1])
    await env.cycles(6)
    dut.rst_n.value = 1
    intx.reset()
    await RisingEdge(dut.clk)
    env.model.regs = RegisterModel()
    env.model.port_normal = [False, False]

    await env.program(ctrl=[mode.ctrl for mode in modes])
    for port in range(2):
        await env.write_reg(cfg.port_base(port) + cfg.CTO, modes[port].cto)
        traffic.set_modes(port, modes[port])
        stats.modes.append(f"phase {phase} port {port}: {modes[port]}, partner credits {credits[port][0]} "
                           f"{credits[port][1]}")
    await env.wait_normal()
    pressure.apply(env)
    stats.notes.append(f"phase {phase} backpressure: {pressure}")


async def mode_changes(env, traffic, until):
    """Random mode changes of one port at a time, each while that port is idle."""
    rng = env.rng
    while True:
        await env.cycles(rng.randint(2500, 5000))
        if now() >= until:
            return
        port = rng.randrange(2)
        await traffic.change_modes(port, Modes.draw(rng, CTO_CHOICES))


async def end_phase(env, traffic, what):
    traffic.stop()
    for port in range(2):
        await traffic.pause(port, what=what)
        traffic.resume(port)
    await env.quiesce()
    for port in range(2):
        status = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
        env.checker.equal(status, 0, f"{what}: port {port} ERR_STATUS with no error injected")


# =============================================================================
# Clean traffic
# =============================================================================
@cocotb.test()
async def random_traffic(dut):
    """Host, local and device traffic on both ports with random modes and backpressure, checked by the model."""
    env = Env(dut)
    stats = Stats()
    traffic = Traffic(env, stats)
    intx = IntxChecker(env, stats)
    fill_devices(env)

    for phase in range(PHASES):
        await start_phase(env, traffic, stats, intx, phase)
        traffic.start()
        await mode_changes(env, traffic, now() + PHASE_CYCLES)
        await end_phase(env, traffic, f"phase {phase}")
        intx.final()

    stats.collect(env)
    stats.report(env.log, "random_traffic")
    intx.final()
    check_device_memory(env)
    check_vendor_reads(env, traffic)
    await env.finish()
