# =============================================================================
# test_dma_corners.py
# Device reads at the top of memory and across a link down
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import now
from tb.env import Env
from tb.tlp import is_cpl, make_mrd

from .err_support import ctrl_value

SEEDS = {
    "read_below_top_control": [1],
    "read_at_top_split_by_mps": [1],
    "read_at_top_two_regions": [1],
    "read_at_top_then_two_reads": [1],
    "read_then_link_down_fast_relink": [1],
    "read_then_link_down_control": [1],
}

TOP_40 = 1 << 40
PAGE_BELOW_TOP = TOP_40 - 0x1000
LATER_READ = 0x00_2000_0000
OTHER_READ = 0x00_2001_0000
OLD_LINK_READ = 0x00_2004_0000
RCB_BYTES = 64
ANSWER_CYCLES = 3000


# =============================================================================
# Helpers
# =============================================================================
def expected_split(address, length, mps):
    """Completion sizes in bytes, each ending at the last RCB boundary within MPS or at the end."""
    sizes = []
    current = address
    end = address + length
    while current < end:
        stop = min(end, ((current + mps) // RCB_BYTES) * RCB_BYTES)
        sizes.append(stop - current)
        current = stop
    return sizes


async def device_read(env, port, address, length, mps, tag):
    """Send one aligned MRd and check its completions against the split rule and memory."""
    check = env.checker
    link = env.links[port]
    first = len(link.tx_log)
    link.send(make_mrd(address, length, env.device_id(port), tag))

    start = now()
    while now() - start < ANSWER_CYCLES:
        sent = sum(len(record.tlp.data) for record in link.tx_log[first:] if is_cpl(record.tlp))
        if sent >= length:
            break
        await env.cycles(10)
    await env.cycles(100)

    completions = [record.tlp for record in link.tx_log[first:] if is_cpl(record.tlp)]
    sizes = expected_split(address, length, mps)
    what = f"MRd {length} B at {address:#x}, MPS {mps}"
    check.equal([4 * int(cpl.length) for cpl in completions], sizes, f"{what}: completion sizes in bytes")
    check.expect(all(4 * int(cpl.length) <= mps for cpl in completions), f"{what}: no completion above MPS")

    remaining = length
    byte_counts = []
    for size in sizes:
        byte_counts.append(remaining)
        remaining -= size
    check.equal([int(cpl.byte_count) for cpl in completions], byte_counts, f"{what}: byte counts")

    payload = b"".join(bytes(cpl.data) for cpl in completions)
    check.equal(payload.hex(), env.memory.memory.read(address, length).hex(), f"{what}: completion data")
    check.expect(now() - start < ANSWER_CYCLES, f"{what}: answered within {ANSWER_CYCLES} cycles")


async def run_reads(env, address, mps256):
    """A read of two MPS at address, then a 64-byte read elsewhere on the same port."""
    ctrl = ctrl_value(mps256=mps256)
    mps = 256 if mps256 else 128
    await env.start(ctrl=(ctrl, ctrl))
    await device_read(env, 0, address, 2 * mps, mps, tag=5)
    await device_read(env, 0, LATER_READ, 64, mps, tag=6)


# =============================================================================
# Cases
# =============================================================================
@cocotb.test()
async def read_below_top_control(dut):
    """The reads of the two cases below, one page lower, at MPS 128 and 256."""
    env = Env(dut)
    await run_reads(env, PAGE_BELOW_TOP - 0x100, mps256=False)
    await run_reads(env, PAGE_BELOW_TOP - 0x200, mps256=True)
    env.checker.final(minimum_checks=20)


@cocotb.test()
async def read_at_top_split_by_mps(dut):
    """A 256-byte read whose last byte is at 2^40 - 1 is split in two at MPS 128."""
    env = Env(dut)
    await run_reads(env, TOP_40 - 0x100, mps256=False)
    env.checker.final(minimum_checks=10)


@cocotb.test()
async def read_at_top_two_regions(dut):
    """A 512-byte read whose last byte is at 2^40 - 1 is split in two at MPS 256, and a later read is answered."""
    env = Env(dut)
    await run_reads(env, TOP_40 - 0x200, mps256=True)
    env.checker.final(minimum_checks=10)


@cocotb.test()
async def read_at_top_then_two_reads(dut):
    """Two 64-byte reads behind a 512-byte read at the top each get their own memory data."""
    env = Env(dut)
    check = env.checker
    ctrl = ctrl_value(mps256=True)
    await env.start(ctrl=(ctrl, ctrl))
    link = env.links[0]
    rid = env.device_id(0)
    first = len(link.tx_log)

    # The completions are judged here, so the device function never sees a malformed one
    async def take_completion(tlp):
        return is_cpl(tlp)

    link.responder = take_completion

    link.send(make_mrd(TOP_40 - 0x200, 512, rid, 5))
    await env.cycles(300)
    link.send(make_mrd(LATER_READ, 64, rid, 6))
    link.send(make_mrd(OTHER_READ, 64, rid, 7))
    await env.cycles(ANSWER_CYCLES)

    completions = [record.tlp for record in link.tx_log[first:] if is_cpl(record.tlp)]
    for tag, address, length in ((5, TOP_40 - 0x200, 512), (6, LATER_READ, 64), (7, OTHER_READ, 64)):
        mine = [cpl for cpl in completions if int(cpl.tag) == tag]
        payload = b"".join(bytes(cpl.data) for cpl in mine)
        what = f"MRd tag {tag}, {length} B at {address:#x}"
        check.equal(sum(4 * int(cpl.length) for cpl in mine), length, f"{what}: DWs announced in the headers")
        check.equal(payload.hex(), env.memory.memory.read(address, length).hex(), f"{what}: completion data")
    check.final(minimum_checks=6)


async def read_then_link_down(dut, train_delay):
    """A 4 KB read whose last beat meets a link down reaches no memory after the link returns."""
    env = Env(dut)
    check = env.checker
    ctrl = ctrl_value(cfg.TRIG_OFF)
    await env.start(ctrl=(ctrl, ctrl))
    link = env.links[0]
    link.train_delay = train_delay

    # The link falls in the cycle after the MRd's last beat is taken
    def drop_link(item):
        if int(getattr(item.tlp, "tag", -1)) == 9:
            link.forced_down = 3

    link.rx_listeners.append(drop_link)
    link.send(make_mrd(OLD_LINK_READ, 4096, env.device_id(0), 9))
    start = now()
    while not link.down_cycles and now() - start < ANSWER_CYCLES:
        await env.cycles(1)
    check.expect(bool(link.down_cycles), "link went down after the MRd")
    await env.cycles(500)

    status = await env.read_reg(cfg.port_base(0) + cfg.STATUS)
    check.equal((status >> 2) & 3, 1, "port 0 NORMAL again after the link returned")
    down = link.down_cycles[-1]
    up = [cycle for cycle in link.up_cycles if cycle > down]
    check.expect(bool(up), "dl_up rose again")
    stale = [record for record in env.memory.read_log
             if OLD_LINK_READ <= record.address < OLD_LINK_READ + 4096 and record.present > down]
    env.log.info("link down at %d, up at %s, reads of the old MRd after the fall: %s", down, up[:1],
                 [(record.present, hex(record.address)) for record in stale])
    check.equal(len(stale), 0, "memory reads of the old link's MRd after its link went down")
    check.final(minimum_checks=4)


@cocotb.test()
async def read_then_link_down_fast_relink(dut):
    """The link model trains again one cycle after link_disable falls."""
    await read_then_link_down(dut, train_delay=1)


@cocotb.test()
async def read_then_link_down_control(dut):
    """The same with the link model's usual training time."""
    await read_then_link_down(dut, train_delay=12)
