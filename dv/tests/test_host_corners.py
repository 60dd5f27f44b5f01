# =============================================================================
# test_host_corners.py
# Owed-beat cap, writes across a relink, short bursts on R
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import TlpType

from model import config as cfg
from tb.common import now
from tb.env import ECAM_HOST, Env

from .cont_support import HeldCompleter, detach_scoreboard, fill_region, join, settle, split_completions
from .err_support import DECERR, OKAY, SLVERR, PinMonitor, ctrl_value, wait_for

SEEDS = {
    "owed_cap_two_longest_reads": [1],
    "write_data_after_relink": [1],
    "short_burst_keeps_channel": [1],
    "host_stall_after_timeout_lowered": [1],
}

LOCAL_ADDRESS = 0x30_0000_0000


# =============================================================================
# Setup
# =============================================================================
class Bench:
    def __init__(self, dut):
        self.env = Env(dut)
        detach_scoreboard(self.env)
        self.completers = []
        for link in self.env.links:
            completer = HeldCompleter(link, rcb=64, mps=128)
            link.responder = completer
            self.completers.append(completer)
        self.check = self.env.checker

    async def start(self, ctrl):
        env = self.env
        await env.reset()
        await env.program(ctrl=ctrl)
        await env.wait_normal()

    def read(self, port, offset, size, arid):
        env = self.env
        data = fill_region(env, port, 0, offset, size)
        task = env.host.start_read(env.host_address(port, 0, offset), size, arid=arid)
        return task, data


def port_ars(env, port):
    low, high = (0x01_0000_0000, 0x01_1000_0000) if port == 0 else (0x02_0000_0000, 0x02_1000_0000)
    return [entry for entry in env.host.monitor.ar_log if low <= entry["addr"] < high]


# =============================================================================
# Owed-beat cap with two reads of 256 beats
# =============================================================================
@cocotb.test()
async def owed_cap_two_longest_reads(dut):
    """A second 256-beat read to a port that still owes 256 beats waits until the port owes nothing."""
    bench = Bench(dut)
    env = bench.env
    await bench.start(ctrl=(ctrl_value(cfg.TRIG_OFF), ctrl_value(cfg.TRIG_OFF)))
    completer = bench.completers[0]

    # First read of 256 beats, held at the device, so the port owes 256 beats
    first, first_data = bench.read(0, 0x1000, 2048, arid=1)
    await wait_for(env, lambda: len(completer.held) >= 4, 2000, "MRds of the first read")
    await settle(env, 20)
    bench.check.equal(len(port_ars(env, 0)), 1, "AR handshakes on port 0 after the first read")

    # Second read of 256 beats while none of the first has left, then a short one
    second, second_data = bench.read(0, 0x2000, 2048, arid=2)
    await settle(env, 100)
    third, third_data = bench.read(0, 0x5000, 64, arid=3)
    await settle(env, 100)
    taken = port_ars(env, 0)
    env.log.info("port 0 ARs taken at %s, MRds held %d", [entry["cycle"] for entry in taken],
                 len(completer.held))
    # The waiting AR may sit in the AR input register, and the short read behind
    # it stays on the channel, so at most two handshakes and no MRd of either
    bench.check.expect(len(taken) <= 2, f"AR handshakes on port 0 while 256 beats are owed: {len(taken)}")
    bench.check.equal(len(completer.held), 4, "MRds sent while 256 beats are owed")

    # The short read is answered first, then the long ones in order
    completer.hold = False
    answered = set()
    deadline = now() + 20000
    while not (first.done() and second.done() and third.done()) and now() < deadline:
        for tlp in sorted(completer.held, key=lambda tlp: tlp.address != env.pcie_address(0, 0, 0x5000)):
            if id(tlp) not in answered:
                answered.add(id(tlp))
                for cpl in completer.completions(tlp):
                    env.links[0].send(cpl)
        await settle(env, 10)
    await join(env, [first, second, third], 1000, "the three reads answered")
    for task, data, name in ((first, first_data, "first"), (second, second_data, "second"),
                             (third, third_data, "short")):
        if task.done():
            result = task.result()
            bench.check.equal(int(result.resp), 0, f"response of the {name} read")
            bench.check.expect(bytes(result.data) == data,
                               f"data of the {name} read: first difference at byte "
                               f"{next((i for i, (a, b) in enumerate(zip(result.data, data)) if a != b), None)}")
    if first.done() and third.done():
        env.log.info("first read bytes 0 to 63 hold the short read's data: %s, short read holds the first read's "
                     "bytes 0 to 63: %s", bytes(first.result().data[:64]) == third_data,
                     bytes(third.result().data) == first_data[:64])
        seen = bytes(first.result().data)
        wrong = [block for block in range(0, 2048, 16) if seen[block:block + 16] != first_data[block:block + 16]]
        env.log.info("first read, 16-byte blocks with wrong data at offsets %s", wrong)
    env.checker.final(minimum_checks=6)


# =============================================================================
# Write data that arrives after a link down and relink
# =============================================================================
@cocotb.test()
async def write_data_after_relink(dut):
    """AW taken before a link down, W after the relink: SLVERR and never sent; writes on the new link go out once."""
    bench = Bench(dut)
    env = bench.env
    await bench.start(ctrl=(ctrl_value(cfg.TRIG_OFF), ctrl_value(cfg.TRIG_OFF)))
    bench.completers[0].hold = False
    link = env.links[0]
    writer = env.host.axi.write_if

    # Both AWs are taken, their W beats held back by the host
    writer.w_channel.pause = True
    payload = bytes(range(0x40, 0x80))
    config_write = env.host.start_write(ECAM_HOST | (1 << 20) | 0x3C, bytes([0x5A, 0, 0, 0]), awid=4, size=2)
    await settle(env, 5)
    memory_write = env.host.start_write(env.host_address(0, 0, 0x3000), payload, awid=3)
    await wait_for(env, lambda: len(env.host.monitor.aw_log) >= 2, 500, "both AWs taken")

    # Surprise link down and relink, the port comes back on its own under trigger OFF
    link.forced_down = 20
    await wait_for(env, lambda: not int(dut.pcie0_dl_up.value), 200, "dl_up low")
    epoch = link.epoch
    await wait_for(env, lambda: link.epoch > epoch, 5000, "relink")
    await env.wait_normal(ports=(0,), timeout=5000)
    relinked = now()
    sent_before = len(link.tx_log)

    # W data now
    writer.w_channel.pause = False
    await join(env, [memory_write, config_write], 3000, "both writes answered")
    await settle(env, 300)

    if memory_write.done() and config_write.done():
        bench.check.equal(int(memory_write.result().resp), SLVERR, "B of the memory write cut by the link down")
        bench.check.equal(int(config_write.result().resp), SLVERR, "B of the configuration write cut by the link down")
    late = [record for record in link.tx_log[sent_before:]
            if record.tlp.fmt_type in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64, TlpType.CFG_WRITE_0)]
    monitor = env.host.monitor
    env.log.info("AW at %s, W at %s, B at %s, dl_up falls at %s and rises at %s, NORMAL seen at %s",
                 [entry["cycle"] for entry in monitor.aw_log], [entry["cycle"] for entry in monitor.w_log],
                 [(entry["cycle"], entry["resp"]) for entry in monitor.b_log], link.down_cycles, link.up_cycles,
                 relinked)
    for record in late:
        env.log.info("TLP after relink at cycle %d: %s", record.sop_cycle, record.tlp)
    bench.check.equal(len(late), 0, f"writes of the cut requests sent on the new link after cycle {relinked}")

    # Writes taken on the new link are sent once each and answered OKAY
    sent_before = len(link.tx_log)
    fresh_payload = bytes(range(0x90, 0xD0))
    fresh_config = env.host.start_write(ECAM_HOST | (1 << 20) | 0x3C, bytes([0xA5, 0, 0, 0]), awid=4, size=2)
    fresh_memory = env.host.start_write(env.host_address(0, 0, 0x3000), fresh_payload, awid=3)
    await join(env, [fresh_config, fresh_memory], 3000, "both writes on the new link answered")
    await settle(env, 300)
    if fresh_config.done() and fresh_memory.done():
        bench.check.equal(int(fresh_config.result().resp), OKAY, "B of the configuration write on the new link")
        bench.check.equal(int(fresh_memory.result().resp), OKAY, "B of the memory write on the new link")
    fresh = link.tx_log[sent_before:]
    configs = [record.tlp for record in fresh if record.tlp.fmt_type == TlpType.CFG_WRITE_0]
    memories = [record.tlp for record in fresh if record.tlp.fmt_type in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)]
    bench.check.equal([bytes(tlp.get_data()) for tlp in configs], [bytes([0xA5, 0, 0, 0])],
                      "CfgWr0 data sent on the new link")
    bench.check.equal([(tlp.address, bytes(tlp.get_data())) for tlp in memories],
                      [(env.pcie_address(0, 0, 0x3000), fresh_payload)], "MemWr sent on the new link")
    env.checker.final(minimum_checks=7)


# =============================================================================
# A two-beat burst answered by two completions
# =============================================================================
@cocotb.test()
async def short_burst_keeps_channel(dut):
    """A two-beat read split at the RCB keeps R from its first beat to RLAST while a local answer waits."""
    bench = Bench(dut)
    env = bench.env
    await bench.start(ctrl=(ctrl_value(cfg.TRIG_OFF), ctrl_value(cfg.TRIG_OFF)))
    completer = bench.completers[0]
    monitor = env.host.monitor

    # 16 bytes at 0x38 cross the 64-byte RCB boundary at 0x40
    read, data = bench.read(0, 0x38, 16, arid=7)
    await wait_for(env, lambda: len(completer.held) >= 1, 2000, "MRd of the two-beat read")
    cpls = split_completions(env.links[0], completer.held[0], rcb=64, mps=8)
    bench.check.equal(len(cpls), 2, "completions of the two-beat read")
    env.links[0].send(cpls[0])
    await settle(env, 40)

    # A local answer arrives while the second completion is still at the device
    local = env.host.start_read(LOCAL_ADDRESS, 8, arid=9)
    await settle(env, 60)
    bench.check.expect(local.done(), "local answer not held behind the two-beat read that waits for its second line")
    env.links[0].send(cpls[1])
    await join(env, [read, local], 2000, "both reads answered")

    order = [(entry["cycle"], entry["id"], entry["last"]) for entry in monitor.r_log if entry["id"] in (7, 9)]
    env.log.info("R beats (cycle, id, last): %s", order)
    ids = [item[1] for item in order]
    first = ids.index(7) if 7 in ids else None
    last = max(index for index, item in enumerate(order) if item[1] == 7) if 7 in ids else None
    inside = [item for item in order[first:last + 1] if item[1] != 7] if first is not None else []
    bench.check.equal(inside, [], "beats of other reads between the first beat and RLAST of the two-beat read")
    if read.done() and local.done():
        bench.check.equal(bytes(read.result().data), data, "data of the two-beat read")
        bench.check.equal(int(local.result().resp), DECERR, "response of the local read")
    env.checker.final(minimum_checks=3)


# =============================================================================
# Timeout period lowered below the time already waited
# =============================================================================
@cocotb.test()
async def host_stall_after_timeout_lowered(dut):
    """W held for 100 ticks under a 1 ms period, then CTO set to 50 us: host stall at the next tick."""
    bench = Bench(dut)
    env = bench.env
    pins = PinMonitor(env)
    link = env.links[0]
    link.set_credits(ph=1, pd=8)
    link.credit_delay = (1 << 24, 1 << 24)
    await env.reset()
    await env.program(ctrl=(ctrl_value(cfg.TRIG_FATAL_ONLY), ctrl_value(cfg.TRIG_OFF)), cto=1000)
    await env.wait_normal(ports=(0, 1))
    waits = []

    async def w_waits():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axi_wvalid.value) and not int(dut.s_axi_wready.value):
                waits.append(now())

    cocotb.start_soon(w_waits())
    data = bytes(env.rng.getrandbits(8) for _ in range(2048))
    write = env.host.start_write(env.host_address(0, 0, 0x8000), data, awid=1)
    await wait_for(env, lambda: len(waits) >= 100 * 80, 20000, "W held for 100 ticks")
    bench.check.equal(pins.irq_after(0), None, "no host stall within 100 ticks of a 1000-tick period")

    # 50 us is below the 100 ticks already waited
    lowered = now()
    await env.write_reg(cfg.port_base(0) + cfg.CTO, 50)
    found = await wait_for(env, lambda: pins.irq_after(lowered) is not None, 2000, "irq_err after CTO lowered")
    if found:
        seen = pins.irq_after(lowered)
        bench.check.expect(seen - lowered <= 3 * 80, f"host stall {seen - lowered} cycles after CTO was lowered")
    # The posted head that waits for PH credits has waited as long, so the
    # transmit stall fires too
    status = await env.read_reg(cfg.port_base(0) + cfg.ERR_STATUS)
    bench.check.equal(status, (1 << cfg.ERR_HOST_STALL) | (1 << cfg.ERR_TX_STALL),
                      "port 0 ERR_STATUS: host stall and transmit stall")
    env.model.port_normal[0] = False
    await join(env, [write], 20000, "the held write answered")
    if write.done():
        bench.check.equal(int(write.result().resp), SLVERR, "the held write answered with the contained response")
    env.checker.final(minimum_checks=4)
