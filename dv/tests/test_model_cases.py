# =============================================================================
# test_model_cases.py
# Directed tests from the protocol model counterexamples
# =============================================================================

import cocotb
from cocotbext.pcie.core.tlp import TlpAttr

from model import config as cfg
from tb.common import now
from tb.env import DOORBELL, SYSTEM_MEMORY, Env
from tb.tlp import is_cpl, is_mrd, is_mwr, make_mrd, make_mwr

from .trk_support import (
    OKAY, TAG_VALUES, TICK, Completer, HeldBatch, MemoryBresp, PinWatch, ReadBook, TxBook, bits, clear_errors,
    ctrl_value, detach_scoreboard, device_write, expect_dropped, expect_errors, fill, paced_reads, port_state,
    read_errors, read_stream, relink, send_mixed, settle, start, until_cycle, wait_for, wait_tasks,
)

SEEDS = {
    "quarantine_hold_mid_tlp": [1, 2],
    "late_cpl_in_quarantine": [1],
    "released_data_gated": [1, 2],
    "discard_counts_as_grant": [1, 2],
    "ro_cpl_inherits_stamp": [1, 2],
    "relink_counters_kept": [1, 2],
    "expiry_between_sop_eop": [1, 2],
    "release_meets_acceptance": [1, 2],
}

CTO_US = 50
PERIOD = CTO_US * TICK
HOLD_CYCLES = 120 * TICK
STATE_NORMAL, STATE_CONTAINED = 1, 2


def seed_port(env):
    return env.seed % 2


def bench(dut, scoreboard=False):
    env = Env(dut)
    if not scoreboard:
        detach_scoreboard(env)
    return env, ReadBook(env), TxBook(env)


def start_read(env, port, offset, size, arid):
    return env.host.start_read(env.host_address(port, 0, offset), size, arid=arid)


def tx_record(env, tx, port, offset):
    records = tx.for_address(port, env.pcie_address(port, 0, offset))
    return records[-1] if records else None


# =============================================================================
# MC-1: a completion held across its request's expiry
# =============================================================================
@cocotb.test()
async def quarantine_hold_mid_tlp(dut):
    """Read A's completion holds its last beat for 120 us past A's expiry while A's value stays out of use.

    The held TLP is dropped at its last beat. Reads C behind it time out, so 17
    values are out of use and only 15 of the 16 reads D, shaped like A, are in
    flight until the held beat ends. No read takes a timed-out value, and every
    read D returns its own data.
    """
    env, book, tx = bench(dut)
    port = seed_port(env)
    link = env.links[port]
    link.line_rate = False
    completer = Completer(env, port)
    completer.hold = True
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF), cto=CTO_US)
    check = env.checker

    # Read A with its last beat held
    a_offset = 0x1000 + 0x48
    fill(env, port, a_offset, 24)
    task = start_read(env, port, a_offset, 24, arid=1)
    await wait_for(env, lambda: len(completer.held) >= 1, 500, "MRd of read A")
    a_mrd = completer.held.pop(0)
    a_record = tx_record(env, tx, port, a_offset)
    value = int(a_record.tlp.tag)
    start_cycle = a_record.sop_cycle
    await until_cycle(env, start_cycle + PERIOD - 100)
    cpl = completer.completions(a_mrd)
    check.equal(len(cpl), 1, "read A answered in one completion")
    held = link.send(cpl[0])
    release = now() + HOLD_CYCLES
    held.hold_last = lambda cycle: cycle < release
    await wait_tasks(env, [task], PERIOD + 2 * TICK + 200, "read A")
    read_a = book.find(env.host_address(port, 0, a_offset))
    book.expect_failed(read_a, "read A")
    check.expect(held.sop_cycle is not None and held.sop_cycle < start_cycle + PERIOD,
                 f"first beat of A's completion at {held.sop_cycle}, before the earliest expiry")

    # Reads C behind the held TLP
    await until_cycle(env, start_cycle + 6000)
    c_tasks = []
    for index in range(16):
        offset = 0x20000 + 0x1000 * index + 0x10
        fill(env, port, offset, 8)
        c_tasks.append(start_read(env, port, offset, 8, arid=16 + index))
    c_from = now()
    await wait_tasks(env, c_tasks, PERIOD + 2 * TICK + 600, "reads C")
    c_tags = tx.tags(port, after=c_from)
    check.equal(len(c_tags), 16, "MRds of reads C")
    check.expect(value not in c_tags, f"tag {value} of read A used by reads C")
    for read in book.reads[1:17]:
        book.expect_failed(read, "read C behind the held completion")
    completer.held.clear()
    timed_out = set(c_tags) | {value}

    # Reads D shaped like A, with 17 values timed out
    completer.hold = False
    d_tasks = []
    d_from = now()
    for index in range(16):
        offset = 0x40000 + 0x1000 * index + (a_offset & 0x7F)
        fill(env, port, offset, 24, base=0x80)
        d_tasks.append(start_read(env, port, offset, 24, arid=32 + index))
    await wait_for(env, lambda: len(tx.tags(port, after=d_from)) >= 15, 1000, "MRds of reads D")
    await until_cycle(env, release - 50)
    check.equal(len(tx.tags(port, after=d_from)), 15, "MRds of reads D in flight while the held beat waits")
    await wait_tasks(env, d_tasks, release - now() + PERIOD, "reads D")
    check.expect(held.eop_cycle is not None and held.eop_cycle >= release,
                 f"held last beat taken at {held.eop_cycle}, release at {release}")
    d_records = [record for record in tx.requests[port] if record.sop_cycle >= d_from]
    check.equal(len(d_records), 16, "MRds of reads D in all")
    if len(d_records) == 16 and held.eop_cycle is not None:
        check.expect(d_records[-1].sop_cycle > held.eop_cycle,
                     f"sixteenth MRd of reads D at {d_records[-1].sop_cycle}, before the held TLP ended at "
                     f"{held.eop_cycle}")
    d_tags = {int(record.tlp.tag) for record in d_records}
    check.equal(sorted(d_tags & timed_out), [], "timed-out values used by reads D")
    for read in book.reads[17:]:
        book.expect_model(read, "read D")
    await expect_dropped(env, port, held, "held completion of read A", others=bits(cfg.ERR_CPL_TIMEOUT))
    check.final()


# =============================================================================
# MC-2: late split completions of a timed-out read
# =============================================================================
@cocotb.test()
async def late_cpl_in_quarantine(dut):
    """Read B times out and its two split completions arrive three periods late among reads of B's shape.

    B's first completion comes among the newer reads' first completions, and
    its second, which agrees with what each newer read then expects, among
    their second ones. Both are dropped as unexpected, every newer read
    returns its own data, and B's value is used again only after a link down.
    """
    env, book, tx = bench(dut)
    port = seed_port(env)
    link = env.links[port]
    completer = Completer(env, port, rcb=64, mps=64)
    completer.hold = True
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF), cto=CTO_US)
    check = env.checker

    b_offset = 0x3000 + 0x40
    fill(env, port, b_offset, 128)
    task = start_read(env, port, b_offset, 128, arid=1)
    await wait_for(env, lambda: len(completer.held) >= 1, 500, "MRd of read B")
    late = completer.held.pop(0)
    completer.hold = False
    record = tx_record(env, tx, port, b_offset)
    value = int(record.tlp.tag)
    await wait_tasks(env, [task], PERIOD + 2 * TICK + 200, "read B")
    book.expect_failed(book.find(env.host_address(port, 0, b_offset)), "read B")
    b_completions = completer.completions(late)
    check.equal([(cpl.byte_count, cpl.lower_address) for cpl in b_completions], [(128, 0x40), (64, 0x00)],
                "byte count and lower address of read B's completions")

    # Reads of B's shape past the former two-period quarantine
    base = await paced_reads(env, port, record.sop_cycle + 3 * PERIOD, base=0x80000, batch=3, size=128,
                             what="reads before the late completions")

    # Late split completions among held reads of B's shape. They go with the
    # batch that holds B's value if one does, which the rule forbids, ahead of
    # that read's completions, or else with the last batch.
    batches = 0
    while True:
        batch = HeldBatch(env, completer, port, 3, base, size=128)
        base = batch.next_base
        tags = await batch.issue(tx)
        batches += 1
        if value in tags or batches == 12:
            break
        await batch.answer(what=f"batch {batches}")
    parts = [completer.completions(mrd) for mrd in batch.mrds]
    check.equal([len(cpls) for cpls in parts], [2, 2, 2], "completions of each newer read")
    if len(b_completions) == 2 and all(len(cpls) == 2 for cpls in parts):
        for step, what in enumerate(("first", "second")):
            await clear_errors(env, port)
            items = await send_mixed(env, link, [[cpls[step]] for cpls in parts], [b_completions[step]],
                                     f"B's {what} completion", before_tag=value)
            lateness = items[0].eop_cycle - record.sop_cycle
            env.log.info("B's %s completion ended %.2f periods after its MRd", what, lateness / PERIOD)
            await settle(env, 40)
            await expect_dropped(env, port, items[0], f"B's {what} completion, {lateness} cycles after its MRd")
    await wait_tasks(env, batch.tasks, 2000, "reads with B's late completions")
    used = tx.tags_between(port, record.sop_cycle + 1, now())
    check.expect(value not in used, f"tag {value} of read B used again before the link went down")
    missing = sorted(TAG_VALUES - {value} - set(used))
    check.expect(not missing, f"values {missing} never used in {len(used)} MRds")
    for read in book.reads[1:]:
        book.expect_model(read, "reads after read B")

    # Value used again after a link down
    await clear_errors(env, port)
    await relink(env, port, down=40, what="link down after the late completions")
    relinked = now()
    await read_stream(env, port, 64, size=128, in_flight=3, base=base, low=0x40,
                      stop=lambda: value in tx.tags(port, after=relinked), what="reads until B's value is reused")
    await settle(env, 200)
    check.expect(value in tx.tags(port, after=relinked), f"tag {value} not used again after the link returned")
    for read in book.reads:
        if read.ar_cycle >= relinked:
            book.expect_model(read, "reads after the link returned")
    await expect_errors(env, port, bits(cfg.ERR_LINK_DOWN), "at the end")
    check.final()


# =============================================================================
# Containment gates released data
# =============================================================================
@cocotb.test()
async def released_data_gated(dut):
    """A read whose data was released but not yet presented takes the contained response on every beat."""
    env, book, tx = bench(dut)
    contained = seed_port(env)
    other = 1 - contained
    completer = Completer(env, contained)
    completer.hold = True
    Completer(env, other, random_split=True)
    ctrl = [0, 0]
    ctrl[contained] = ctrl_value(trigger=cfg.TRIG_ANY_UNCOR)
    ctrl[other] = ctrl_value(trigger=cfg.TRIG_OFF)
    await start(env, ctrl)
    check = env.checker
    dut_r = (dut.s_axi_rvalid, dut.s_axi_rid)
    r_channel = env.host.axi.read_if.r_channel

    # Other port holds R
    fill(env, other, 0x8000, 480)
    r_channel.pause = True
    long_task = start_read(env, other, 0x8000, 480, arid=10)
    await wait_for(env, lambda: int(dut_r[0].value) and int(dut_r[1].value) == 10, 1000, "other port's R beat")

    # Read released behind it
    fill(env, contained, 0x4000, 64)
    short_task = start_read(env, contained, 0x4000, 64, arid=20)
    await wait_for(env, lambda: len(completer.held) >= 1, 500, "MRd of the read")
    items = completer.answer(completer.held.pop(0))
    await wait_for(env, lambda: items[-1].eop_cycle is not None, 500, "completion taken")
    await settle(env, 30)
    check.equal((int(dut_r[0].value), int(dut_r[1].value)), (1, 10), "R channel still holds the other port's beat")

    # Poisoned write contains the port
    rid = env.device_id(contained)
    env.links[contained].send(make_mwr(SYSTEM_MEMORY + 0x100, bytes(32), rid, ep=True))
    await wait_for(env, lambda: int(getattr(dut, f"pcie{contained}_link_disable").value) == 1, 1000,
                   "containment (link_disable)")
    await settle(env, 10)
    check.equal(await port_state(env, contained), STATE_CONTAINED, "port state after the poisoned write")
    r_channel.pause = False
    r_channel.set_pause_generator(iter(lambda: env.rng.random() < 0.3, None))
    await wait_tasks(env, [long_task, short_task], 2000, "both reads")
    short = book.find(env.host_address(contained, 0, 0x4000))
    book.expect_failed(short, "released read of the contained port")
    book.expect_model(book.find(env.host_address(other, 0, 0x8000)), "other port's read")
    status = await read_errors(env, contained)
    check.expect(status & bits(cfg.ERR_POISON), f"poison bit in ERR_STATUS {status:#x}")
    await expect_errors(env, other, 0, "other port")
    r_channel.clear_pause_generator()
    check.final()


# =============================================================================
# Discarded P TLPs count as granted
# =============================================================================
@cocotb.test()
async def discard_counts_as_grant(dut):
    """Posted writes discarded at a surprise link down do not hold back a read after the relink."""
    env, book, tx = bench(dut)
    port = seed_port(env)
    link = env.links[port]
    pins = PinWatch(env)
    Completer(env, port)
    link.set_credits(ph=2)
    link.credit_hold = True
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF))
    check = env.checker

    # Writes behind withheld PH credits
    base = 0x6000
    responses = []
    for index in range(6):
        data = bytes(env.rng.getrandbits(8) for _ in range(64))
        responses.append(await env.host.write(env.host_address(port, 0, base + 0x100 * index), data, awid=1 + index))
    check.equal([int(response.resp) for response in responses], [OKAY] * 6, "early B of the queued writes")
    await settle(env, 100)
    sent = [record for record in tx.all[port] if is_mwr(record.tlp)]
    check.equal(len(sent), 2, "MemWrs sent with two PH credits")

    # Surprise link down and relink
    down_at = now()
    link.forced_down = 20
    await wait_for(env, lambda: pins.disable_falls(port, down_at + 1), 4000, "link_disable falls after the drain")
    link.credit_hold = False
    link.set_credits(ph=32)
    await env.wait_normal(ports=(port,), timeout=4000)
    epoch = link.epoch

    # Write then read after the relink
    data = bytes(env.rng.getrandbits(8) for _ in range(64))
    address = env.host_address(port, 0, base)
    response = await env.host.write(address, data, awid=7)
    check.equal(int(response.resp), OKAY, "BRESP of the write after the relink")
    read_task = env.host.start_read(address, 64, arid=8)
    await wait_tasks(env, [read_task], 2000, "read after the relink")
    if read_task.done() and not read_task.cancelled():
        check.equal(bytes(read_task.result().data), data, "read after the relink returns the new data")
    await settle(env, 50)
    after = [record for record in tx.all[port] if record.epoch == epoch]
    kinds = ["MemWr" if is_mwr(record.tlp) else "MRd" if is_mrd(record.tlp) else repr(record.tlp) for record in after]
    check.equal(kinds, ["MemWr", "MRd"], "TLPs sent after the relink")
    if after and is_mwr(after[0].tlp):
        check.equal(bytes(after[0].tlp.data), data, "payload of the MemWr after the relink")
    await expect_errors(env, port, bits(cfg.ERR_LINK_DOWN), "surprise link down")
    check.final()


# =============================================================================
# RO completion inherits the older stamp
# =============================================================================
@cocotb.test()
async def ro_cpl_inherits_stamp(dut):
    """RO_EN on: completions RO clear then RO set, both ahead of a slow BRESP; no R beat before the BRESP."""
    env, book, tx = bench(dut, scoreboard=True)
    port = seed_port(env)
    link = env.links[port]
    link.line_rate = False
    completer = Completer(env, port, rcb=64, mps=64)
    completer.hold = True
    await start(env, ctrl_value(ro=True))
    env.memory.b_delay = (200, 200)
    check = env.checker
    ro = int(TlpAttr.RO)
    cases = (
        ("RO clear then RO set", 128, (0, ro), True),
        ("RO clear then RO set, unaligned", 120, (0, ro), True),
        ("RO clear then RO clear", 128, (0, 0), True),
        ("single RO completion (no wait)", 64, (ro,), False),
    )
    for index, (what, size, attrs, waits) in enumerate(cases):
        offset = 0x2000 * (index + 1) + (8 if size == 120 else 0)
        fill(env, port, offset, size)
        task = start_read(env, port, offset, size, arid=index)
        await wait_for(env, lambda: len(completer.held) >= 1, 500, f"{what}: MRd")
        mrd = completer.held.pop(0)
        address = SYSTEM_MEMORY + 0x200 * index
        device_write(env, port, address, 64)
        items = [link.send(cpl) for cpl in completer.completions(mrd, attrs=attrs)]
        check.equal(len(items), len(attrs), f"{what}: completions")
        await wait_tasks(env, [task], 1000, what)
        records = [record for record in env.memory.writes if record.address == address]
        await wait_for(env, lambda: records and records[-1].b_cycle is not None, 600, f"{what}: BRESP")
        read = book.find(env.host_address(port, 0, offset))
        book.expect_model(read, what)
        if not (records and read.done):
            continue
        b_cycle = records[-1].b_cycle
        check.expect(all(item.eop_cycle < b_cycle for item in items), f"{what}: completions in before the BRESP")
        if waits:
            check.expect(read.first_present > b_cycle,
                         f"{what}: first R beat at {read.first_present}, BRESP of the earlier write at {b_cycle}")
        else:
            check.expect(read.first_present < b_cycle,
                         f"{what}: RO completion waited, first R beat at {read.first_present}, BRESP at {b_cycle}")
    await env.finish()


# =============================================================================
# Fence counters kept across a link down
# =============================================================================
@cocotb.test()
async def relink_counters_kept(dut):
    """Device writes with slow BRESPs, surprise link down and quick relink, then a device MRd and an MSI."""
    env, book, tx = bench(dut)
    port = seed_port(env)
    link = env.links[port]
    pins = PinWatch(env)
    env.memory.b_delay = (300, 400)
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF))
    check = env.checker
    rid = env.device_id(port)

    def port_writes():
        return [record for record in env.memory.writes if record.awid == port]

    for index in range(6):
        device_write(env, port, SYSTEM_MEMORY + 0x20000 + 0x100 * index, 128)
    await wait_for(env, lambda: len(port_writes()) >= 3, 2000, "device writes on the memory port")
    down_at = now()
    outstanding = [record for record in port_writes() if record.b_cycle is None]
    check.expect(outstanding, "device writes waiting for BRESP at the link down")
    link.forced_down = 8
    await wait_for(env, lambda: pins.disable_falls(port, down_at + 1), 4000, "link_disable falls after the drain")
    falls = pins.disable_falls(port, down_at + 1)
    await env.wait_normal(ports=(port,), timeout=4000)
    if falls:
        answered = [record.b_cycle for record in port_writes() if record.aw_cycle < falls[0]]
        check.expect(None not in answered, "a memory write of the port without BRESP when link_disable fell")
        if answered and None not in answered:
            check.expect(falls[0] > max(answered),
                         f"link_disable fell at {falls[0]}, last BRESP at {max(answered)}")

    # Device MRd and MSI
    epoch = link.epoch
    mrd = make_mrd(SYSTEM_MEMORY + 0x30040, 64, rid, 5)
    expected = env.model.device_read_completions(port, mrd, env.memory.memory)
    link.send(mrd)
    msi_data = 0xC0DE0000 | port
    link.send(make_mwr(DOORBELL + 0x80, msi_data.to_bytes(4, "little"), rid))
    await wait_for(env, lambda: len([r for r in tx.all[port] if r.epoch == epoch and is_cpl(r.tlp)]) >= len(expected)
                   and env.irq.messages, 3000, "completions and MSI after the relink")
    completions = [record.tlp for record in tx.all[port] if record.epoch == epoch and is_cpl(record.tlp)]
    check.equal(len(completions), len(expected), "completions of the device MRd")
    for index, (seen, want) in enumerate(zip(completions, expected)):
        diffs = want.differences(seen)
        check.expect(not diffs, f"completion {index} of the device MRd: {'; '.join(diffs)}")
    keys = [message.key() for message in env.irq.messages]
    check.equal(keys, [(port, rid, 0x80, msi_data)], "MSI after the relink")
    await expect_errors(env, port, bits(cfg.ERR_LINK_DOWN), "surprise link down")
    check.final()


# =============================================================================
# Expiry between the first and last beat of a completion
# =============================================================================
@cocotb.test()
async def expiry_between_sop_eop(dut):
    """A completion whose first beat comes before its timer expires and last beat after is dropped."""
    env, book, tx = bench(dut)
    port = seed_port(env)
    link = env.links[port]
    link.line_rate = False
    completer = Completer(env, port)
    completer.hold = True
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF), cto=CTO_US)
    check = env.checker
    for trial, (before, after) in enumerate(((60, TICK + 60), (4, TICK + 4))):
        offset = 0x1000 * (trial + 1) + 0x20
        fill(env, port, offset, 32)
        task = start_read(env, port, offset, 32, arid=trial)
        await wait_for(env, lambda: len(completer.held) >= 1, 500, "MRd")
        mrd = completer.held.pop(0)
        start_cycle = tx_record(env, tx, port, offset).sop_cycle
        await until_cycle(env, start_cycle + PERIOD - before - 2)
        cpl = completer.completions(mrd)
        check.equal(len(cpl), 1, "one two-beat completion")
        item = link.send(cpl[0])
        release = start_cycle + PERIOD + after
        item.hold_last = lambda cycle, release=release: cycle < release
        await wait_tasks(env, [task], PERIOD + 2 * TICK + 200, f"trial {trial}")
        await wait_for(env, lambda: item.eop_cycle is not None, 2 * TICK + 400, "held last beat")
        read = book.find(env.host_address(port, 0, offset))
        book.expect_failed(read, f"trial {trial}")
        check.expect(item.sop_cycle < start_cycle + PERIOD <= start_cycle + PERIOD + TICK < item.eop_cycle,
                     f"trial {trial}: completion beats at {item.sop_cycle - start_cycle} and "
                     f"{item.eop_cycle - start_cycle} cycles do not straddle the expiry window")
        await settle(env, 20)
        check.equal(len(read.beats), read.length + 1, f"trial {trial}: R beats after the dropped completion")
    await expect_errors(env, port, bits(cfg.ERR_CPL_TIMEOUT, cfg.ERR_UNEXP_CPL), "dropped completions")

    # Port still serves reads
    completer.hold = False
    await read_stream(env, port, 8, size=32, base=0x40000, low=0x20, what="reads after the drops")
    for read in book.reads[2:]:
        book.expect_model(read, "read after the drops")
    check.final()


# =============================================================================
# Release meets acceptance on one tag
# =============================================================================
@cocotb.test()
async def release_meets_acceptance(dut):
    """Two one-beat completions of one read, the second swept across the cycle the first one's fence is met."""
    env, book, tx = bench(dut, scoreboard=True)
    port = seed_port(env)
    link = env.links[port]
    link.line_rate = False
    completer = Completer(env, port, rcb=64, mps=128)
    completer.hold = True
    bresp = MemoryBresp(env)
    bresp.holding = True
    await start(env, ctrl_value())
    check = env.checker
    deltas = []
    for trial, target in enumerate(range(-3, 11)):
        offset = 0x1000 * (trial + 1) + 0x38
        fill(env, port, offset, 16)
        task = start_read(env, port, offset, 16, arid=trial % 8)
        await wait_for(env, lambda: len(completer.held) >= 1, 500, "MRd")
        mrd = completer.held.pop(0)
        address = SYSTEM_MEMORY + 0x100 * trial
        device_write(env, port, address, 32)
        await wait_for(env, lambda: any(record.address == address for record in bresp.records), 500,
                       "device write on the memory port")
        record = next(record for record in bresp.records if record.address == address)
        first, second = completer.completions(mrd, ends=[env.pcie_address(port, 0, offset + 8)])
        items = [link.send(first)]
        await wait_for(env, lambda: items[0].eop_cycle is not None, 200, "first completion")
        await settle(env, 10)
        due = now() + 20
        bresp.release(record, due)
        await until_cycle(env, due + target - 1)
        items.append(link.send(second))
        await wait_tasks(env, [task], 1000, f"trial {trial}")
        await wait_for(env, lambda: record.b_cycle is not None, 200, "BRESP")
        read = book.find(env.host_address(port, 0, offset))
        book.expect_model(read, f"trial {trial}")
        if record.b_cycle is not None and read.done:
            deltas.append(items[1].eop_cycle - record.b_cycle)
            check.expect(read.first_present > record.b_cycle,
                         f"trial {trial}: first R beat at {read.first_present}, BRESP at {record.b_cycle}")
        await settle(env, 10)
    env.log.info("second completion's last beat against the BRESP: %s", deltas)
    check.expect(set(range(0, 8)) <= set(deltas), f"sweep did not cover 0 to 7 cycles after the BRESP: {deltas}")
    await env.finish()
