# =============================================================================
# test_fences.py
# Posted-order fences of INTx, MSI, completions and reads
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import now
from tb.env import DOORBELL, SYSTEM_MEMORY, Env
from tb.tlp import is_cpl, make_mrd, make_mwr

from .cont_support import HeldCompleter, fill_region
from .err_support import ctrl_value, run_seed, wait_for
from .fence_support import (
    APPLY_BOUND, INTA, INTB, INTC, INTD, IntxWatch, all_answered, b_cycles, memory_reads, memory_write,
    pin_mask, send_intx, send_writes,
)

SEEDS = {
    "intx_fenced_behind_writes": [1, 2],
    "dr02_slow_write_then_fenced_traffic": [1, 2],
    "intx_cleared_on_link_down": [1, 2],
    "msi_behind_message_and_dropped_write": [1, 2],
}

AREA = SYSTEM_MEMORY + 0x30000
PORT_PINS = ((INTA, INTB), (INTA, INTD))
WAIT = 4000


def subset_levels(changes, mask):
    return [level for _, level in changes if level & ~mask]


# =============================================================================
# INTx behind slow writes, each port in turn
# =============================================================================
@cocotb.test()
async def intx_fenced_behind_writes(dut):
    """Assert and Deassert wait for every earlier write's BRESP of their own port only."""
    env = Env(dut)
    env.memory.b_delay = (100, 200)
    watch = IntxWatch(env)
    check = env.checker
    await env.start()
    for fenced in (0, 1):
        other = 1 - fenced
        mask = pin_mask(PORT_PINS[fenced])
        other_mask = pin_mask(PORT_PINS[other])
        base = AREA + 0x4000 * fenced
        for phase, asserted in (("assert", True), ("deassert", False)):
            what = f"port {fenced} {phase}"
            start_level = 0 if asserted else mask
            target = mask if asserted else 0
            other_target = other_mask if asserted else 0
            check.equal(watch.level(fenced), start_level, f"{what}: level before the messages")
            check.equal(watch.level(other), 0 if asserted else other_mask, f"{what}: other port level before")

            # Slow writes, then the messages on both ports
            writes = send_writes(env, fenced, base + (0 if asserted else 0x1000), 3)
            addresses = [address for address, _ in writes]
            items = send_intx(env, fenced, PORT_PINS[fenced], asserted)
            other_items = send_intx(env, other, PORT_PINS[other], asserted)
            mark = now()
            await wait_for(env, lambda: all_answered(env, fenced, addresses)
                           and watch.level(fenced) == target and watch.level(other) == other_target,
                           WAIT, f"{what}: BRESPs and both levels")

            # Fenced port
            responses = b_cycles(env, fenced, addresses)
            if not check.expect(None not in responses, f"{what}: BRESPs {responses}"):
                continue
            last_b = max(responses)
            first_b = min(responses)
            check.expect(all(item.eop_cycle is not None and item.eop_cycle < first_b for item in items),
                         f"{what}: messages received before the first BRESP at {first_b} "
                         f"(eop {[item.eop_cycle for item in items]})")
            first = watch.first_change(fenced, mark)
            reached = watch.reached(fenced, target, mark)
            check.expect(first is not None and first > last_b,
                         f"{what}: pcie{fenced}_intx first changed at {first}, last earlier BRESP at {last_b} "
                         f"(BRESPs {responses})")
            check.expect(reached is not None and reached - last_b <= APPLY_BOUND,
                         f"{what}: pcie{fenced}_intx reached {target:#x} at {reached}, last BRESP at {last_b}")
            check.equal(subset_levels(watch.changes(fenced, mark), mask), [],
                        f"{what}: pcie{fenced}_intx levels outside pins {mask:#x}")
            env.log.info("%s: BRESPs %s, level change at %s", what, responses, first)

            # The other port does not wait for the fenced port's writes
            other_first = watch.first_change(other, mark)
            other_reached = watch.reached(other, other_target, mark)
            check.expect(other_reached is not None and other_reached < first_b,
                         f"{what}: pcie{other}_intx reached {other_target:#x} at {other_reached}, "
                         f"port {fenced} first BRESP at {first_b}")
            check.expect(other_first is not None and other_first > max(item.eop_cycle or 0 for item in other_items),
                         f"{what}: pcie{other}_intx changed at {other_first} before its messages ended")
            check.equal(subset_levels(watch.changes(other, mark), other_mask), [],
                        f"{what}: pcie{other}_intx levels outside pins {other_mask:#x}")
    check.equal((watch.level(0), watch.level(1)), (0, 0), "levels at the end")
    await env.finish()


# =============================================================================
# DR-02: one slow write ahead of every fenced kind
# =============================================================================
@cocotb.test()
async def dr02_slow_write_then_fenced_traffic(dut):
    """Host read completion, device read and Assert_INTx all wait for an older slow write's BRESP."""
    env = Env(dut)
    watch = IntxWatch(env)
    check = env.checker
    await env.start()
    port = run_seed() % 2
    link = env.links[port]
    rid = env.device_id(port)
    completer = HeldCompleter(link, rcb=64, mps=128)
    link.responder = completer

    # Host read held at the device
    offset = 0x3000 + 0x1000 * env.rng.randrange(8)
    expected_read = fill_region(env, port, 0, offset, 64)
    read_task = env.host.start_read(env.host_address(port, 0, offset), 64, arid=5)
    await wait_for(env, lambda: bool(completer.held), 1000, "host read MRd on TX")
    mrd = completer.held.pop(0)

    # Slow write A, then the completion, a device read of A and an INTx message
    env.memory.b_delay = (200, 200)
    address = AREA + 0x8000 + 0x40 * env.rng.randrange(16)
    data = bytes(env.rng.getrandbits(8) for _ in range(64))
    write_item = link.send(make_mwr(address, data, rid))
    mark = now()
    completion_items = completer.answer(mrd)
    read_item = link.send(make_mrd(address, 64, rid, 5))
    intx_items = send_intx(env, port, (INTC,), True)
    tx_start = len(link.tx_log)

    def completions():
        return [record for record in link.tx_log[tx_start:] if is_cpl(record.tlp) and int(record.tlp.tag) == 5]

    def finished():
        record = memory_write(env, port, address)
        return (record is not None and record.b_cycle is not None and read_task.done()
                and watch.level(port) == 1 << INTC and bool(completions()))

    await wait_for(env, finished, WAIT, "BRESP of A, host read, device read completion and INTx")
    record = memory_write(env, port, address)
    if not check.expect(record is not None and record.b_cycle is not None, f"BRESP of write A at {address:#x}"):
        check.final()
        return
    b_cycle = record.b_cycle
    env.log.info("write A WLAST at %d, BRESP at %d", record.wlast_cycle, b_cycle)

    # Everything was received ahead of A's BRESP
    received = [("write A", write_item), *(("completion", item) for item in completion_items),
                ("device MRd", read_item), *(("Assert_INTC", item) for item in intx_items)]
    for name, item in received:
        check.expect(item.eop_cycle is not None and item.eop_cycle < b_cycle,
                     f"{name} received at {item.eop_cycle}, before BRESP of A at {b_cycle}")

    # Host R beats
    beats = [entry for entry in env.host.monitor.r_log if entry["id"] == 5 and entry["cycle"] > mark]
    check.equal(len(beats), 8, "R beats of the host read")
    early = [entry["present"] for entry in beats if entry["present"] <= b_cycle]
    check.equal(early, [], f"host R beats presented at or before BRESP of A at {b_cycle}")
    if read_task.done():
        check.equal(bytes(read_task.result().data), expected_read, "host read data")

    # Device read on the memory port and its completion
    reads = memory_reads(env, port, address)
    check.expect(bool(reads), f"memory AR of the device read at {address:#x}")
    early = [(read.present, read.arid) for read in reads if read.present <= b_cycle]
    check.equal(early, [], f"memory AR of the device read presented at or before BRESP of A at {b_cycle}")
    payload = b"".join(bytes(cpl.tlp.data) for cpl in completions())
    check.equal(payload.hex(), data.hex(), "device read of A returns A's data")

    # INTx level
    first = watch.first_change(port, mark)
    check.expect(first is not None and first > b_cycle,
                 f"pcie{port}_intx first changed at {first}, BRESP of A at {b_cycle}")
    check.expect(first is not None and first - b_cycle <= APPLY_BOUND,
                 f"pcie{port}_intx changed {None if first is None else first - b_cycle} cycles after the BRESP")
    check.equal(watch.changes(1 - port, mark), [], f"pcie{1 - port}_intx changes")
    env.log.info("BRESP of A at %d: first R beat at %s, memory AR at %s, INTx change at %s", b_cycle,
                 beats[0]["present"] if beats else None, [read.present for read in reads], first)

    # Cleanup
    env.memory.b_delay = (1, 1)
    link.responder = None
    send_intx(env, port, (INTC,), False)
    await wait_for(env, lambda: watch.level(port) == 0, WAIT, "Deassert_INTC")
    await env.finish()


# =============================================================================
# Link down clears the levels of its port
# =============================================================================
@cocotb.test()
async def intx_cleared_on_link_down(dut):
    """A surprise link down with the trigger off clears the port's INTx levels and no other."""
    env = Env(dut)
    watch = IntxWatch(env)
    check = env.checker
    await env.start(ctrl=ctrl_value(cfg.TRIG_OFF))
    port = run_seed() % 2
    other = 1 - port
    link = env.links[port]
    mask = pin_mask((INTB, INTC))
    other_mask = pin_mask((INTA, INTD))
    send_intx(env, port, (INTB, INTC), True)
    send_intx(env, other, (INTA, INTD), True)
    await wait_for(env, lambda: watch.level(port) == mask and watch.level(other) == other_mask, WAIT,
                   "both levels asserted")
    check.equal((watch.level(port), watch.level(other)), (mask, other_mask), "levels before the link down")

    # Surprise link down
    await env.cycles(20)
    mark = now()
    downs = len(link.down_cycles)
    ups = len(link.up_cycles)
    link.forced_down = 40
    await wait_for(env, lambda: len(link.down_cycles) > downs, 200, "dl_up falls")
    await wait_for(env, lambda: watch.level(port) == 0, 500, f"pcie{port}_intx clears")
    await env.wait_normal(ports=(port,), timeout=WAIT)
    fall = link.down_cycles[downs] if len(link.down_cycles) > downs else None
    rise = link.up_cycles[ups] if len(link.up_cycles) > ups else None
    cleared = watch.reached(port, 0, mark)
    env.log.info("dl_up fall %s, level cleared %s, dl_up rise %s", fall, cleared, rise)
    check.expect(cleared is not None and fall is not None and cleared > fall,
                 f"pcie{port}_intx cleared at {cleared}, dl_up fell at {fall}")
    check.expect(cleared is not None and rise is not None and cleared <= rise,
                 f"pcie{port}_intx cleared at {cleared}, link back up at {rise}")
    check.equal(watch.changes(port, mark)[-1:], [(cleared, 0)], f"pcie{port}_intx after the relink")
    check.equal(watch.changes(other, mark), [], f"pcie{other}_intx changes on the other port's link down")
    status = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
    check.equal(status, 1 << cfg.ERR_LINK_DOWN, f"port {port} ERR_STATUS after the link down")

    # The port takes INTx messages again after the relink
    mark = now()
    send_intx(env, port, (INTA,), True)
    await wait_for(env, lambda: watch.level(port) == 1 << INTA, WAIT, "Assert_INTA after the relink")
    send_intx(env, port, (INTA,), False)
    send_intx(env, other, (INTA, INTD), False)
    await wait_for(env, lambda: watch.level(port) == 0 and watch.level(other) == 0, WAIT, "Deasserts")
    check.equal([level for _, level in watch.changes(port, mark)], [1 << INTA, 0],
                f"pcie{port}_intx after the relink")
    expected = [0, 0]
    expected[port] = 1 << cfg.ERR_LINK_DOWN
    await env.finish(expect_errors=tuple(expected))


# =============================================================================
# DR-02: MSI behind a message and a dropped write
# =============================================================================
@cocotb.test()
async def msi_behind_message_and_dropped_write(dut):
    """An MSI waits for an older slow write's BRESP, past a message and a poisoned write, and no longer."""
    env = Env(dut)
    watch = IntxWatch(env)
    check = env.checker
    await env.start(ctrl=ctrl_value(cfg.TRIG_OFF))
    for port in (0, 1):
        link = env.links[port]
        rid = env.device_id(port)
        base = AREA + 0xC000 + 0x1000 * port
        what = f"port {port}"

        # Slow write, poisoned write, Assert_INTB, MSI
        env.memory.b_delay = (200, 200)
        slow = send_writes(env, port, base, 1)[0][0]
        poisoned = base + 0x400
        poisoned_before = env.memory.memory.read(poisoned, 64)
        poison_item = link.send(make_mwr(poisoned, bytes(0x5A for _ in range(64)), rid, ep=True))
        intx_item = send_intx(env, port, (INTB,), True)[0]
        msi_data = 0x7E000000 | port
        msi_item = link.send(make_mwr(DOORBELL + 0x40, msi_data.to_bytes(4, "little"), rid))
        mark = now()
        count = len(env.irq.messages)
        await wait_for(env, lambda: len(env.irq.messages) > count and watch.level(port) == 1 << INTB
                       and all_answered(env, port, [slow]), WAIT, f"{what}: MSI, INTB and BRESP")
        b_cycle = b_cycles(env, port, [slow])[0]
        if not check.expect(b_cycle is not None, f"{what}: BRESP of the slow write"):
            continue
        for name, item in (("poisoned write", poison_item), ("Assert_INTB", intx_item), ("MSI", msi_item)):
            check.expect(item.eop_cycle is not None and item.eop_cycle < b_cycle,
                         f"{what}: {name} received at {item.eop_cycle}, before BRESP at {b_cycle}")
        msi = env.irq.messages[count] if len(env.irq.messages) > count else None
        if check.expect(msi is not None, f"{what}: MSI raised"):
            check.equal((msi.port, msi.requester_id, msi.offset, msi.data), (port, rid, 0x40, msi_data),
                        f"{what}: MSI fields")
            check.expect(msi.present > b_cycle, f"{what}: MSI presented at {msi.present}, BRESP at {b_cycle}")
            check.expect(msi.present - b_cycle <= APPLY_BOUND,
                         f"{what}: MSI presented {msi.present - b_cycle} cycles after the BRESP")
        first = watch.first_change(port, mark)
        check.expect(first is not None and first > b_cycle,
                     f"{what}: pcie{port}_intx first changed at {first}, BRESP at {b_cycle}")
        env.log.info("%s: BRESP at %d, MSI at %s, INTx change at %s", what, b_cycle,
                     None if msi is None else msi.present, first)
        check.equal(memory_write(env, port, poisoned), None, f"{what}: memory write of the poisoned TLP")
        check.equal(env.memory.memory.read(poisoned, 64), poisoned_before, f"{what}: memory at the poisoned write")

        # Poisoned write then MSI with nothing else outstanding
        env.memory.b_delay = (1, 1)
        link.send(make_mwr(poisoned + 0x40, bytes(64), rid, ep=True))
        msi_item = link.send(make_mwr(DOORBELL + 0x44, (msi_data + 0x100).to_bytes(4, "little"), rid))
        count = len(env.irq.messages)
        await wait_for(env, lambda: len(env.irq.messages) > count, WAIT, f"{what}: MSI after a lone poisoned write")
        if len(env.irq.messages) > count and msi_item.eop_cycle is not None:
            delay = env.irq.messages[count].present - msi_item.eop_cycle
            check.expect(0 < delay <= APPLY_BOUND, f"{what}: MSI after a lone poisoned write presented {delay} "
                                                   f"cycles after its last beat")
        send_intx(env, port, (INTB,), False)
        await wait_for(env, lambda: watch.level(port) == 0, WAIT, f"{what}: Deassert_INTB")
        status = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
        check.equal(status, 1 << cfg.ERR_POISON, f"{what}: ERR_STATUS")
        check.equal(await env.port_state(port), 1, f"{what}: port state")
    await env.finish(expect_errors=(1 << cfg.ERR_POISON, 1 << cfg.ERR_POISON))
