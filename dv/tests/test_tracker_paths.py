# =============================================================================
# test_tracker_paths.py
# Tag tracker, completion timers and host read paths
# =============================================================================

import cocotb
from cocotbext.pcie.core.tlp import TlpAttr

from model import config as cfg
from tb.common import now
from tb.env import ECAM_HOST, SYSTEM_MEMORY, Env
from tb.tlp import CplStatus, PcieId, TlpType, is_cfg, make_mrd, make_mwr

from .err_support import run_seed
from .trk_support import (
    ALL_ERRORS, OKAY, SLVERR, STATE_CONTAINED, STATE_NORMAL, TAG_VALUES, TICK, Completer, HeldBatch, PinWatch,
    ReadBook, TxBook, bits, clear_errors, config_completion, ctrl_value, detach_scoreboard, device_write,
    expect_dropped, expect_errors, fill, paced_reads, port_state, read_errors, read_stream, relink, settle, start,
    until_cycle, wait_for, wait_state, wait_tasks,
)

SEEDS = {
    "split_completions_interleaved": [1, 2],
    "tag_exhaustion": [1],
    "timer_fire_time": [1],
    "completion_at_expiry": [1, 2],
    "fence_before_split_completions": [1, 2],
    "tag_reuse_with_rready_low": [1],
    "crs_visibility_and_retries": [1],
    "read_latency_other_port_streaming": [1, 2],
    "timeout_tag_reuse_late_completion": [1],
    "very_late_completion_reads": [1, 2],
    "tag_pool_dry": [1, 2],
    "sixteen_reads_each_mrrs": [1, 2],
    "device_read_waits_past_stamp_wrap": [1, 2],
    "config_completer_ids": [1],
    "ido_completion_inherits_stamp": [1, 2],
}


def seed_port(env):
    return env.seed % 2


def is_cfg_read(tlp):
    return tlp.fmt_type in (TlpType.CFG_READ_0, TlpType.CFG_READ_1)


# =============================================================================
# Split completions at RCB 64 and 128, interleaved across tags
# =============================================================================
async def held_stable(env, completer, minimum, quiet=60, timeout=3000):
    """Waits until at least minimum reads are held and no more arrive for quiet cycles."""
    start_cycle = now()
    count = -1
    last_change = now()
    while now() - start_cycle < timeout:
        if len(completer.held) != count:
            count = len(completer.held)
            last_change = now()
        elif count >= minimum and now() - last_change >= quiet:
            return count
        await settle(env, 1)
    env.checker.expect(False, f"{minimum} MRds not held within {timeout} cycles ({count} held)")
    return count


async def interleave(env, completer, count):
    """Waits for count held reads and answers them with their completions interleaved."""
    await held_stable(env, completer, count)
    mrds = list(completer.held)
    completer.held.clear()
    env.rng.shuffle(mrds)
    lists = [completer.completions(mrd) for mrd in mrds]
    sent = 0
    while any(lists):
        for completions in lists:
            if completions:
                completer.link.send(completions.pop(0))
                sent += 1
    return mrds, sent


@cocotb.test()
async def split_completions_interleaved(dut):
    """Reads split at MRRS, answered at RCB 64 and 128 with completions interleaved across tags."""
    env = Env(dut)
    port = seed_port(env)
    book = ReadBook(env)
    completer = Completer(env, port, random_split=True, split_bias=0.7)
    completer.hold = True
    env.links[port].rx_gap = 0.2
    await start(env, ctrl_value())
    check = env.checker
    base = 0x20000
    settings = ((64, 128, 512), (128, 128, 256), (128, 256, 512), (64, 256, 128))
    for rcb, mps, mrrs in settings:
        await env.write_reg(cfg.port_base(port) + cfg.CTRL, ctrl_value(mps=mps, mrrs=mrrs, rcb=rcb))
        completer.rcb = rcb
        completer.mps = mps
        totals = [0, 0]
        for round_number in range(4):
            tasks = []
            budget = 60
            while budget >= 8:
                beats = min(budget, env.rng.randint(8, 30))
                offset = base + env.rng.randrange(0, 0x800, 4)
                length = 8 * beats - (offset % 8)
                fill(env, port, offset, length)
                tasks.append(env.host.start_read(env.host_address(port, 0, offset), length, arid=len(tasks)))
                budget -= beats
                base += 0x1000
            mrds, sent = await interleave(env, completer, len(tasks))
            check.expect(len(mrds) >= len(tasks), f"RCB {rcb} MPS {mps} round {round_number}: MRds held")
            totals[0] += len(mrds)
            totals[1] += sent
            await wait_tasks(env, tasks, 3000, f"RCB {rcb} MPS {mps} round {round_number}")

        env.log.info("RCB %d MPS %d MRRS %d: %d completions for %d MRds", rcb, mps, mrrs, totals[1], totals[0])
        check.expect(totals[1] >= totals[0] + 4, f"RCB {rcb} MPS {mps}: {totals[1]} completions for {totals[0]} MRds")

        # One 2 KB read over several tags
        offset = base + 0x800
        data = fill(env, port, offset, 2048)
        task = env.host.start_read(env.host_address(port, 0, offset), 2048, arid=9)
        await interleave(env, completer, 2048 // mrrs)
        await wait_tasks(env, [task], 3000, f"RCB {rcb} MPS {mps} 2 KB read")
        result = task.result()
        check.equal(bytes(result.data), data, f"RCB {rcb} MPS {mps}: 2 KB read data")
        base += 0x1000
    for read in book.reads:
        book.expect_model(read, "split completions")
    await env.finish()


# =============================================================================
# Tag exhaustion
# =============================================================================
@cocotb.test()
async def tag_exhaustion(dut):
    """Sixteen requests in flight take sixteen tags; the next read waits for a freed tag."""
    env = Env(dut)
    port = seed_port(env)
    book = ReadBook(env)
    tx = TxBook(env)
    completer = Completer(env, port)
    completer.hold = True
    await start(env, ctrl_value())
    check = env.checker

    # Seventeen one-beat reads
    tasks = []
    for index in range(17):
        offset = 0x1000 * index + 0x40
        fill(env, port, offset, 8)
        tasks.append(env.host.start_read(env.host_address(port, 0, offset), 8, arid=index))
    await wait_for(env, lambda: len(completer.held) >= 16, 2000, "16 MRds on TX")
    await settle(env, 400)
    first_tags = tx.tags(port)
    check.equal(len(first_tags), 16, "MRds in flight with sixteen reads unanswered")
    check.equal(len(set(first_tags)), len(first_tags), "tags in flight are distinct")
    check.expect(all(0 <= tag < 32 for tag in first_tags), f"tag values {first_tags} inside 0 to 31")

    # Oldest read answered
    completer.hold = False
    answered = completer.held.pop(0)
    items = completer.answer(answered)
    await wait_for(env, lambda: len(completer.seen) >= 17, 2000, "seventeenth MRd on TX")
    record = tx.requests[port][-1]
    check.equal(int(record.tlp.address), env.pcie_address(port, 0, 0x1000 * 16 + 0x40),
                "seventeenth MRd address")
    check.expect(record.sop_cycle > items[-1].eop_cycle,
                 f"seventeenth MRd sent at {record.sop_cycle} before a tag was freed at {items[-1].eop_cycle}")
    check.expect(int(record.tlp.tag) not in first_tags,
                 f"seventeenth MRd took tag {int(record.tlp.tag)}, which is not the least recently used")
    for mrd in list(completer.held):
        completer.answer(mrd)
    completer.held.clear()
    await wait_tasks(env, tasks, 3000, "sixteen reads and the seventeenth")

    # Eight reads of two MRds fill the tag pool
    await env.write_reg(cfg.port_base(port) + cfg.CTRL, ctrl_value(mrrs=128))
    completer.hold = True
    before = len(tx.requests[port])
    tasks = []
    for index in range(9):
        offset = 0x20000 + 0x1000 * index + 0x78
        fill(env, port, offset, 16)
        tasks.append(env.host.start_read(env.host_address(port, 0, offset), 16 if index < 8 else 8, arid=index))
    await wait_for(env, lambda: len(completer.held) >= 16, 2000, "16 MRds of eight reads")
    await settle(env, 400)
    check.equal(len(tx.requests[port]) - before, 16, "MRds in flight with the tag pool full")
    check.equal(len(book.reads) - 17, 9, "ARs taken with the tag pool full (read table not full)")
    completer.hold = False
    answered = completer.held.pop(env.rng.randrange(16))
    items = completer.answer(answered)
    await wait_for(env, lambda: len(tx.requests[port]) - before >= 17, 2000, "ninth read MRd on TX")
    record = tx.requests[port][-1]
    check.expect(record.sop_cycle > items[-1].eop_cycle, "ninth read sent before a tag was freed")
    for mrd in list(completer.held):
        completer.answer(mrd)
    completer.held.clear()
    await wait_tasks(env, tasks, 3000, "eight reads of two MRds and the ninth")
    for read in book.reads:
        book.expect_model(read, "tag exhaustion")
    await env.finish()


# =============================================================================
# Completion timers
# =============================================================================
R_SLACK = 8
IRQ_SLACK = 3


@cocotb.test()
async def timer_fire_time(dut):
    """Unanswered reads fail no earlier than the programmed timeout and at most one tick after it."""
    env = Env(dut)
    detach_scoreboard(env)
    port = seed_port(env)
    book = ReadBook(env)
    tx = TxBook(env)
    pins = PinWatch(env)
    completer = Completer(env, port)
    completer.hold = True
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF), cto=50)
    check = env.checker
    for round_number, cto in enumerate((50, 64)):
        await env.write_reg(cfg.port_base(port) + cfg.CTO, cto)
        check.equal(await env.read_reg(cfg.port_base(port) + cfg.CTO), cto, "CTO register")
        await clear_errors(env, port)
        period = cto * TICK
        tasks = []
        offsets = []
        for index in range(4):
            offset = 0x10000 * (round_number + 1) + 0x1000 * index + 0x80
            fill(env, port, offset, 8)
            offsets.append(offset)
            tasks.append(env.host.start_read(env.host_address(port, 0, offset), 8, arid=index))
            await settle(env, 23)
        await wait_for(env, lambda: len(completer.held) >= 4, 1000, "four MRds on TX")
        starts = []
        for offset in offsets:
            records = tx.for_address(port, env.pcie_address(port, 0, offset))
            starts.append(records[-1].sop_cycle if records else None)
        if not check.expect(None not in starts, f"CTO {cto}: MRds seen on TX"):
            break
        first = min(starts)

        # Nothing fires before the timeout
        await until_cycle(env, first + period - 40)
        status = await read_errors(env, port)
        check.equal(status & bits(cfg.ERR_CPL_TIMEOUT), 0, f"CTO {cto}: ERR_STATUS timeout bit before {period} cycles")
        check.expect(not any(task.done() for task in tasks), f"CTO {cto}: a read answered before its timeout")
        watch_from = now()
        await wait_tasks(env, tasks, 2 * TICK + 400, f"CTO {cto}: timed-out reads")

        for offset, start_cycle in zip(offsets, starts):
            read = book.find(env.host_address(port, 0, offset))
            book.expect_failed(read, f"CTO {cto}")
            if read.done:
                fired = read.first_present - start_cycle
                env.log.info("CTO %d: SLVERR %d cycles after the MRd", cto, fired)
                check.expect(period <= fired <= period + TICK + R_SLACK,
                             f"CTO {cto}: SLVERR presented {fired} cycles after the MRd, window "
                             f"[{period}, {period + TICK}] plus {R_SLACK} for the R path")
        rise = pins.irq_after(watch_from)
        if check.expect(rise is not None, f"CTO {cto}: irq_err rise on the timeout"):
            fired = rise - first
            check.expect(period <= fired <= period + TICK + IRQ_SLACK,
                         f"CTO {cto}: irq_err rose {fired} cycles after the first MRd, window "
                         f"[{period}, {period + TICK}] plus {IRQ_SLACK} for the status register")
        await expect_errors(env, port, bits(cfg.ERR_CPL_TIMEOUT), f"CTO {cto}")
        completer.held.clear()
    await clear_errors(env, port)
    await settle(env, 20)
    check.equal(int(dut.irq_err.value), 0, "irq_err after clearing")
    check.final()


async def align_to_tick(env, phase, offset):
    while (now() - phase) % TICK != offset:
        await settle(env, 1)


@cocotb.test()
async def completion_at_expiry(dut):
    """Single-beat completions swept across the expiry cycle: each read ends once, accepted or timed out."""
    env = Env(dut)
    detach_scoreboard(env)
    port = seed_port(env)
    book = ReadBook(env)
    tx = TxBook(env)
    completer = Completer(env, port)
    completer.hold = True
    link = env.links[port]
    link.line_rate = False
    cto = 50
    period = cto * TICK
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF), cto=cto)
    check = env.checker

    # Tick phase from one unanswered read
    fill(env, port, 0x100, 8)
    task = env.host.start_read(env.host_address(port, 0, 0x100), 8, arid=20)
    await wait_for(env, lambda: len(completer.held) >= 1, 500, "calibration MRd")
    await wait_tasks(env, [task], period + TICK + 400, "calibration read")
    completer.held.clear()
    calibration = book.find(env.host_address(port, 0, 0x100))
    phase = (calibration.first_present - 3) % TICK

    shift = 0
    outcome = None
    for attempt in range(5):
        await align_to_tick(env, phase, 8)
        tasks = []
        offsets = []
        for index in range(16):
            offset = 0x20000 * (attempt + 1) + 0x1000 * index + 0x40
            fill(env, port, offset, 8)
            offsets.append(offset)
            tasks.append(env.host.start_read(env.host_address(port, 0, offset), 8, arid=index))
        await wait_for(env, lambda: len(completer.held) >= 16, 600, "sixteen MRds on TX")
        mrds = {int(tlp.address): tlp for tlp in completer.held}
        completer.held.clear()
        starts = []
        for offset in offsets:
            records = tx.for_address(port, env.pcie_address(port, 0, offset))
            starts.append(records[-1].sop_cycle if records else None)
        if not check.expect(None not in starts and len(mrds) == 16, f"attempt {attempt}: sixteen MRds"):
            break
        last_tick = starts[0] - ((starts[0] - phase) % TICK)
        guess = last_tick + period + TICK + shift

        # One completion per cycle around the guess
        await until_cycle(env, guess - 10)
        items = []
        for offset in offsets:
            cpl = completer.completions(mrds[env.pcie_address(port, 0, offset)])
            check.equal(len(cpl), 1, "one completion per eight-byte read")
            items.append(link.send(cpl[0]))
        await wait_tasks(env, tasks, 1000, f"attempt {attempt}: swept reads")
        await settle(env, 20)

        results = []
        for offset, start_cycle, item in zip(offsets, starts, items):
            read = book.find(env.host_address(port, 0, offset))
            check.equal(len(read.beats), 1, f"{read}: R beats")
            if read.resps == [OKAY]:
                book.expect_model(read, f"attempt {attempt}: accepted at the expiry")
                results.append((item.eop_cycle, True, start_cycle))
            else:
                check.equal(read.resps, [SLVERR], f"{read}: timed-out response")
                results.append((item.eop_cycle, False, start_cycle))
        accepted = [eop for eop, ok, _ in results if ok]
        timed_out = [eop for eop, ok, _ in results if not ok]
        env.log.info("attempt %d: last beats %d to %d, %d accepted, %d timed out", attempt,
                     min(eop for eop, _, _ in results), max(eop for eop, _, _ in results), len(accepted),
                     len(timed_out))
        if accepted and timed_out:
            outcome = (accepted, timed_out, results)
            break
        shift += 16 if accepted else -16
        if timed_out:
            await settle(env, period + 2 * TICK)

    if not check.expect(outcome is not None, "a sweep with both outcomes"):
        check.final()
        return
    accepted, timed_out, results = outcome
    check.expect(max(accepted) < min(timed_out),
                 f"outcome not monotonic in the last-beat cycle: accepted {sorted(accepted)}, "
                 f"timed out {sorted(timed_out)}")
    check.equal(min(timed_out) - max(accepted), 1, "cycles between the last accepted and first timed-out beat")
    expiry = max(accepted)
    spans = [expiry - start_cycle for _, _, start_cycle in results]
    env.log.info("expiry at cycle %d, %d to %d cycles after the MRds", expiry, min(spans), max(spans))
    for _, _, start_cycle in results:
        check.expect(period <= expiry - start_cycle <= period + TICK,
                     f"expiry {expiry - start_cycle} cycles after the MRd at {start_cycle}, window "
                     f"[{period}, {period + TICK}]")
    await expect_errors(env, port, bits(cfg.ERR_CPL_TIMEOUT, cfg.ERR_UNEXP_CPL), "after the sweep")
    check.final()


# =============================================================================
# DR-01: completion fence against acceptance
# =============================================================================
@cocotb.test()
async def fence_before_split_completions(dut):
    """A device write with a slow BRESP, then split completions of a host read: no R beat before the BRESP."""
    env = Env(dut)
    port = seed_port(env)
    book = ReadBook(env)
    completer = Completer(env, port, rcb=64, mps=128, random_split=True)
    completer.hold = True
    env.links[port].line_rate = False
    await start(env, ctrl_value(trigger=cfg.TRIG_ANY_UNCOR))
    check = env.checker
    ahead = 0
    trials = 10
    for trial in range(trials):
        delay = (40, 120, 200)[trial % 3] if trial < 6 else env.rng.randint(40, 200)
        env.memory.b_delay = (delay, delay)
        offset = 0x4000 * (trial + 1) + 0x40 * env.rng.randrange(4)
        fill(env, port, offset, 256)
        task = env.host.start_read(env.host_address(port, 0, offset), 256, arid=trial % 4)
        await wait_for(env, lambda: len(completer.held) >= 1, 500, "MRd on TX")
        mrd = completer.held.pop(0)
        address = SYSTEM_MEMORY + 0x1000 * trial + 0x20
        write, _ = device_write(env, port, address, 64)
        items = completer.answer(mrd, rng=None) if trial % 2 else completer.answer(mrd)
        check.expect(len(items) >= 2, f"trial {trial}: read answered in {len(items)} completions")
        await wait_tasks(env, [task], 2000, f"trial {trial}: read")
        await wait_for(env, lambda: all(item.eop_cycle for item in items), 100, "completions taken")
        records = [record for record in env.memory.writes if record.address == address & ~31]
        await wait_for(env, lambda: records and records[-1].b_cycle is not None, 500, f"trial {trial}: BRESP")
        read = book.find(env.host_address(port, 0, offset))
        book.expect_model(read, f"trial {trial}")
        if records and records[-1].b_cycle is not None and read.done:
            b_cycle = records[-1].b_cycle
            ahead += items[-1].eop_cycle < b_cycle
            check.expect(read.first_present > b_cycle,
                         f"trial {trial}: first R beat at {read.first_present}, BRESP of the earlier device write "
                         f"at {b_cycle} (BRESP delay {delay})")
    check.expect(ahead >= trials // 2, f"only {ahead} of {trials} trials had every completion before the BRESP")
    await env.finish()


# =============================================================================
# DR-03: tag reuse while the R engine waits
# =============================================================================
@cocotb.test()
async def tag_reuse_with_rready_low(dut):
    """A 2 KB read held on R while later reads reuse its tags; every read returns its data once."""
    env = Env(dut)
    port = seed_port(env)
    book = ReadBook(env)
    tx = TxBook(env)
    completer = Completer(env, port, random_split=True)
    r_channel = env.host.axi.read_if.r_channel
    await start(env, ctrl_value(mrrs=512))
    check = env.checker

    # 2 KB read with R stopped
    r_channel.pause = True
    big_offset = 0x30000
    fill(env, port, big_offset, 2048)
    big_task = env.host.start_read(env.host_address(port, 0, big_offset), 2048, arid=1)
    await wait_for(env, lambda: len(completer.seen) >= 4, 1000, "four MRds of the 2 KB read")
    await wait_for(env, lambda: env.links[port].idle(), 2000, "completions of the 2 KB read")
    await settle(env, 50)
    big_tags = tx.tags(port)
    big = book.find(env.host_address(port, 0, big_offset))
    check.equal(len(big.beats), 0, "R beats with RREADY low")

    # Drain all but a few beats
    r_channel.pause = False
    await wait_for(env, lambda: len(big.beats) >= 240, 2000, "240 beats of the 2 KB read")
    r_channel.pause = True
    await settle(env, 10)
    owed = 256 - len(big.beats)
    env.log.info("2 KB read owes %d beats with R stopped", owed)

    # Thirty more MRds from fifteen reads
    tasks = []
    reuse_from = now()
    for index in range(15):
        offset = 0x40000 + 0x1000 * index + 0x1F8
        fill(env, port, offset, 16)
        tasks.append(env.host.start_read(env.host_address(port, 0, offset), 16, arid=2 + index))
    await wait_for(env, lambda: len(completer.seen) >= 34, 3000, "thirty MRds of the later reads")
    await wait_for(env, lambda: env.links[port].idle(), 2000, "completions of the later reads")
    await settle(env, 50)
    later_tags = tx.tags(port, after=reuse_from)
    reused = sorted(set(later_tags) & set(big_tags))
    check.expect(not big.done, "2 KB read finished before R was released")
    check.expect(len(reused) > 0, f"no tag of the 2 KB read ({big_tags}) reused by the later MRds ({later_tags})")
    env.log.info("tags of the 2 KB read %s, reused %s", big_tags, reused)

    r_channel.pause = False
    await wait_tasks(env, tasks + [big_task], 3000, "reads after R released")
    for read in book.reads:
        book.expect_model(read, "after R released")
    await env.finish()


# =============================================================================
# DR-04: configuration retry status
# =============================================================================
def ecam(bus, device, function, register):
    return ECAM_HOST | (bus << 20) | (device << 15) | (function << 12) | (register << 2)


@cocotb.test()
async def crs_visibility_and_retries(dut):
    """An endpoint answering CRS N times, with visibility on and off, for reads and writes."""
    env = Env(dut)
    port = 0
    bus = 1
    tx = TxBook(env)
    link = env.links[port]
    endpoint = env.endpoints[port]
    await start(env, [ctrl_value(crs_vis=True), ctrl_value()])
    check = env.checker
    control = cfg.port_base(port) + cfg.CTRL

    async def attempt(what, crs, expected_requests, request):
        link.crs_remaining = crs
        before = len(tx.requests[port])
        result = await request
        link.crs_remaining = 0
        sent = tx.requests[port][before:]
        check.equal(len(sent), expected_requests, f"{what}: configuration requests sent")
        tags = [int(record.tlp.tag) for record in sent]
        for first, second in zip(tags, tags[1:]):
            check.expect(first != second, f"{what}: retry reused tag {first}")
        return result

    vendor = endpoint.vendor_id | (endpoint.device_id << 16)

    # Visibility on
    result = await attempt("visible Vendor ID, 4 bytes", 3, 1, env.host.read(ecam(bus, 0, 0, 0), 4, arid=1, size=2))
    check.equal((int.from_bytes(result.data, "little"), int(result.resp)), (0xFFFF0001, OKAY),
                "visible Vendor ID, 4 bytes")
    result = await attempt("visible Vendor ID, 2 bytes", 1, 1, env.host.read(ecam(bus, 0, 0, 0), 2, arid=1, size=1))
    check.equal((bytes(result.data), int(result.resp)), (b"\x01\x00", OKAY), "visible Vendor ID, 2 bytes")
    result = await attempt("Device ID bytes, visibility on", 2, 3,
                           env.host.read(ecam(bus, 0, 0, 0) + 2, 2, arid=2, size=1))
    check.equal((bytes(result.data), int(result.resp)), ((vendor >> 16).to_bytes(2, "little"), OKAY),
                "Device ID bytes, visibility on")
    expected = await endpoint.read_config_register(2)
    result = await attempt("class code, visibility on", 2, 3, env.host.read(ecam(bus, 0, 0, 2), 4, arid=3, size=2))
    check.equal((int.from_bytes(result.data, "little"), int(result.resp)), (expected, OKAY),
                "class code, visibility on")
    response = await attempt("write, visibility on", 2, 3,
                             env.host.write(ecam(bus, 0, 0, 15), b"\x5A\x00\x00\x00", awid=4, size=2))
    check.equal(int(response.resp), OKAY, "write retried to success: BRESP")
    check.equal(endpoint.interrupt_line, 0x5A, "register written after the retries")

    # Visibility off
    await env.write_reg(control, ctrl_value())
    result = await attempt("Vendor ID, visibility off", 2, 3, env.host.read(ecam(bus, 0, 0, 0), 4, arid=5, size=2))
    check.equal((int.from_bytes(result.data, "little"), int(result.resp)), (vendor, OKAY),
                "Vendor ID, visibility off")

    # Retries running out
    await env.write_reg(cfg.port_base(port) + cfg.CRS_RETRY, 3)
    result = await attempt("read past the retry count", 10, 4, env.host.read(ecam(bus, 0, 0, 0), 4, arid=6, size=2))
    check.equal((bytes(result.data), int(result.resp)), (b"\xff" * 4, OKAY), "read past the retry count")
    response = await attempt("write past the retry count", 10, 4,
                             env.host.write(ecam(bus, 0, 0, 15), b"\xA5\x00\x00\x00", awid=7, size=2))
    check.equal(int(response.resp), OKAY, "write past the retry count: BRESP")
    check.equal(endpoint.interrupt_line, 0x5A, "register after a write answered UR")
    await env.write_reg(control, ctrl_value(crs_vis=True))
    result = await attempt("visible, other register, past the retry count", 10, 4,
                           env.host.read(ecam(bus, 0, 0, 2), 4, arid=8, size=2))
    check.equal((bytes(result.data), int(result.resp)), (b"\xff" * 4, OKAY),
                "visible, other register, past the retry count")
    await env.finish()


# =============================================================================
# DR-05: read latency with the other port streaming R
# =============================================================================
AR_TARGET = 6
RLAST_TARGET = 4


@cocotb.test()
async def read_latency_other_port_streaming(dut):
    """One- and two-beat reads to an idle port while the other port streams R data."""
    env = Env(dut)
    quiet = seed_port(env)
    busy = 1 - quiet
    book = ReadBook(env)
    tx = TxBook(env)
    Completer(env, quiet)
    Completer(env, busy, random_split=True)
    await start(env, ctrl_value())
    check = env.checker
    fill(env, busy, 0x40000, 0x4000)
    state = {"run": True}

    async def stream():
        tasks = []
        index = 0
        while state["run"]:
            if sum(1 for task in tasks if not task.done()) < 2:
                offset = 0x40000 + 0x100 * (index % 64)
                tasks.append(env.host.start_read(env.host_address(busy, 0, offset), 256, arid=40 + index % 8))
                index += 1
            await settle(env, 1)
        await wait_tasks(env, tasks, 4000, "streaming reads")

    streamer = cocotb.start_soon(stream())
    await settle(env, 200)
    rlast = []
    ar_to_tx = []
    for index in range(40):
        beats = (1, 2)[index % 2]
        offset = 0x1000 * index + 0x10 * env.rng.randrange(64) + (8 * env.rng.randrange(2) if beats == 1 else 0)
        data = fill(env, quiet, offset, 8 * beats)
        address = env.host_address(quiet, 0, offset)
        task = env.host.start_read(address, 8 * beats, arid=index % 8)
        await wait_tasks(env, [task], 1000, f"read {index}")
        check.equal(bytes(task.result().data), data, f"read {index} data")
        read = book.find(address)
        completion = env.links[quiet].rx_log[-1]
        record = tx.for_address(quiet, env.pcie_address(quiet, 0, offset & ~3))[-1]
        streaming = [entry for entry in env.host.monitor.r_log
                     if entry["id"] >= 40 and completion.eop_cycle - 8 <= entry["cycle"] <= read.last_present]
        check.expect(streaming, f"read {index}: other port streamed no R beat around the completion")
        rlast.append(read.last_present - completion.eop_cycle)
        ar_to_tx.append(record.present_cycle - read.ar_cycle)
        await settle(env, env.rng.randint(3, 20))
    state["run"] = False
    await streamer
    env.log.info("last completion beat to RLAST: max %d, AR to TX header: max %d", max(rlast), max(ar_to_tx))
    check.expect(max(rlast) <= RLAST_TARGET, f"last completion beat to RLAST {max(rlast)} cycles with the other port "
                                             f"streaming, target {RLAST_TARGET} ({rlast})")
    check.expect(max(ar_to_tx) <= AR_TARGET, f"AR to first TX header beat {max(ar_to_tx)} cycles, target {AR_TARGET}")
    await env.finish()


# =============================================================================
# DR-06: late completion of a timed-out read
# =============================================================================
def reads_after(book, cycle):
    return [read for read in book.reads if read.ar_cycle >= cycle]


@cocotb.test()
async def timeout_tag_reuse_late_completion(dut):
    """Fatal-only trigger: read A's tag value stays unused until link down, and A's very late completion is dropped."""
    env = Env(dut)
    detach_scoreboard(env)
    port = seed_port(env)
    book = ReadBook(env)
    tx = TxBook(env)
    completer = Completer(env, port)
    cto = 50
    period = cto * TICK
    await start(env, ctrl_value(trigger=cfg.TRIG_FATAL_ONLY), cto=cto)
    check = env.checker

    # Read A times out
    a_offset = 0x1040
    completer.hold = True
    fill(env, port, a_offset, 16)
    task = env.host.start_read(env.host_address(port, 0, a_offset), 16, arid=1)
    await wait_for(env, lambda: len(completer.held) >= 1, 500, "MRd of read A")
    late = completer.held.pop(0)
    completer.hold = False
    record = tx.for_address(port, env.pcie_address(port, 0, a_offset))[-1]
    value = int(record.tlp.tag)
    await wait_tasks(env, [task], period + TICK + 400, "read A")
    read_a = book.find(env.host_address(port, 0, a_offset))
    book.expect_failed(read_a, "read A")
    check.equal(await port_state(env, port), STATE_NORMAL, "port state after a timeout with trigger fatal-only")

    # Reads past the end of the former two-period quarantine
    base = await paced_reads(env, port, record.sop_cycle + 2 * period + period // 2, base=0x80000,
                             what="reads before the late completion")

    # A's completion among held reads of A's shape. It goes with the batch
    # that holds A's tag value if one does, which the rule forbids, ahead of
    # that read's completion, or else with the second batch.
    late_item = None
    for number in range(2):
        batch = HeldBatch(env, completer, port, 16, base)
        base = batch.next_base
        tags = await batch.issue(tx)
        check.equal(len(tags), 16, f"batch {number}: MRds in flight with one value timed out")
        carries = value in tags or number == 1
        extra = completer.completions(late) if carries else []
        items = await batch.answer(extra=extra, before_tag=value, what=f"batch {number}")
        if carries:
            late_item = items[0]
            break
    if check.expect(late_item is not None and late_item.eop_cycle is not None, "A's late completion taken"):
        lateness = late_item.eop_cycle - record.sop_cycle
        env.log.info("A's completion ended %d cycles (%.2f periods) after its MRd", lateness, lateness / period)
        check.expect(lateness > 2 * period + 2 * TICK,
                     f"A's completion {lateness} cycles after its MRd, not later than two timeout periods")
        await settle(env, 40)
        await expect_dropped(env, port, late_item, "A's late completion", others=bits(cfg.ERR_CPL_TIMEOUT))

    # Reads to four timeout periods after A's MRd
    base = await paced_reads(env, port, record.sop_cycle + 4 * period + 2 * TICK, base=base,
                             what="reads after the late completion")
    used = tx.tags_between(port, record.sop_cycle + 1, now())
    check.expect(value not in used, f"tag {value} of read A used again before the link went down")
    missing = sorted(TAG_VALUES - {value} - set(used))
    check.expect(not missing, f"values {missing} never used in {len(used)} MRds, so the quarantine was not exercised")
    env.log.info("%d MRds over %d cycles after read A's MRd, none on tag %d", len(used), now() - record.sop_cycle,
                 value)
    for read in book.reads[1:]:
        book.expect_model(read, "reads while A's value is out of use")
    check.equal(await port_state(env, port), STATE_NORMAL, "port state before the link down")
    await expect_errors(env, port, bits(cfg.ERR_CPL_TIMEOUT, cfg.ERR_UNEXP_CPL), "before the link down")

    # Link down and release return the value
    await clear_errors(env, port)
    await relink(env, port, down=40, release=True, what="link down after the reads")
    await expect_errors(env, port, bits(cfg.ERR_LINK_DOWN), "after the link down")
    relinked = now()
    await read_stream(env, port, 64, size=16, in_flight=8, base=base, low=0x40,
                      stop=lambda: value in tx.tags(port, after=relinked), what="reads until the value returns")
    check.expect(value in tx.tags(port, after=relinked), f"tag {value} not used again after the link returned")
    await settle(env, 100)
    for read in reads_after(book, relinked):
        book.expect_model(read, "reads after the link returned")
    await expect_errors(env, port, bits(cfg.ERR_LINK_DOWN), "at the end")
    check.final()


# =============================================================================
# Completions of timed-out reads three to six periods late
# =============================================================================
def run_setup():
    """Port and trigger from the run seed: seed 1 is port 1 with FATAL_ONLY, seed 2 port 0 with OFF."""
    seed = run_seed()
    return seed % 2, cfg.TRIG_FATAL_ONLY if seed == 1 else cfg.TRIG_OFF


def disable_rises(pins, port, after):
    return [cycle for cycle, level in pins.link_disable[port] if level == 1 and cycle > after]


@cocotb.test()
async def very_late_completion_reads(dut):
    """Four reads time out and their completions arrive 3 to 6 periods late among newer reads of the same shape."""
    env = Env(dut)
    detach_scoreboard(env)
    port, trigger = run_setup()
    env.log.info("port %d, trigger %d", port, trigger)
    book = ReadBook(env)
    tx = TxBook(env)
    pins = PinWatch(env)
    completer = Completer(env, port)
    cto = 50
    period = cto * TICK
    await start(env, ctrl_value(trigger=trigger), cto=cto)
    check = env.checker
    started = now()

    # Four reads time out
    completer.hold = True
    offsets = [0x1000 * (index + 1) + 0x40 for index in range(4)]
    tasks = []
    for index, offset in enumerate(offsets):
        fill(env, port, offset, 16)
        tasks.append(env.host.start_read(env.host_address(port, 0, offset), 16, arid=index))
        await settle(env, 37)
    await wait_for(env, lambda: len(completer.held) >= 4, 1000, "MRds of the four reads")
    old = []
    for offset in offsets:
        address = env.pcie_address(port, 0, offset)
        record = tx.for_address(port, address)[-1]
        mrd = next(tlp for tlp in completer.held if int(tlp.address) == address)
        old.append((record, mrd))
    completer.held.clear()
    completer.hold = False
    values = [int(record.tlp.tag) for record, _ in old]
    await wait_tasks(env, tasks, period + 2 * TICK + 400, "the four reads")
    for offset in offsets:
        book.expect_failed(book.find(env.host_address(port, 0, offset)), "timed-out read")

    # Late completions among held reads of the same shape
    base = 0x80000
    for index, (record, mrd) in enumerate(old):
        due = record.sop_cycle + (3 + index) * period + period // 4 + env.rng.randrange(period // 4)
        base = await paced_reads(env, port, due, base, what=f"reads before late completion {index}")
        await clear_errors(env, port)
        late_item = None
        for number in range(2):
            batch = HeldBatch(env, completer, port, 16, base)
            base = batch.next_base
            tags = await batch.issue(tx)
            check.equal(len(tags), 16, f"late completion {index}, batch {number}: MRds in flight")
            carries = values[index] in tags or number == 1
            items = await batch.answer(extra=completer.completions(mrd) if carries else [], before_tag=values[index],
                                       what=f"late completion {index}, batch {number}")
            if carries:
                late_item = items[0] if items else None
                break
        if not check.expect(late_item is not None and late_item.eop_cycle is not None,
                            f"late completion {index} taken"):
            continue
        lateness = late_item.eop_cycle - record.sop_cycle
        env.log.info("completion of timed-out read %d on tag %d ended %.2f periods after its MRd", index,
                     values[index], lateness / period)
        check.expect(lateness >= (3 + index) * period,
                     f"late completion {index} only {lateness} cycles after its MRd")
        await settle(env, 40)
        await expect_dropped(env, port, late_item, f"completion of read {index}, {lateness / period:.1f} periods late")
        check.equal(await port_state(env, port), STATE_NORMAL, f"port state after late completion {index}")

    # Values and data
    first = max(record.sop_cycle for record, _ in old) + 1
    used = tx.tags_between(port, first, now())
    check.expect(not set(values) & set(used),
                 f"timed-out values {sorted(set(values) & set(used))} used again before the link went down")
    missing = sorted(TAG_VALUES - set(values) - set(used))
    check.expect(not missing, f"values {missing} never used in {len(used)} newer MRds")
    env.log.info("%d newer MRds over %d cycles, timed-out values %s unused", len(used), now() - first, values)
    newer = [read for read in book.reads if read.ar_cycle > first]
    check.expect(len(newer) >= 128, f"only {len(newer)} newer reads")
    for read in newer:
        book.expect_model(read, "newer read")
    check.equal(await port_state(env, port), STATE_NORMAL, "port state at the end")
    check.equal(disable_rises(pins, port, started), [], "link_disable rises after the port came up")
    await expect_errors(env, port, bits(cfg.ERR_UNEXP_CPL), "at the end")
    await expect_errors(env, 1 - port, 0, "other port at the end")
    check.final()


# =============================================================================
# Every tag value of a port timed out
# =============================================================================
STALL_SLACK = 8


@cocotb.test()
async def tag_pool_dry(dut):
    """Thirty-two unanswered reads time out in two rounds: one host stall, then containment or a wait for link down."""
    env = Env(dut)
    detach_scoreboard(env)
    port, trigger = run_setup()
    env.log.info("port %d, trigger %d", port, trigger)
    other = 1 - port
    fatal = trigger == cfg.TRIG_FATAL_ONLY
    book = ReadBook(env)
    tx = TxBook(env)
    pins = PinWatch(env)
    completer = Completer(env, port)
    completer.hold = True
    Completer(env, other, random_split=True)
    cto = 50
    period = cto * TICK
    await start(env, ctrl_value(trigger=trigger), cto=cto)
    check = env.checker
    base = cfg.port_base(port)

    # irq_err shows the port's host stall bit only
    await env.write_reg(base + cfg.ERR_MASK, ALL_ERRORS & ~bits(cfg.ERR_HOST_STALL))
    await env.write_reg(cfg.port_base(other) + cfg.ERR_MASK, ALL_ERRORS)

    # Other port streams reads throughout
    fill(env, other, 0x40000, 0x4000)
    streaming = {"run": True}
    other_tasks = []

    async def stream():
        index = 0
        while streaming["run"]:
            if sum(1 for task in other_tasks if not task.done()) < 2:
                offset = 0x40000 + 0x100 * (index % 64) + 8 * env.rng.randrange(8)
                other_tasks.append(env.host.start_read(env.host_address(other, 0, offset), 64,
                                                       arid=48 + index % 8))
                index += 1
            await settle(env, env.rng.randint(20, 80))

    streamer = cocotb.start_soon(stream())

    def other_answered(first, last):
        return [read for read in book.reads if read.port == other and read.done and first <= read.last_present <= last]

    # Two rounds of sixteen unanswered reads
    rounds = []
    for number in range(2):
        issued = now()
        tasks = []
        addresses = []
        for index in range(16):
            offset = 0x10000 * (number + 1) + 0x1000 * index + 0x40
            fill(env, port, offset, 8)
            addresses.append(env.host_address(port, 0, offset))
            tasks.append(env.host.start_read(addresses[-1], 8, arid=16 * number + index))
        await wait_for(env, lambda: len(completer.held) >= 16, 2000, f"round {number}: sixteen MRds")
        await settle(env, 200)
        records = [record for record in tx.requests[port] if record.sop_cycle >= issued]
        check.equal(len(records), 16, f"round {number}: MRds in flight")
        if records:
            env.log.info("round %d: MRds from cycle %d to %d on tags %s", number, records[0].sop_cycle,
                         records[-1].sop_cycle, sorted(int(record.tlp.tag) for record in records))
        completer.held.clear()
        await wait_tasks(env, tasks, period + 2 * TICK + 600, f"round {number}: timed-out reads")
        for address in addresses:
            book.expect_failed(book.find(address), f"round {number}")
        rounds.append((issued, records))
        if number == 0:
            await settle(env, 20)
            await expect_errors(env, port, bits(cfg.ERR_CPL_TIMEOUT), "after sixteen timeouts")
            check.equal(pins.irq_after(issued), None, "host stall raised with sixteen values timed out")
            check.equal(await port_state(env, port), STATE_NORMAL, "port state after sixteen timeouts")
    first_tags = {int(record.tlp.tag) for record in rounds[0][1]}
    second_tags = {int(record.tlp.tag) for record in rounds[1][1]}
    check.equal(sorted(first_tags & second_tags), [], "values of round one used again in round two")
    check.equal(first_tags | second_tags, set(TAG_VALUES), "values of both rounds")

    # One host stall when the last value times out
    second_issued, second_records = rounds[1]
    last_start = max(record.sop_cycle for record in second_records)
    await wait_for(env, lambda: pins.irq_after(second_issued) is not None, 2 * TICK, "host stall on irq_err")
    stall = pins.irq_after(second_issued)
    if stall is not None:
        env.log.info("host stall on irq_err %d cycles after the last MRd", stall - last_start)
        check.expect(last_start + period < stall <= last_start + period + TICK + STALL_SLACK,
                     f"host stall on irq_err {stall - last_start} cycles after the last MRd, window "
                     f"({period}, {period + TICK}] plus {STALL_SLACK}")
    await expect_errors(env, port, bits(cfg.ERR_CPL_TIMEOUT, cfg.ERR_HOST_STALL), "with every value timed out")
    await env.write_reg(base + cfg.ERR_STATUS, bits(cfg.ERR_HOST_STALL))
    await settle(env, 10)
    check.equal(int(dut.irq_err.value), 0, "irq_err after the host stall bit is cleared")

    late_address = env.host_address(port, 0, 0x30040)
    fill(env, port, 0x30040, 8)
    if fatal:
        # Containment, a read answered locally, release
        await wait_state(env, port, STATE_CONTAINED, 400, "host stall contains the port")
        rises = disable_rises(pins, port, second_issued)
        check.expect(rises and stall is not None and stall - 2 <= rises[0] <= stall + 50,
                     f"link_disable rises {rises} with the host stall at {stall}")
        contained = now()
        sent = len(tx.requests[port])
        task = env.host.start_read(late_address, 8, arid=40)
        await wait_tasks(env, [task], 400, "read to the contained port")
        book.expect_failed(book.find(late_address), "read to the contained port")
        await settle(env, 1000)
        check.equal(len(tx.requests[port]), sent, "MRds sent while contained")
        answered = other_answered(contained, now())
        check.expect(len(answered) >= 4, f"other port answered {len(answered)} reads while the port was contained")
        await relink(env, port, down=0, release=True, what="release after the host stall")
    else:
        # A read that waits until the link goes down
        check.equal(await port_state(env, port), STATE_NORMAL, "port state with every value timed out")
        sent = len(tx.requests[port])
        waiting_from = now()
        task = env.host.start_read(late_address, 8, arid=40)
        await settle(env, 2 * period)
        check.expect(not task.done(), "read to a port with every value timed out answered while the link is up")
        check.equal(len(tx.requests[port]), sent, "MRds sent with every value timed out")
        check.equal(await port_state(env, port), STATE_NORMAL, "port state while the read waits")
        check.equal(int(getattr(dut, f"pcie{port}_link_disable").value), 0, "link_disable while the read waits")
        env.log.info("other port answered %d reads while the read waited",
                     len(other_answered(waiting_from, now())))
        down_at = now()
        await relink(env, port, down=40, what="link down with a read waiting")
        if check.expect(task.done(), "waiting read answered at the link down"):
            result = task.result()
            check.equal(int(result.resp), SLVERR, "waiting read answered with the contained response")
            read = book.find(late_address)
            if check.expect(read is not None and read.done, "waiting read on R"):
                check.expect(read.first_present > down_at,
                             f"waiting read answered at {read.first_present}, before the link down at {down_at}")
    check.equal(await port_state(env, port), STATE_NORMAL, "port state after the link returned")

    # Every value usable again
    completer.hold = False
    completer.held.clear()
    relinked = now()
    await read_stream(env, port, 96, size=16, in_flight=16, base=0x80000, low=0x40, arid_base=32,
                      stop=lambda: set(tx.tags(port, after=relinked)) >= TAG_VALUES, what="reads after the relink")
    seen = set(tx.tags(port, after=relinked))
    check.equal(sorted(TAG_VALUES - seen), [], "values not used again after the link returned")
    await settle(env, 100)
    for read in book.reads:
        if read.port == port and read.ar_cycle >= relinked:
            book.expect_model(read, "read after the link returned")

    streaming["run"] = False
    await streamer
    await wait_tasks(env, other_tasks, 2000, "other port's reads")
    other_reads = [read for read in book.reads if read.port == other]
    check.expect(len(other_reads) >= 50, f"only {len(other_reads)} reads on the other port")
    for read in other_reads:
        book.expect_model(read, "other port's read")
    check.equal([rise for rise in pins.irq_rise if rise >= second_issued], [stall], "irq_err rises (host stall only)")
    expected = bits(cfg.ERR_CPL_TIMEOUT) if fatal else bits(cfg.ERR_CPL_TIMEOUT, cfg.ERR_LINK_DOWN)
    await expect_errors(env, port, expected, "at the end")
    await expect_errors(env, other, 0, "other port at the end")
    check.final()


# =============================================================================
# DR-11: sixteen reads in flight at every MRRS
# =============================================================================
@cocotb.test()
async def sixteen_reads_each_mrrs(dut):
    """Sixteen MRds in flight on one port at MRRS 128, 256 and 512, from short and from boundary-crossing reads."""
    env = Env(dut)
    port = seed_port(env)
    book = ReadBook(env)
    tx = TxBook(env)
    completer = Completer(env, port, random_split=True)
    completer.hold = True
    await start(env, ctrl_value())
    check = env.checker
    base = 0x10000
    for mrrs in (128, 256, 512):
        await env.write_reg(cfg.port_base(port) + cfg.CTRL, ctrl_value(mrrs=mrrs))
        shapes = []
        for index in range(16):
            start_offset = env.rng.randrange(1, mrrs - 24)
            shapes.append((start_offset, 24 - start_offset % 8))
        for index in range(8):
            start_offset = mrrs - env.rng.randrange(17, 40)
            shapes.append((start_offset, 56 - start_offset % 8))
        for label, group in (("three-beat reads", shapes[:16]), ("reads across an MRRS boundary", shapes[16:])):
            tasks = []
            before = len(tx.requests[port])
            for start_offset, length in group:
                offset = base + start_offset
                base += 0x1000
                fill(env, port, offset, length)
                tasks.append(env.host.start_read(env.host_address(port, 0, offset), length, arid=len(tasks)))
            await wait_for(env, lambda: len(completer.held) >= 16, 2000, f"MRRS {mrrs}, {label}: 16 MRds")
            await settle(env, 100)
            check.equal(len(tx.requests[port]) - before, 16, f"MRRS {mrrs}, {label}: MRds in flight")
            mrds = list(completer.held)
            completer.held.clear()
            env.rng.shuffle(mrds)
            for mrd in mrds:
                completer.answer(mrd)
            await wait_tasks(env, tasks, 3000, f"MRRS {mrrs}, {label}")
    for read in book.reads:
        book.expect_model(read, "sixteen reads")
    await env.finish()


# =============================================================================
# DR-12: device read waiting across a stamp wrap
# =============================================================================
STAMP_WRITES = 200


@cocotb.test()
async def device_read_waits_past_stamp_wrap(dut):
    """A device MRd waits for a staging slot while 200 posted writes retire, and is still served."""
    env = Env(dut)
    port = seed_port(env)
    await start(env, ctrl_value())
    check = env.checker
    link = env.links[port]
    rid = env.device_id(port)
    area = SYSTEM_MEMORY + 0x40000

    def port_reads():
        return [record for record in env.memory.read_log if record.arid // 16 == port]

    env.memory.r_pacer.busy = 1.0
    for index in range(16):
        link.send(make_mrd(area + 0x200 * index, 512, rid, index))
    await wait_for(env, lambda: len(port_reads()) >= 16, 3000, "sixteen staging slots taken")
    waiting = make_mrd(area + 0x4000 + 0x40, 64, rid, 16)
    link.send(waiting)
    await settle(env, 100)
    check.equal(len(port_reads()), 16, "memory reads with every staging slot busy")

    for index in range(STAMP_WRITES):
        link.send(make_mwr(area + 0x8000 + 4 * index, index.to_bytes(4, "little"), rid))
    written = lambda: sum(1 for record in env.memory.writes
                          if record.awid == port and record.b_cycle is not None and record.address >= area + 0x8000)
    await wait_for(env, lambda: written() >= STAMP_WRITES, 30000, "posted writes retired")
    await settle(env, 200)
    check.equal(written(), STAMP_WRITES, "posted writes answered on the memory port")
    check.equal(len(port_reads()), 16, "memory reads while the writes retired (the MRd still waits)")

    env.memory.r_pacer.busy = 0.0
    await env.quiesce()
    served = [record for record in link.tx_log if int(record.tlp.tag) == 16 and record.tlp.has_data()]
    check.expect(served, "waiting device MRd never answered")
    await env.finish()


# =============================================================================
# DR-15: configuration completer IDs
# =============================================================================
@cocotb.test()
async def config_completer_ids(dut):
    """Configuration completions from 00:00.0 and from a switch's own ID are accepted."""
    env = Env(dut)
    book = ReadBook(env)
    await start(env, ctrl_value(), cto=50)
    check = env.checker
    plan = {}

    def responder(port):
        async def answer(tlp):
            if not is_cfg(tlp):
                return False
            completer, status, data = plan[port]
            with_data = is_cfg_read(tlp) and status == CplStatus.SC
            env.links[port].send(config_completion(tlp, completer, status, data if with_data else None))
            return True
        return answer

    for port in range(2):
        env.links[port].responder = responder(port)

    cases = (
        ("Type 0 read answered by 00:00.0", 0, ecam(1, 0, 0, 4), PcieId(0, 0, 0), CplStatus.SC, "read"),
        ("Type 0 write answered by 00:00.0", 0, ecam(1, 0, 0, 4), PcieId(0, 0, 0), CplStatus.SC, "write"),
        ("Type 0 read on port 1 answered by 00:00.0", 1, ecam(2, 0, 0, 1), PcieId(0, 0, 0), CplStatus.SC, "read"),
        ("Type 1 read answered UR by the switch", 1, ecam(3, 4, 0, 0), PcieId(2, 0, 0), CplStatus.UR, "read"),
        ("Type 1 read answered by the switch", 1, ecam(3, 0, 0, 2), PcieId(2, 0, 0), CplStatus.SC, "read"),
        ("Type 1 write answered UR by the switch", 1, ecam(3, 4, 0, 4), PcieId(2, 0, 0), CplStatus.UR, "write"),
    )
    for index, (what, port, address, completer, status, kind) in enumerate(cases):
        value = 0x5E000000 | (index << 8) | 0x11
        plan[port] = (completer, status, value.to_bytes(4, "little"))
        issued = now()
        if kind == "read":
            result = await env.host.read(address, 4, arid=index, size=2)
            expected = value if status == CplStatus.SC else 0xFFFFFFFF
            check.equal((int.from_bytes(result.data, "little"), int(result.resp)), (expected, OKAY), what)
        else:
            response = await env.host.write(address, b"\x01\x02\x03\x04", awid=index, size=2)
            check.equal(int(response.resp), OKAY, what)
        check.expect(now() - issued < 400, f"{what}: answered after {now() - issued} cycles")
    await env.finish()


# =============================================================================
# DR-18: IDO completion of a read with an older stamped completion
# =============================================================================
@cocotb.test()
async def ido_completion_inherits_stamp(dut):
    """IDO on: a newer IDO completion needing no wait keeps the older completion's stamp."""
    env = Env(dut)
    detach_scoreboard(env)
    port = seed_port(env)
    book = ReadBook(env)
    completer = Completer(env, port, rcb=64, mps=64)
    completer.hold = True
    link = env.links[port]
    link.line_rate = False
    await start(env, ctrl_value(ido=True))
    env.memory.b_delay = (300, 300)
    check = env.checker
    bus = env.endpoints[port].pcie_id.bus
    ido = int(TlpAttr.IDO)
    cases = (
        ("older plain, newer IDO from another function", 128, (0, ido), (0, 1), True),
        ("older IDO from the writer's function, newer IDO from another", 128, (ido, ido), (0, 1), True),
        ("single plain completion", 64, (0,), (1,), True),
        ("single IDO completion from another function (no wait)", 64, (ido,), (1,), False),
    )
    for index, (what, size, attrs, functions, waits) in enumerate(cases):
        offset = 0x2000 * (index + 1)
        fill(env, port, offset, size)
        task = env.host.start_read(env.host_address(port, 0, offset), size, arid=index)
        await wait_for(env, lambda: len(completer.held) >= 1, 500, f"{what}: MRd")
        mrd = completer.held.pop(0)
        address = SYSTEM_MEMORY + 0x10000 + 0x100 * index
        device_write(env, port, address, 32, function=0)
        completions = completer.completions(mrd, attrs=attrs)
        check.equal(len(completions), len(attrs), f"{what}: completions")
        items = []
        for cpl, function in zip(completions, functions):
            cpl.completer_id = PcieId(bus, 0, function)
            items.append(link.send(cpl))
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
                         f"{what}: first R beat at {read.first_present} waited for the BRESP at {b_cycle}")
        await settle(env, 20)
    await expect_errors(env, port, 0, "IDO completions")
    check.final()
