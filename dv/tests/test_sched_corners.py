# =============================================================================
# test_sched_corners.py
# Downstream scheduler corners seen at the pins
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import Pacer, now
from tb.env import Env
from tb.tlp import is_mrd

from .cont_support import hold_link_up
from .err_support import ctrl_value, read_errors, wait_for

SEEDS = {
    "read_held_on_tx": [1],
}

CTO_US = 50
TICK = 80
TIMEOUT_CYCLES = (CTO_US + 1) * TICK
READ_OFFSET = 0x300


# =============================================================================
# Request held on TX
# =============================================================================
@cocotb.test()
async def read_held_on_tx(dut):
    """A host read whose MRd the link never takes ends in a transmit stall and SLVERR."""
    env = Env(dut)
    check = env.checker
    await env.start(ctrl=ctrl_value(cfg.TRIG_ANY_UNCOR), cto=CTO_US)
    link = env.links[0]
    env.fill_bar(0, env.pcie_address(0, 0, READ_OFFSET), bytes(range(8)))
    first = len(link.tx_log)

    # The data link layer stays up and stops taking TX beats. It keeps dl_up
    # through the link_disable of the containment, so the held MRd stays in
    # view. The scoreboard is told of the coming fault, which ends the read
    # with the contained response, checked below.
    link.tx_pacer = Pacer(env.rng, 1.0)
    hold_link_up(link, 4 * TIMEOUT_CYCLES)
    env.scoreboard.relax(0)
    await env.cycles(4)
    task = env.host.start_read(env.host_address(0, 0, READ_OFFSET), 8, arid=3)
    presented = await wait_for(env, lambda: int(dut.pcie0_tx_valid.value) == 1, 100, "MRd presented on TX")
    start = now()
    check.expect(presented, "MRd presented on TX")
    check.expect(int(dut.pcie0_tx_sop.value) == 1 and int(dut.pcie0_tx_hdr.value) & 0xFF000000 == 0,
                 "the TLP held on TX is a 3DW MRd")

    # Three timeout periods, the MRd never accepted
    await wait_for(env, task.done, 3 * TIMEOUT_CYCLES, "host read answered")
    waited = now() - start
    status, _, _ = await read_errors(env, 0)
    state = await env.port_state(0)
    accepted = [record for record in link.tx_log[first:] if is_mrd(record.tlp)]
    env.log.info("MRd held on TX for %d cycles: ERR_STATUS %#x, state %d, read answered %s",
                 waited, status, state, task.done())
    check.equal(len(accepted), 0, "MRd accepted by the link")
    check.equal(int(dut.pcie0_tx_valid.value), 1, "MRd still presented on TX")
    check.expect(status & (1 << cfg.ERR_TX_STALL),
                 f"transmit stall raised after {waited} cycles held, timeout {TIMEOUT_CYCLES} cycles "
                 f"(ERR_STATUS {status:#x})")
    check.expect(task.done(), f"host read answered within {waited} cycles")
    if task.done():
        check.equal(int(task.result().resp), 2, "RRESP of the read")
    check.final()
