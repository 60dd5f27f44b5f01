# =============================================================================
# test_survivors.py
# Message routing, release order, read retirement, buffer reuse
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import now
from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import MSG_ASSERT_INTA, MSG_DEASSERT_INTA, MSG_ERR_COR, MSG_ERR_FATAL, MSG_ERR_NONFATAL, make_mwr

from .cont_support import HeldCompleter, detach_scoreboard, fill_region, settle
from .err_support import (
    STATUS_RELEASE_PENDING, clear_errors, ctrl_value, expect_errors, memwr_item, port_status, wait_for,
)
from .fence_support import IntxWatch
from .sv_support import ERROR_ROUTE, ROUTE_BROADCAST, ROUTE_BY_ID, ReleaseBench, message, send_and_settle

SEEDS = {
    "message_routing": [1],
    "release_order": [1],
    "read_retire_patterns": [1, 2],
    "posted_buffer_reuse": [1],
}

AREA = 0x00_2000_0000 + 0x100000
ERROR_MESSAGES = (
    ("ERR_COR", MSG_ERR_COR, cfg.ERR_MSG_COR),
    ("ERR_NONFATAL", MSG_ERR_NONFATAL, cfg.ERR_MSG_NONFATAL),
    ("ERR_FATAL", MSG_ERR_FATAL, cfg.ERR_MSG_FATAL),
)


# =============================================================================
# INTx and error messages with Local and other routing
# =============================================================================
@cocotb.test()
async def message_routing(dut):
    """Local INTx and error messages act; the same messages routed otherwise are malformed."""
    env = Env(dut)
    detach_scoreboard(env)
    watch = IntxWatch(env)
    check = env.checker
    await env.reset()
    await env.program(ctrl=ctrl_value(cfg.TRIG_OFF))
    await env.wait_normal()

    for port in range(2):
        # Local routing
        tlp, _ = message(env, port, MSG_ASSERT_INTA)
        await send_and_settle(env, port, tlp)
        check.equal(watch.level(port), 0b0001, f"port {port}: Assert_INTA Local")
        await expect_errors(env, port, [], what=f"port {port} Assert_INTA Local")
        for name, code, bit in ERROR_MESSAGES:
            tlp, header = message(env, port, code, ERROR_ROUTE)
            await send_and_settle(env, port, tlp)
            await expect_errors(env, port, [bit], log_bit=bit, header=header, what=f"{name} Local")
            await clear_errors(env, port)
            check.equal(watch.level(port), 0b0001, f"port {port}: INTA level after {name} Local")
        tlp, _ = message(env, port, MSG_DEASSERT_INTA)
        await send_and_settle(env, port, tlp)
        check.equal(watch.level(port), 0, f"port {port}: Deassert_INTA Local")

        # Routed by ID or broadcast
        for routing, label in ((ROUTE_BY_ID, "by ID"), (ROUTE_BROADCAST, "broadcast")):
            tlp, header = message(env, port, MSG_ASSERT_INTA, routing)
            mark = now()
            await send_and_settle(env, port, tlp)
            check.equal(watch.changes(port, mark), [], f"port {port}: INTx change on Assert_INTA {label}")
            await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=header,
                                what=f"Assert_INTA {label}")
            await clear_errors(env, port)

            # A misrouted Deassert leaves an asserted pin alone
            tlp, _ = message(env, port, MSG_ASSERT_INTA + 1)
            await send_and_settle(env, port, tlp)
            check.equal(watch.level(port), 0b0010, f"port {port}: Assert_INTB Local before {label}")
            tlp, header = message(env, port, MSG_DEASSERT_INTA + 1, routing)
            await send_and_settle(env, port, tlp)
            check.equal(watch.level(port), 0b0010, f"port {port}: INTB after Deassert_INTB {label}")
            await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=header,
                                what=f"Deassert_INTB {label}")
            await clear_errors(env, port)
            tlp, _ = message(env, port, MSG_DEASSERT_INTA + 1)
            await send_and_settle(env, port, tlp)
            check.equal(watch.level(port), 0, f"port {port}: Deassert_INTB Local after {label}")

            for name, code, _bit in ERROR_MESSAGES:
                tlp, header = message(env, port, code, routing)
                await send_and_settle(env, port, tlp)
                await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=header,
                                    what=f"{name} {label}")
                await clear_errors(env, port)
        await expect_errors(env, 1 - port, [], what=f"other port after port {port} messages")
    env.checker.final(minimum_checks=100)


# =============================================================================
# Release after containment in both orders
# =============================================================================
async def contain(bench, what):
    """Malformed MemWr on port 0 with dl_up held high; returns the link_disable rise cycle."""
    env = bench.env
    bench.script.mode = "up"
    await clear_errors(env, 0)
    item = memwr_item(env.links[0], AREA, bytes(12), env.device_id(0), length=4)
    await wait_for(env, bench.link_disable, 2000, f"{what}: link_disable rises")
    await expect_errors(env, 0, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header, what=what)
    env.model.port_normal[0] = False
    return now()


async def read_back(bench, offset, what):
    env = bench.env
    data = fill_region(env, 0, 0, offset, 64)
    result = await env.host.read(env.host_address(0, 0, offset), 64, arid=3)
    env.checker.equal((bytes(result.data), int(result.resp)), (data, 0), f"{what}: read after the port returned")


@cocotb.test()
async def release_order(dut):
    """link_disable falls only once dl_up was seen low, drained and released, in either order."""
    env = Env(dut)
    bench = ReleaseBench(env)
    check = env.checker
    await bench.start()

    # Release first, dl_up high for long: held until dl_up falls
    what = "release before dl_up low"
    await contain(bench, what)
    await settle(env, 800)
    check.equal(bench.link_disable(), 1, f"{what}: link_disable after the drain")
    await bench.release()
    status = await port_status(env, 0)
    check.equal(status & STATUS_RELEASE_PENDING, STATUS_RELEASE_PENDING, f"{what}: release pending")
    await settle(env, 1500)
    check.equal((bench.dl_up(), bench.link_disable()), (1, 1), f"{what}: dl_up and link_disable before dl_up low")
    bench.script.mode = "down"
    low = now()
    await wait_for(env, lambda: not bench.link_disable(), 200, f"{what}: link_disable falls after dl_up low")
    check.expect(now() >= low, f"{what}: link_disable fell at {now()} after dl_up fell at {low}")
    await bench.come_up(what)
    await read_back(bench, 0x1000, what)

    # dl_up low and back up while contained, then the release: falls with dl_up high
    what = "dl_up low before release"
    await contain(bench, what)
    await settle(env, 100)
    bench.script.mode = "down"
    await settle(env, 8)
    bench.script.mode = "up"
    await settle(env, 1500)
    check.equal((bench.dl_up(), bench.link_disable()), (1, 1), f"{what}: dl_up and link_disable before release")
    status = await port_status(env, 0)
    check.equal(status & STATUS_RELEASE_PENDING, 0, f"{what}: no release pending yet")
    await bench.release()
    await wait_for(env, lambda: not bench.link_disable(), 200, f"{what}: link_disable falls after the release")
    check.equal(bench.dl_up(), 1, f"{what}: dl_up still high when link_disable fell")
    await bench.come_up(what)
    await read_back(bench, 0x2000, what)

    # dl_up low and back up during a long memory drain, release early: falls when the drain ends
    what = "dl_up low during the drain"
    env.memory.b_delay = (1200, 1200)
    written = len(env.memory.w_cycles)
    for index in range(4):
        env.links[0].send(make_mwr(AREA + 0x8000 + 0x100 * index, bytes(64), env.device_id(0)))
    await wait_for(env, lambda: len(env.memory.w_cycles) > written, 2000, f"{what}: writes on the memory port")
    await contain(bench, what)
    await bench.release()
    bench.script.mode = "down"
    await settle(env, 8)
    bench.script.mode = "up"
    await wait_for(env, lambda: not bench.link_disable(), 4000, f"{what}: link_disable falls after the drain")
    check.equal(bench.dl_up(), 1, f"{what}: dl_up still high when link_disable fell")
    env.memory.b_delay = (1, 1)
    await bench.come_up(what)
    await read_back(bench, 0x3000, what)
    check.equal(int(dut.pcie1_link_disable.value), 0, "port 1 link_disable")
    env.checker.final(minimum_checks=20)


# =============================================================================
# Reads of different lengths retiring back to back
# =============================================================================
class ReadSet:
    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.tasks = []

    def issue(self, offset, length, arid):
        env = self.env
        data = fill_region(env, self.port, 0, offset, length)
        task = env.host.start_read(env.host_address(self.port, 0, offset), length, arid=arid)
        self.tasks.append((task, data, offset, length))
        return task

    def check(self, what):
        for task, data, offset, length in self.tasks:
            result = task.result()
            self.env.checker.equal((bytes(result.data), int(result.resp)), (data, 0),
                                   f"{what}: port {self.port} read of {length} bytes at {offset:#x}")
        self.tasks = []

    def done(self):
        return all(task.done() for task, *_ in self.tasks)


async def serve(env, completer, reads, what, timeout=20000):
    """Answers held MRds in random subsets and orders until every read of the set returned."""
    rng = env.rng
    start = now()
    while not reads.done():
        assert now() - start < timeout, f"{what}: reads did not return"
        await settle(env, rng.randint(1, 25))
        if completer.held:
            picked = rng.sample(completer.held, rng.randint(1, len(completer.held)))
            for tlp in picked:
                completer.held.remove(tlp)
                completer.answer(tlp)


@cocotb.test()
async def read_retire_patterns(dut):
    """Short reads finishing under long ones, a full read table, and completions out of tag order."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    rng = env.rng
    completers = []
    for link in env.links:
        completer = HeldCompleter(link, rcb=64, mps=128)
        link.responder = completer
        completers.append(completer)
    await env.start()
    sets = [ReadSet(env, port) for port in range(2)]
    port = 0
    completer = completers[port]
    reads = sets[port]

    # Short read completes while the long one before it is still streaming
    for split in (0, 1, 2, 4):
        long_read = reads.issue(0x1000, 256, arid=1)
        reads.issue(0x2000, 8, arid=2)
        await wait_for(env, lambda: len(completer.held) == 2, 500, "long and short MRd")
        long_tlp, short_tlp = completer.held
        completer.held.clear()
        long_cpls = completer.completions(long_tlp)
        for cpl in long_cpls[:split]:
            env.links[port].send(cpl)
        completer.answer(short_tlp)
        await settle(env, 30)
        for cpl in long_cpls[split:]:
            env.links[port].send(cpl)
            await settle(env, rng.randint(0, 6))
        await wait_for(env, lambda: reads.done(), 2000, f"long then short, {split} completions first")
        check.expect(long_read.done(), "long read returned")
        reads.check(f"long then short, {split} completions first")

    # Full read table: 16 reads held, more waiting, answered in reverse then at random
    for round_index in range(3):
        what = f"full table round {round_index}"
        for index in range(16 + 6):
            length = rng.choice((40, 48)) if index % 8 == 0 else rng.choice((8, 16))
            reads.issue(0x4000 + 0x100 * index, length, arid=index % 8)
        await wait_for(env, lambda: len(completer.held) >= 16, 2000, f"{what}: 16 MRds")
        await settle(env, 100)
        check.equal(len(completer.held), 16, f"{what}: MRds in flight with a full table")
        held = list(completer.held)
        completer.held.clear()
        order = list(reversed(held)) if round_index == 0 else rng.sample(held, len(held))
        for tlp in order:
            completer.answer(tlp)
            await settle(env, rng.randint(0, 3))
        await serve(env, completer, reads, what)
        reads.check(what)

    # Mixed lengths on both ports, completions in random order across tags
    for round_index in range(4):
        what = f"mixed round {round_index}"
        for index in range(30):
            target = rng.randrange(2)
            length = rng.choice((4, 8, 24, 40, 64, 128, 200, 256, 448))
            offset = 0x8000 + 0x200 * index + rng.randrange(0, 16) * 4
            sets[target].issue(offset, length, arid=rng.randrange(16))
        tasks = [cocotb.start_soon(serve(env, completers[target], sets[target], what)) for target in range(2)]
        for task in tasks:
            await task
        for target in range(2):
            sets[target].check(what)
    for target in range(2):
        await expect_errors(env, target, [], what="after the reads")
    env.checker.final(minimum_checks=200)


# =============================================================================
# Posted RX buffers of both ports refilled under a slow W channel
# =============================================================================
@cocotb.test()
async def posted_buffer_reuse(dut):
    """Both posted buffers stay full behind a slow W channel; every payload reaches memory intact."""
    env = Env(dut)
    rng = env.rng
    env.memory.w_pacer.busy = 0.75
    env.memory.w_pacer.burst = 6
    env.memory.b_delay = (1, 40)
    await env.start(ctrl=(0x5, 0x5))

    # Same sizes on both ports, so that their ring entries advance in step
    for index in range(48):
        length = 64 if index % 4 else rng.choice((8, 24, 40))
        for port in range(2):
            address = SYSTEM_MEMORY + 0x40000 * (port + 1) + 0x100 * index
            data = bytes(rng.getrandbits(8) for _ in range(4 * length))
            env.links[port].send(make_mwr(address, data, env.device_id(port)))
    await env.finish()
