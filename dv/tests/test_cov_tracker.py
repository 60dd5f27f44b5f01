# =============================================================================
# test_cov_tracker.py
# Split completion counts and IDO completions past a fence
# =============================================================================

import cocotb
from cocotbext.pcie.core.tlp import TlpAttr

from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import PcieId

from .trk_support import (
    Completer, ReadBook, ctrl_value, detach_scoreboard, device_write, expect_errors, fill, settle, start,
    wait_for, wait_tasks,
)

SEEDS = {
    "eight_completions_per_read": [1],
    "ido_completion_passes_fenced": [1],
}

PORT = 0


# =============================================================================
# The most completions RCB 64 allows for one MRd
# =============================================================================
@cocotb.test()
async def eight_completions_per_read(dut):
    """512-byte MRds answered in 64-byte completions, eight per request, aligned and not."""
    env = Env(dut)
    detach_scoreboard(env)
    book = ReadBook(env)
    completer = Completer(env, PORT, rcb=64, mps=64)
    await start(env, ctrl_value(mrrs=512, rcb=64))
    link = env.links[PORT]
    check = env.checker
    for index, (offset, size) in enumerate(((0x4000, 512), (0x4800, 512), (0x5040, 448))):
        what = f"read of {size} bytes at {offset:#x}"
        fill(env, PORT, offset, size)
        first = len(link.rx_log)
        task = env.host.start_read(env.host_address(PORT, 0, offset), size, arid=index)
        await wait_tasks(env, [task], 3000, what)
        read = book.find(env.host_address(PORT, 0, offset))
        book.expect_model(read, what)
        completions = [item for item in link.rx_log[first:] if item.tlp.fmt_type.name.startswith("CPL")]
        expected = (size + (offset % 64) + 63) // 64
        check.equal(len(completions), expected, f"{what}: completions on RX")
        await settle(env, 20)
    await expect_errors(env, PORT, 0, "eight completions")
    check.final()


# =============================================================================
# IDO completion released ahead of an older fenced one
# =============================================================================
@cocotb.test()
async def ido_completion_passes_fenced(dut):
    """IDO on: a plain completion waits for a device write; a later IDO completion from another function does not."""
    env = Env(dut)
    detach_scoreboard(env)
    book = ReadBook(env)
    completer = Completer(env, PORT, rcb=64, mps=64)
    completer.hold = True
    await start(env, ctrl_value(ido=True))
    env.memory.b_delay = (400, 400)
    link = env.links[PORT]
    check = env.checker
    bus = env.endpoints[PORT].pcie_id.bus
    ido = int(TlpAttr.IDO)

    offsets = (0x2000, 0x3000)
    tasks = []
    for index, offset in enumerate(offsets):
        fill(env, PORT, offset, 64)
        tasks.append(env.host.start_read(env.host_address(PORT, 0, offset), 64, arid=index + 1))
    await wait_for(env, lambda: len(completer.held) >= 2, 1000, "two MRds held")
    plain_mrd = completer.take(env.pcie_address(PORT, 0, offsets[0]))
    ido_mrd = completer.take(env.pcie_address(PORT, 0, offsets[1]))

    address = SYSTEM_MEMORY + 0x30000
    device_write(env, PORT, address, 32, function=0)
    plain = completer.completions(plain_mrd, attrs=(0,))
    fast = completer.completions(ido_mrd, attrs=(ido,))
    items = []
    for cpl in plain:
        cpl.completer_id = PcieId(bus, 0, 0)
        items.append(link.send(cpl))
    for cpl in fast:
        cpl.completer_id = PcieId(bus, 0, 1)
        items.append(link.send(cpl))
    await wait_tasks(env, tasks, 3000, "both reads")

    records = [record for record in env.memory.writes if record.address == address]
    await wait_for(env, lambda: records and records[-1].b_cycle is not None, 1000, "BRESP of the device write")
    plain_read = book.find(env.host_address(PORT, 0, offsets[0]))
    fast_read = book.find(env.host_address(PORT, 0, offsets[1]))
    book.expect_model(plain_read, "plain completion")
    book.expect_model(fast_read, "IDO completion")
    if records and records[-1].b_cycle is not None and plain_read.done:
        b_cycle = records[-1].b_cycle
        check.expect(all(item.eop_cycle is not None and item.eop_cycle < b_cycle for item in items),
                     "both completions in before the BRESP")
        check.expect(plain_read.first_present > b_cycle,
                     f"plain completion: first R beat at {plain_read.first_present}, BRESP at {b_cycle}")
    await settle(env, 20)
    await expect_errors(env, PORT, 0, "IDO completion")
    check.final()
