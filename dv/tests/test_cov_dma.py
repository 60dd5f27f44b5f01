# =============================================================================
# test_cov_dma.py
# MSI dropped by containment and completer abort inside a long device read
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from model import config as cfg
from tb.common import now
from tb.env import DOORBELL, SYSTEM_MEMORY, Env
from tb.tlp import is_cpl, make_mrd, make_mwr

from .cont_support import detach_scoreboard, settle
from .err_support import (
    CPL_CA, CPL_SC, SLVERR, STATE_CONTAINED, clear_errors, ctrl_value, expect_errors, port_state, wait_for,
)

SEEDS = {
    "msi_dropped_when_contained": [1],
    "msi_behind_busy_stream_dropped": [1],
    "completer_abort_inside_request": [1],
}

PORT = 0
AREA = SYSTEM_MEMORY + 0x200000
REGION = 512


# =============================================================================
# MSI waiting for its fence when the port is contained
# =============================================================================
@cocotb.test()
async def msi_dropped_when_contained(dut):
    """An MSI held behind a slow write is never presented once its port is contained."""
    env = Env(dut)
    detach_scoreboard(env)
    await env.start(ctrl=(ctrl_value(cfg.TRIG_ANY_UNCOR), ctrl_value(cfg.TRIG_OFF)))
    check = env.checker
    link = env.links[PORT]
    rid = env.device_id(PORT)
    env.memory.b_delay = (1500, 1500)
    presented = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.msi_valid.value):
                presented.append((now(), int(dut.msi_port.value)))

    cocotb.start_soon(watch())
    data = bytes(range(64))
    link.send(make_mwr(AREA, data, rid))
    link.send(make_mwr(DOORBELL + 0x40, (0x5EED).to_bytes(4, "little"), rid, 0xF, 0))
    await wait_for(env, lambda: link.idle(), 1000, "write and MSI taken")
    await settle(env, 200)
    check.equal(presented, [], "MSI presented before the write's BRESP")

    mark = now()
    link.send(make_mwr(AREA + 0x1000, bytes(16), rid, ep=True))
    await wait_for(env, lambda: link.idle(), 1000, "poisoned write taken")
    await settle(env, 2000)
    check.equal(await port_state(env, PORT), STATE_CONTAINED, "port contained by the poisoned write")
    check.equal([entry for entry in presented if entry[1] == PORT], [],
                f"MSI of the contained port presented (containment after cycle {mark})")
    check.equal(env.memory.memory.read(AREA, 64), data, "the write issued before containment reached memory")
    await expect_errors(env, PORT, [cfg.ERR_POISON], log_bit=cfg.ERR_POISON, what="poisoned write")
    check.final(minimum_checks=4)


@cocotb.test()
async def msi_behind_busy_stream_dropped(dut):
    """MSI_READY low: port 0's MSI waits behind port 1's presented MSI, port 0 is contained, only port 1's leaves."""
    env = Env(dut)
    detach_scoreboard(env)
    await env.start(ctrl=(ctrl_value(cfg.TRIG_ANY_UNCOR), ctrl_value(cfg.TRIG_OFF)))
    check = env.checker
    env.irq.pacer.busy = 1.0
    accepted = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.msi_valid.value) and int(dut.msi_ready.value):
                accepted.append((int(dut.msi_port.value), int(dut.msi_data.value)))

    cocotb.start_soon(watch())
    env.links[1].send(make_mwr(DOORBELL + 0x80, (0x1111).to_bytes(4, "little"), env.device_id(1), 0xF, 0))
    await wait_for(env, lambda: int(dut.msi_valid.value) == 1, 1000, "port 1 MSI presented")
    env.links[PORT].send(make_mwr(DOORBELL + 0x40, (0x2222).to_bytes(4, "little"), env.device_id(PORT), 0xF, 0))
    await wait_for(env, lambda: env.links[PORT].idle(), 1000, "port 0 MSI taken")
    await settle(env, 100)
    env.links[PORT].send(make_mwr(AREA + 0x1000, bytes(16), env.device_id(PORT), ep=True))
    await wait_for(env, lambda: env.links[PORT].idle(), 1000, "poisoned write taken")
    await settle(env, 200)
    check.equal(await port_state(env, PORT), STATE_CONTAINED, "port 0 contained by the poisoned write")
    env.irq.pacer.busy = 0.0
    await settle(env, 500)
    check.equal(accepted, [(1, 0x1111)], "MSIs taken from the interrupt stream")
    await expect_errors(env, PORT, [cfg.ERR_POISON], log_bit=cfg.ERR_POISON, what="poisoned write")
    await expect_errors(env, 1, [], what="port 1")
    check.final(minimum_checks=4)


# =============================================================================
# RRESP error in the second AXI read of a device read
# =============================================================================
@cocotb.test()
async def completer_abort_inside_request(dut):
    """Device reads of two and three AXI reads with one failing read end with one CA completion for the rest."""
    env = Env(dut)
    detach_scoreboard(env)
    await env.start(ctrl=ctrl_value(cfg.TRIG_OFF))
    check = env.checker
    link = env.links[PORT]
    rid = env.device_id(PORT)
    env.memory.r_latency = (40, 40)
    for tag, regions, failing in ((0x21, 2, 1), (0x22, 3, 0)):
        what = f"{regions} AXI reads, read {failing} failing"
        size = regions * REGION
        address = AREA + 0x4000 * tag
        content = bytes(env.rng.getrandbits(8) for _ in range(size))
        env.memory.memory.write(address, content)
        bad = address + failing * REGION
        env.memory.rresp_hook = lambda record, bad=bad: SLVERR if bad <= record.address < bad + REGION else 0
        index = len(link.tx_log)
        link.send(make_mrd(address, size, rid, tag))

        def answers():
            return [entry.tlp for entry in link.tx_log[index:] if is_cpl(entry.tlp) and entry.tlp.tag == tag]

        def ended():
            return any(int(cpl.status) != CPL_SC for cpl in answers())

        await wait_for(env, ended, 4000, f"{what}: CA completion")
        await settle(env, 100)
        completions = answers()
        good = [cpl for cpl in completions if int(cpl.status) == CPL_SC]
        failed = [cpl for cpl in completions if int(cpl.status) != CPL_SC]
        sent = b"".join(bytes(cpl.data)[:4 * cpl.length] for cpl in good)
        check.equal(len(failed), 1, f"{what}: completions with an error status")
        check.expect(len(sent) <= failing * REGION, f"{what}: {len(sent)} bytes sent as data, failing read at "
                                                    f"{failing * REGION}")
        check.equal(sent, content[:len(sent)], f"{what}: data of the successful completions")
        if failed:
            check.equal(int(failed[0].status), CPL_CA, f"{what}: status of the last completion")
            check.equal(int(failed[0].byte_count), (size - len(sent)) % 4096, f"{what}: byte count of the CA completion")
            check.expect(not failed[0].has_data(), f"{what}: the CA completion carries no data")
            check.expect(completions[-1] is failed[0], f"{what}: CA completion ends the request")
        env.memory.rresp_hook = None
        await expect_errors(env, PORT, [cfg.ERR_CPL_ABORT], log_bit=cfg.ERR_CPL_ABORT, what=what)
        await clear_errors(env, PORT)
    check.final(minimum_checks=12)
