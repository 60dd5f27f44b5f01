# =============================================================================
# test_cov_states.py
# Containment from the down and draining states, ignored releases
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import now
from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import make_mwr

from .cont_support import HeldCompleter, detach_scoreboard, settle
from .err_support import (
    STATE_CONTAINED, STATE_DOWN, STATE_DRAINING, STATE_NORMAL, STATUS_RELEASE_PENDING, ctrl_value,
    port_state, port_status, program_ctrl, release, wait_for,
)

SEEDS = {
    "release_ignored_while_normal": [1],
    "host_stall_contains_down_port": [1],
    "host_stall_contains_draining_port": [1],
}

CTO_US = 50
CTO_CYCLES = CTO_US * 80
AREA = SYSTEM_MEMORY + 0x1E0000
ARID = 9


async def wait_state(env, port, state, timeout, what):
    found = {"state": None}

    async def poll():
        found["state"] = await port_state(env, port)
        return found["state"] == state

    start = now()
    while not await poll():
        if now() - start > timeout:
            env.checker.expect(False, f"{what}: port {port} state {found['state']}, expected {state}")
            return False
        await env.cycles(20)
    return True


# =============================================================================
# Release in the normal state
# =============================================================================
@cocotb.test()
async def release_ignored_while_normal(dut):
    """A release written while the port is up changes nothing and is not remembered."""
    env = Env(dut)
    detach_scoreboard(env)
    await env.start(ctrl=ctrl_value(cfg.TRIG_ANY_UNCOR))
    check = env.checker
    for port in range(2):
        await release(env, port)
        await settle(env, 20)
        status = await port_status(env, port)
        check.equal((status >> 2) & 3, STATE_NORMAL, f"port {port}: state after a release while up")
        check.equal(status & STATUS_RELEASE_PENDING, 0, f"port {port}: release pending")
        check.equal(int(getattr(dut, f"pcie{port}_link_disable").value), 0, f"port {port}: link_disable")
    await env.finish()


# =============================================================================
# Host stall of a port that is already down or draining
# =============================================================================
async def stall_after_link_down(dut, draining):
    """Port 0 loses its link with trigger OFF while it owes R beats that RREADY low keeps back.

    The trigger is then set to FATAL_ONLY, and a read to port 1 with the same
    ID waits for port 0, which raises a host stall on port 0 in the down or
    draining state.
    """
    env = Env(dut)
    detach_scoreboard(env)
    link = env.links[0]
    completer = HeldCompleter(link)
    link.responder = completer
    check = env.checker
    what = "draining" if draining else "down"
    await env.start(ctrl=(ctrl_value(cfg.TRIG_OFF), ctrl_value(cfg.TRIG_OFF)), cto=CTO_US)

    if draining:
        # A device write whose BRESP comes late keeps the memory drain going
        env.memory.b_delay = (3 * CTO_CYCLES, 3 * CTO_CYCLES)
        writes = len(env.memory.writes)
        link.send(make_mwr(AREA, bytes(range(64)), env.device_id(0)))
        await wait_for(env, lambda: len(env.memory.writes) > writes, 2000, f"{what}: device write on memory")

    held = env.host.start_read(env.host_address(0, 0, 0x100), 16, arid=ARID)
    await wait_for(env, lambda: len(completer.held) >= 1, 2000, f"{what}: MRd held")
    env.host.backpressure(r=1.0)
    link.forced_down = 1 << 30
    expected = STATE_DRAINING if draining else STATE_DOWN
    await wait_state(env, 0, expected, 2000, f"{what}: after the link down")
    await program_ctrl(env, 0, ctrl_value(cfg.TRIG_FATAL_ONLY))
    check.equal(await port_state(env, 0), expected, f"{what}: state when the trigger is set")

    other = env.host.start_read(env.host_address(1, 0, 0x100), 16, arid=ARID)
    await wait_state(env, 0, STATE_CONTAINED, 3 * CTO_CYCLES, f"{what}: host stall contains the port")
    status = await env.read_reg(cfg.port_base(0) + cfg.ERR_STATUS)
    check.equal(status, (1 << cfg.ERR_LINK_DOWN) | (1 << cfg.ERR_HOST_STALL), f"{what}: port 0 ERR_STATUS")
    check.equal(int(dut.pcie0_link_disable.value), 1, f"{what}: link_disable")

    # Both reads answered once RREADY returns, port 0 with the contained response
    # Clearing a pause generator leaves the channel paused, so the pause is dropped by hand
    env.host.backpressure()
    env.host.axi.read_if.r_channel.pause = False
    env.memory.b_delay = (1, 1)
    for task, name in ((held, "port 0 read"), (other, "port 1 read")):
        await wait_for(env, task.done, 4 * CTO_CYCLES, f"{what}: {name} answered")
    if held.done():
        check.equal(int(held.result().resp), 2, f"{what}: port 0 read answered SLVERR")
    if other.done():
        check.equal(int(other.result().resp), 0, f"{what}: port 1 read answered OKAY")
    check.equal(await env.read_reg(cfg.port_base(1) + cfg.ERR_STATUS), 0, f"{what}: port 1 ERR_STATUS")

    # Release brings port 0 back
    link.forced_down = 0
    await release(env, 0)
    await env.wait_normal(ports=(0,), timeout=8000)
    check.final(minimum_checks=6)


@cocotb.test()
async def host_stall_contains_down_port(dut):
    """Host stall of a port in DOWN (link lost, drain over) with trigger FATAL_ONLY contains it."""
    await stall_after_link_down(dut, draining=False)


@cocotb.test()
async def host_stall_contains_draining_port(dut):
    """Host stall of a port in DRAINING (memory drain pending) with trigger FATAL_ONLY contains it."""
    await stall_after_link_down(dut, draining=True)
