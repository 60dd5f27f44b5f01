# =============================================================================
# test_review_cases.py
# Release with the link up again, posted buffer reads, status after reset
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import now
from tb.env import DOORBELL, SYSTEM_MEMORY, Env
from tb.tlp import make_mwr

from .cont_support import beat_matches_model, join, settle
from .err_support import (
    ALL_ERRORS, STATE_CONTAINED, STATE_NORMAL, STATUS_RELEASE_PENDING, clear_errors, ctrl_value, expect_errors,
    memwr_item, port_state, port_status, read_errors, release, wait_for,
)
from .test_containment import Bench

SEEDS = {
    "release_with_dl_up_high": [1, 2],
    "posted_reads_past_tlp_end": [1, 2, 3],
    "status_after_reset": [1],
}

AREA = SYSTEM_MEMORY + 0x140000
STATUS_LINK_UP = 1 << 0
STATUS_CONTAINED = 1 << 1
STATUS_INTX = 0xF << 8
STATUS_AFTER_RESET = STATUS_CONTAINED | STATUS_RELEASE_PENDING | STATUS_INTX


# =============================================================================
# Link that retrains through link_disable
# =============================================================================
class DisableStub:
    value = 0


def retrain_while_disabled(link):
    """Let the link model raise dl_up again while link_disable is still high."""
    original = link._link_step
    state = {"on": False}

    def step(cycle, in_reset):
        if state["on"] and not in_reset:
            pin = link.link_disable
            link.link_disable = DisableStub()
            try:
                original(cycle, in_reset)
            finally:
                link.link_disable = pin
        else:
            original(cycle, in_reset)

    link._link_step = step
    return state


# =============================================================================
# Release with dl_up high
# =============================================================================
@cocotb.test()
async def release_with_dl_up_high(dut):
    """dl_up rises again under link_disable; one release brings the port up with fresh credits."""
    bench = Bench(dut)
    env = bench.env
    link = env.links[0]
    retrain = retrain_while_disabled(link)
    await bench.start(ctrl=(ctrl_value(cfg.TRIG_ANY_UNCOR), ctrl_value(cfg.TRIG_OFF)))
    bench.completers[0].hold = False
    bench.completers[1].hold = False
    rid = env.device_id(0)

    for round_index in range(2):
        what = f"round {round_index}"
        await clear_errors(env, 0)
        mark = now()
        item = memwr_item(link, AREA, bytes(12), rid, length=4)
        await bench.detection(mark, what)
        bench.mark_contained(0)

        # The link model drops dl_up under link_disable, then trains up again
        await wait_for(env, lambda: not int(dut.pcie0_dl_up.value), 2000, f"{what}: dl_up falls")
        retrain["on"] = True
        await wait_for(env, lambda: int(dut.pcie0_dl_up.value), 2000, f"{what}: dl_up rises again")
        await settle(env, 300)
        bench.check.equal(int(dut.pcie0_link_disable.value), 1, f"{what}: link_disable held without release")
        bench.check.equal(await port_state(env, 0), STATE_CONTAINED, f"{what}: port contained before release")
        bench.check.equal(int(dut.pcie0_rx_ready.value), 0, f"{what}: RX not taken before release")

        # One release
        falls = len(link.down_cycles)
        await release(env, 0)
        await wait_for(env, lambda: not int(dut.pcie0_link_disable.value), 200, f"{what}: link_disable falls")
        retrain["on"] = False
        await env.wait_normal(ports=(0,), timeout=200)
        bench.check.equal(len(link.down_cycles), falls, f"{what}: dl_up stayed high over the release")
        status = await port_status(env, 0)
        bench.check.equal(status & (STATUS_LINK_UP | STATUS_RELEASE_PENDING), STATUS_LINK_UP,
                          f"{what}: STATUS link up, no release pending")
        bench.check.equal(int(dut.pcie0_fc_ph_alloc.value), 16, f"{what}: PH credits at the advertised value")
        bench.check.equal(int(dut.pcie0_fc_pd_alloc.value), 128, f"{what}: PD credits at the advertised value")
        bench.check.equal(int(dut.pcie0_fc_nph_alloc.value), 32, f"{what}: NPH credits at the advertised value")
        await expect_errors(env, 0, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header, what=what)

        # Traffic in both directions, with more TLPs than one credit window
        read = bench.read(0, 0x4000 + 0x100 * round_index, 48, arid=6)
        writes = []
        for index in range(20):
            data = bytes(env.rng.getrandbits(8) for _ in range(64))
            address = AREA + 0x4000 + 0x1000 * round_index + 0x40 * index
            link.send(make_mwr(address, data, rid))
            writes.append((address, data))
        link.send(make_mwr(DOORBELL, (0x50 + round_index).to_bytes(4, "little"), rid))
        await join(env, [read], 5000, f"{what}: host read answered")
        for address, data in writes:
            await wait_for(env, lambda a=address, d=data: env.memory.memory.read(a, 64) == d, 3000,
                           f"{what}: device write at {address:#x}")
        request = [r for r in bench.tracker.requests if r.kind == "read"][-1]
        bench.check.expect(all(beat_matches_model(env, request, i) for i in range(len(request.beats))),
                           f"{what}: read data after release")
        await settle(env, 200)
        bench.check.equal(len(env.irq.messages), round_index + 1, f"{what}: MSI after release")
        bench.check.equal(int(dut.pcie0_fc_ph_alloc.value), (16 + 21) % 256,
                          f"{what}: PH credits returned for the writes and the MSI")
        bench.check.equal(await port_state(env, 0), STATE_NORMAL, f"{what}: port still NORMAL")

    env.checker.final(minimum_checks=20)


# =============================================================================
# Posted buffer read of the half that RX is writing
# =============================================================================
@cocotb.test()
async def posted_reads_past_tlp_end(dut):
    """Back-to-back short device writes and MSIs, so that the half after a TLP is written while it is read."""
    env = Env(dut)
    env.memory.b_delay = (1, 4)
    await env.start()
    rng = env.rng
    vector = [0, 0]
    for index in range(400):
        port = rng.randrange(2)
        rid = env.device_id(port)
        if rng.random() < 0.15:
            data = (0x5EC00000 | (port << 12) | vector[port]).to_bytes(4, "little")
            env.links[port].send(make_mwr(DOORBELL + 4 * (vector[port] % 1024), data, rid, 0xF, 0))
            vector[port] += 1
            continue
        # One to three 16-byte halves, so most TLPs end in the lower half of a read pair
        length = rng.choice((1, 2, 3, 4, 4, 8, 12))
        address = AREA + 0x10000 * port + 0x40 * index
        data = bytes(rng.getrandbits(8) for _ in range(4 * length))
        env.links[port].send(make_mwr(address, data, rid, 0xF, 0xF if length > 1 else 0))
    await env.finish()
    env.checker.equal(len(env.irq.messages), sum(vector), "MSI messages raised")


# =============================================================================
# Status and log registers after reset
# =============================================================================
async def check_status_reset(env, what):
    """ERR_STATUS, LOG_CTRL and LOG_HDR0..3 read 0, and STATUS shows no containment, release or INTx."""
    check = env.checker
    check.equal(await env.read_reg(cfg.IRQ_STATUS), 0, f"{what}: IRQ_STATUS")
    for port in range(2):
        status, log_ctrl, header = await read_errors(env, port)
        check.equal(status & ALL_ERRORS, 0, f"{what}: port {port} ERR_STATUS")
        check.equal(log_ctrl, 0, f"{what}: port {port} LOG_CTRL")
        check.equal([f"{word:08x}" for word in header], ["00000000"] * 4, f"{what}: port {port} LOG_HDR0..3")
        check.equal(await port_status(env, port) & STATUS_AFTER_RESET, 0, f"{what}: port {port} STATUS")


@cocotb.test()
async def status_after_reset(dut):
    """Status and log registers read their reset values, also after a reset that follows a logged error."""
    env = Env(dut)
    await env.reset()
    await check_status_reset(env, "power-on reset")

    # Log a header on each port, then reset
    await env.program(ctrl=ctrl_value(cfg.TRIG_OFF))
    await env.wait_normal()
    items = []
    for port in range(2):
        link = env.links[port]
        items.append(memwr_item(link, AREA + 0x100 * port, bytes(12), env.device_id(port), length=4))
    for port, item in enumerate(items):
        await wait_for(env, lambda i=item: i.eop_cycle is not None, 500, f"port {port} malformed write taken")
    await settle(env, 20)
    for port, item in enumerate(items):
        await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header,
                            what="before the second reset")
    await env.reset()
    await check_status_reset(env, "reset after a logged error")
    env.checker.final(minimum_checks=20)
