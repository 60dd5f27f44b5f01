# =============================================================================
# test_modes.py
# Run-time modes of a port at the top level
# =============================================================================

import cocotb

from model import config as cfg
from tb.env import BAR32, SYSTEM_MEMORY, Env
from tb.tlp import PcieId, is_mrd, is_mwr, make_mrd, make_mwr

from .cmp_modes import (
    ATTR_IDO, ATTR_RO, STATE_CONTAINED, STATE_NORMAL, AttributeCompleter, completion_list, completion_pieces, ctrl,
    memwr_list, memwr_pieces, mrd_list, mrd_pieces, wait_idle, wait_until,
)
from .cont_support import detach_scoreboard
from .err_support import memwr_item

SEEDS = {
    "mps_and_mrrs_splits": [1],
    "rcb_splits": [1],
    "mps_change_while_idle": [1],
    "relaxed_ordering": [1],
    "id_based_ordering": [1],
    "completion_timeout_values": [1],
    "trigger_modes_and_contained_responses": [1],
}

PORT = 0
OKAY, SLVERR = 0, 2


def random_bytes(env, length):
    return bytes(env.rng.getrandbits(8) for _ in range(length))


async def set_ctrl(env, value, port=PORT):
    await env.write_reg(cfg.port_base(port) + cfg.CTRL, value)


# =============================================================================
# MPS, MRRS and RCB
# =============================================================================
@cocotb.test()
async def mps_and_mrrs_splits(dut):
    env = Env(dut)
    await env.start(ctrl=ctrl())
    link = env.links[PORT]
    check = env.checker

    # One 512-byte write burst split at MPS-aligned addresses
    for mps in (128, 256):
        await wait_idle(env, PORT)
        await set_ctrl(env, ctrl(mps=mps))
        index = len(link.tx_log)
        offset = 0x1040
        await env.host.write(env.host_address(PORT, 0, offset), random_bytes(env, 512), awid=1)
        expected = memwr_pieces(BAR32[PORT] + offset, 512, mps)
        await wait_until(env, lambda: len(memwr_list(link, index)) >= len(expected), 2000, f"MemWr at MPS {mps}")
        check.equal(memwr_list(link, index), expected, f"MemWr split of a 512-byte burst at MPS {mps}")

    # One 1 KB read burst split at MRRS-aligned addresses
    base = 0x2040
    env.fill_bar(PORT, env.pcie_address(PORT, 0, base), random_bytes(env, 1024))
    for mrrs in (128, 256, 512):
        await wait_idle(env, PORT)
        await set_ctrl(env, ctrl(mrrs=mrrs))
        index = len(link.tx_log)
        result = await env.host.read(env.host_address(PORT, 0, base), 1024, arid=2)
        check.equal(int(result.resp), OKAY, f"read at MRRS {mrrs}")
        check.equal(mrd_list(link, index), mrd_pieces(BAR32[PORT] + base, 1024, mrrs),
                    f"MRd split of a 1 KB read at MRRS {mrrs}")
    await env.finish()


@cocotb.test()
async def rcb_splits(dut):
    """Device-read completions at every MPS and RCB, from an address off both boundaries."""
    env = Env(dut)
    await env.start(ctrl=ctrl())
    link = env.links[PORT]
    check = env.checker
    tag = 0
    for mps in (128, 256):
        for rcb in (64, 128):
            await wait_idle(env, PORT)
            await set_ctrl(env, ctrl(mps=mps, rcb=rcb))
            for start, length in ((0x1030, 600), (0x2000, 512), (0x3044, 100)):
                address = SYSTEM_MEMORY + 0x4000 * tag + start
                index = len(link.tx_log)
                link.send(make_mrd(address, length, env.device_id(PORT), tag))
                expected = completion_pieces(address, length, mps, rcb)
                await wait_until(env, lambda: len(completion_list(link, index)) >= len(expected), 3000,
                                 f"completions at MPS {mps} RCB {rcb}")
                check.equal(completion_list(link, index), expected,
                            f"completions (lower address, byte count, DWs) of {length} B at {address:#x}, "
                            f"MPS {mps} RCB {rcb}")
                tag += 1
    await env.finish()


@cocotb.test()
async def mps_change_while_idle(dut):
    env = Env(dut)
    await env.start(ctrl=ctrl(mps=128))
    link = env.links[PORT]
    check = env.checker
    offset = 0x3000

    index = len(link.tx_log)
    await env.host.write(env.host_address(PORT, 0, offset), random_bytes(env, 512), awid=1)
    await wait_until(env, lambda: len(memwr_list(link, index)) >= 4, 2000, "MemWr at MPS 128")
    check.equal(memwr_list(link, index), memwr_pieces(BAR32[PORT] + offset, 512, 128), "MemWr split at MPS 128")

    # Change while the port is idle, then traffic in both directions at MPS 256
    check.expect(await wait_idle(env, PORT), "port idle before the MPS change")
    await set_ctrl(env, ctrl(mps=256))
    index = len(link.tx_log)
    await env.host.write(env.host_address(PORT, 0, offset + 0x400), random_bytes(env, 512), awid=1)
    await wait_until(env, lambda: len(memwr_list(link, index)) >= 2, 2000, "MemWr at MPS 256")
    check.equal(memwr_list(link, index), memwr_pieces(BAR32[PORT] + offset + 0x400, 512, 256),
                "MemWr split after the change to MPS 256")

    write_address = SYSTEM_MEMORY + 0x8000
    payload = random_bytes(env, 256)
    link.send(make_mwr(write_address, payload, env.device_id(PORT)))
    await wait_until(env, lambda: env.memory.memory.read(write_address, 256) == payload, 2000,
                     "256-byte device MemWr accepted at MPS 256")

    read_address = SYSTEM_MEMORY + 0x9040
    index = len(link.tx_log)
    link.send(make_mrd(read_address, 512, env.device_id(PORT), 3))
    expected = completion_pieces(read_address, 512, 256, 64)
    await wait_until(env, lambda: len(completion_list(link, index)) >= len(expected), 3000, "completions at MPS 256")
    check.equal(completion_list(link, index), expected, "completions after the change to MPS 256")
    await env.finish()


# =============================================================================
# Relaxed and ID-based ordering
# =============================================================================
@cocotb.test()
async def relaxed_ordering(dut):
    env = Env(dut)
    check = env.checker
    link = env.links[PORT]
    for enabled in (False, True):
        what = f"RO_EN {int(enabled)}"
        link.set_credits(ph=2)
        await env.start(ctrl=ctrl(ro=enabled))

        # Downstream: an RO completion and a MemWr held by posted credits
        link.credit_hold = True
        index = len(link.tx_log)
        for number in range(3):
            await env.host.write(env.host_address(PORT, 0, 0x100 * number), random_bytes(env, 4), awid=1)
        await env.cycles(100)
        read_address = SYSTEM_MEMORY + 0x3000
        link.send(make_mrd(read_address, 64, env.device_id(PORT), 5, attr=ATTR_RO))
        await env.cycles(400)
        held_writes = len(memwr_list(link, index))
        check.equal(held_writes, 2, f"{what}: MemWr sent while posted credits are held")
        check.equal(len(completion_list(link, index)), 1 if enabled else 0,
                    f"{what}: RO completion sent past the held MemWr")
        link.credit_hold = False
        await wait_until(env, lambda: len(completion_list(link, index)) >= 1 and len(memwr_list(link, index)) >= 3,
                         2000, f"{what}: completion and the released MemWr")
        order = ["P" if is_mwr(record.tlp) else "C" for record in link.tx_log[index:]]
        check.equal("".join(order), "PPCP" if enabled else "PPPC", f"{what}: TX order of MemWr (P) and completion (C)")
        await env.quiesce()

        # Upstream: an RO completion of a host read and an earlier device write waiting for BRESP
        env.memory.b_delay = (500, 500)
        link.responder = AttributeCompleter(link, ATTR_RO)
        env.fill_bar(PORT, env.pcie_address(PORT, 0, 0x800), random_bytes(env, 8))
        writes = len(env.memory.writes)
        link.send(make_mwr(SYSTEM_MEMORY + 0x5000, random_bytes(env, 64), env.device_id(PORT)))
        await wait_until(env, lambda: len(env.memory.writes) > writes, 1000, f"{what}: device write on memory")
        record = env.memory.writes[writes]
        await env.host.read(env.host_address(PORT, 0, 0x800), 8, arid=3)
        r_cycle = env.host.monitor.r_log[-1]["present"]
        await wait_until(env, lambda: record.b_cycle is not None, 2000, f"{what}: device write BRESP")
        if enabled:
            check.expect(record.b_cycle is not None and r_cycle < record.b_cycle,
                         f"{what}: RO read data at {r_cycle} did not pass the write BRESP at {record.b_cycle}")
        else:
            check.expect(record.b_cycle is not None and r_cycle > record.b_cycle,
                         f"{what}: read data at {r_cycle} passed the write BRESP at {record.b_cycle}")
        link.responder = None
        env.memory.b_delay = (1, 1)
        await env.quiesce()
        env.scoreboard.final()
    await env.finish()


@cocotb.test()
async def id_based_ordering(dut):
    """A device MRd with IDO from another function waits for the write's BRESP only with IDO_EN clear."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    link = env.links[PORT]
    bus = env.endpoints[PORT].pcie_id.bus
    writer = int(PcieId(bus, 0, 1))
    reader = int(PcieId(bus, 0, 2))
    for enabled in (False, True):
        what = f"IDO_EN {int(enabled)}"
        await env.start(ctrl=ctrl(ido=enabled))
        env.memory.b_delay = (500, 500)
        writes = len(env.memory.writes)
        link.send(make_mwr(SYSTEM_MEMORY + 0x5000, random_bytes(env, 64), writer))
        await wait_until(env, lambda: len(env.memory.writes) > writes, 1000, f"{what}: device write on memory")
        record = env.memory.writes[writes]
        reads = len(env.memory.read_log)
        index = len(link.tx_log)
        address = SYSTEM_MEMORY + 0x6000
        link.send(make_mrd(address, 64, reader, 7, attr=ATTR_IDO))
        await wait_until(env, lambda: len(env.memory.read_log) > reads, 2000, f"{what}: AR of the device read")
        ar_cycle = env.memory.read_log[reads].ar_cycle
        await wait_until(env, lambda: record.b_cycle is not None, 2000, f"{what}: device write BRESP")
        if enabled:
            check.expect(ar_cycle < record.b_cycle, f"{what}: AR at {ar_cycle} waited for BRESP at {record.b_cycle}")
        else:
            check.expect(ar_cycle > record.b_cycle, f"{what}: AR at {ar_cycle} before BRESP at {record.b_cycle}")
        await wait_until(env, lambda: completion_list(link, index), 2000, f"{what}: completion")
        completions = [entry.tlp for entry in link.tx_log[index:] if not is_mwr(entry.tlp)]
        if completions:
            check.equal(bytes(completions[0].data), env.memory.memory.read(address, 64), f"{what}: completion data")
            check.equal(int(completions[0].attr), ATTR_IDO, f"{what}: completion attributes")
        env.memory.b_delay = (1, 1)
        await env.quiesce()
        status = await env.read_reg(cfg.port_base(PORT) + cfg.ERR_STATUS)
        check.equal(status, 0, f"{what}: ERR_STATUS")
    check.final()


# =============================================================================
# Completion timeout
# =============================================================================
@cocotb.test()
async def completion_timeout_values(dut):
    env = Env(dut)
    await env.start(ctrl=ctrl(trigger=cfg.TRIG_OFF))
    check = env.checker
    register = cfg.port_base(PORT) + cfg.CTO
    for written, expected in ((10, 50), (60000, 50000), (50000, 50000), (0, 50), (50, 50)):
        await env.write_reg(register, written)
        check.equal(await env.read_reg(register), expected, f"CTO written {written}")

    # A read to a hung device at 50 us
    link = env.links[PORT]
    link.hang = is_mrd
    index = len(link.tx_log)
    task = env.host.start_read(env.host_address(PORT, 0, 0x40), 8, arid=4)
    await wait_until(env, lambda: mrd_list(link, index), 200, "MRd of the timed-out read")
    queue = env.scoreboard.r_expect.get(4)
    if check.expect(bool(queue), "scoreboard holds the timed-out read"):
        queue[0].failed.add(0)
    result = await task
    check.equal(int(result.resp), SLVERR, "timed-out read response")
    sop = [record for record in link.tx_log[index:] if is_mrd(record.tlp)][0].sop_cycle
    waited = env.host.monitor.r_log[-1]["present"] - sop
    tick = 80
    check.expect(50 * tick <= waited <= 51 * tick + 16,
                 f"timed-out read answered {waited} cycles after its MRd, expected 4000 to 4080 plus the answer path")
    link.hang = None
    await env.finish(expect_errors=(1 << cfg.ERR_CPL_TIMEOUT, 0))


# =============================================================================
# Containment trigger and contained responses
# =============================================================================
@cocotb.test()
async def trigger_modes_and_contained_responses(dut):
    env = Env(dut)
    check = env.checker
    link = env.links[PORT]
    cases = (
        (cfg.TRIG_ANY_UNCOR, "poison", False, True),
        (cfg.TRIG_ANY_UNCOR, "poison", True, True),
        (cfg.TRIG_FATAL_ONLY, "poison", False, False),
        (cfg.TRIG_FATAL_ONLY, "malformed", True, True),
        (cfg.TRIG_OFF, "malformed", False, False),
        (cfg.TRIG_OFF, "poison", False, False),
    )
    names = {cfg.TRIG_ANY_UNCOR: "ANY_UNCOR", cfg.TRIG_FATAL_ONLY: "FATAL_ONLY", cfg.TRIG_OFF: "OFF"}
    for trigger, error, resp_ones, contained in cases:
        what = f"{names[trigger]} {error} RESP_ONES {int(resp_ones)}"
        await env.start(ctrl=ctrl(trigger=trigger, resp_ones=resp_ones))
        address = SYSTEM_MEMORY + 0x7000
        if error == "poison":
            link.send(make_mwr(address, random_bytes(env, 32), env.device_id(PORT), ep=True))
            bit = cfg.ERR_POISON
        else:
            memwr_item(link, address, random_bytes(env, 12), env.device_id(PORT), length=4)
            bit = cfg.ERR_MALFORMED
        await env.cycles(300)
        status = await env.read_reg(cfg.port_base(PORT) + cfg.STATUS)
        check.equal((status >> 2) & 3, STATE_CONTAINED if contained else STATE_NORMAL, f"{what}: port state")
        errors = await env.read_reg(cfg.port_base(PORT) + cfg.ERR_STATUS)
        check.equal(errors, 1 << bit, f"{what}: ERR_STATUS")
        if contained:
            env.model.port_normal[PORT] = False

        result = await env.host.read(env.host_address(PORT, 0, 0x200), 16, arid=5)
        response = await env.host.write(env.host_address(PORT, 0, 0x300), random_bytes(env, 16), awid=5)
        if contained and resp_ones:
            check.equal((int(result.resp), bytes(result.data)), (OKAY, b"\xFF" * 16), f"{what}: contained read")
            check.equal(int(response.resp), OKAY, f"{what}: contained write")
        elif contained:
            check.equal(int(result.resp), SLVERR, f"{what}: contained read")
            check.equal(int(response.resp), SLVERR, f"{what}: contained write")
        else:
            check.equal(int(result.resp), OKAY, f"{what}: read on the open port")
            check.equal(int(response.resp), OKAY, f"{what}: write on the open port")
        check.equal(env.memory.memory.read(address, 32).hex(), env.scoreboard.memory_mirror.read(address, 32).hex(),
                    f"{what}: memory under the faulty write")
        await env.quiesce()
    env.scoreboard.final()
    check.final()
