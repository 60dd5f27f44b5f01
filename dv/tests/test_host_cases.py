# =============================================================================
# test_host_cases.py
# Host port ordering, retries and edge cases
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import now
from tb.device import SplitCompleter
from tb.env import BAR_SIZE, ECAM_HOST, HOST_WINDOWS, Env
from tb.tlp import CplStatus, PcieId, Tlp, TlpType, is_cfg, is_mrd, is_mwr

from .cont_support import HeldCompleter, fill_region, join, settle
from .cr_support import CreditGate
from .err_support import wait_for
from .host_write import check_device_memory
from .trk_support import TICK, ctrl_value

SEEDS = {
    "reads_leave_in_ar_order": [1, 2],
    "writes_answer_in_aw_order": [1, 2],
    "read_after_early_b_behind_held_posted": [1, 2],
    "error_status_after_split_completions": [1, 2],
    "crs_retries_back_to_back": [1, 2],
    "page_and_window_edges": [1, 2],
}

OKAY, SLVERR, DECERR = 0, 2, 3
BEAT_BYTES = 8
UNMAPPED = 0x03_0000_0000


def ecam(bus, device, function, register):
    return ECAM_HOST | (bus << 20) | (device << 15) | (function << 12) | (register << 2)


def random_bytes(env, length):
    return bytes(env.rng.getrandbits(8) for _ in range(length))


def beats_of(env, arid, after=0):
    return [entry for entry in env.host.monitor.r_log if entry["id"] == arid and entry["cycle"] >= after]


def sent_since(link, index, test):
    return [record for record in link.tx_log[index:] if test(record.tlp)]


def beat_bytes(entry):
    return entry["data"].to_bytes(BEAT_BYTES, "little")


def split_short_bursts(monitor):
    """Reads of at most two beats whose R beats were not taken back to back."""
    pending = {}
    for entry in monitor.ar_log:
        pending.setdefault(entry["id"], []).append({"ar": entry, "positions": []})
    for position, beat in enumerate(monitor.r_log):
        reads = pending.get(beat["id"], [])
        current = next((read for read in reads if len(read["positions"]) <= read["ar"]["len"]), None)
        if current is not None:
            current["positions"].append(position)
    split = []
    for reads in pending.values():
        for read in reads:
            positions = read["positions"]
            if read["ar"]["len"] <= 1 and positions and positions[-1] - positions[0] != len(positions) - 1:
                split.append((read["ar"]["id"], read["ar"]["cycle"], positions))
    return split


# =============================================================================
# R of one port in AR order across IDs
# =============================================================================
@cocotb.test()
async def reads_leave_in_ar_order(dut):
    """Reads to one port with distinct IDs, answered in reverse, leave R in AR order; other destinations pass."""
    env = Env(dut)
    check = env.checker
    rng = env.rng
    completer = HeldCompleter(env.links[0], rcb=64, mps=128)
    env.links[0].responder = completer
    env.links[1].responder = SplitCompleter(env.links[1], rng, rcb=64, mps=128)
    await env.start(ctrl=ctrl_value(cfg.TRIG_ANY_UNCOR, mrrs=512))

    for round_index in range(3):
        what = f"round {round_index}"
        mark = env.host.monitor.r_log[-1]["cycle"] + 1 if env.host.monitor.r_log else 0

        # Six reads of port 0, 48 beats at most, each one MRd
        reads = []
        for index in range(6):
            length = rng.choice((8, 16, 24, 40, 64))
            offset = 0x10000 * round_index + 0x1000 * index + rng.randrange(0, 0x100, 8)
            window = rng.randrange(2)
            data = fill_region(env, 0, window, offset, length)
            arid = 10 + index
            task = env.host.start_read(env.host_address(0, window, offset), length, arid=arid)
            reads.append((arid, length, data, task, env.pcie_address(0, window, offset)))
        await wait_for(env, lambda: len(completer.held) == len(reads), 1000, f"{what}: MRds of port 0 held")

        # Port 1 and a local answer go past the held reads
        other_data = fill_region(env, 1, 0, 0x2000 + 0x100 * round_index, 32)
        other = env.host.start_read(env.host_address(1, 0, 0x2000 + 0x100 * round_index), 32, arid=20)
        local = env.host.start_read(UNMAPPED, 16, arid=21)
        await join(env, [other, local], 1000, f"{what}: port 1 read and local answer while port 0 is held")
        if other.done() and local.done():
            check.equal((int(other.result().resp), bytes(other.result().data)), (OKAY, other_data),
                        f"{what}: port 1 read while port 0 reads are held")
            check.equal(int(local.result().resp), DECERR, f"{what}: unmapped read while port 0 reads are held")
        held_beats = [entry for arid, *_ in reads for entry in beats_of(env, arid, mark)]
        check.equal(held_beats, [], f"{what}: R beats of port 0 reads before any completion")
        held = list(completer.held)
        completer.held.clear()
        check.equal([int(tlp.address) & ~3 for tlp in held], [pcie & ~3 for *_, pcie in reads],
                    f"{what}: MRds sent in AR order")

        # Completions in reverse request order, port 1 reads meanwhile
        streaming = []
        for index, tlp in enumerate(reversed(held)):
            completer.answer(tlp)
            if index % 2 == 0:
                offset = 0x3000 + 0x40 * index + 0x400 * round_index
                fill_region(env, 1, 1, offset, 24)
                streaming.append(env.host.start_read(env.host_address(1, 1, offset), 24, arid=30 + index))
            await settle(env, rng.randint(0, 12))
        await join(env, [read[3] for read in reads] + streaming, 4000, f"{what}: reads answered")

        # Port 0 beats grouped by read, in AR order
        sequence = [entry["id"] for entry in env.host.monitor.r_log
                    if entry["cycle"] >= mark and 10 <= entry["id"] < 10 + len(reads)]
        expected = []
        for arid, length, *_ in reads:
            expected += [arid] * (length // BEAT_BYTES)
        check.equal(sequence, expected, f"{what}: IDs of port 0 R beats in order")
        for arid, length, data, task, _ in reads:
            if task.done():
                check.equal((int(task.result().resp), bytes(task.result().data)), (OKAY, data),
                            f"{what}: read ID {arid} of {length} bytes")

    # With RREADY high, a burst of one or two beats holds R from its first beat to RLAST
    short = [entry for entry in env.host.monitor.ar_log if entry["len"] <= 1]
    check.expect(len(short) >= 6, f"reads of at most two beats: {len(short)}")
    check.equal(split_short_bursts(env.host.monitor), [], "reads of at most two beats split on R")
    await env.finish()


# =============================================================================
# B of one port in AW order across IDs
# =============================================================================
class ConfigWriteHold:
    """Keeps configuration writes from the endpoint until the test lets them through."""

    def __init__(self, link):
        self.link = link
        self.held = []

    async def __call__(self, tlp):
        if tlp.fmt_type != TlpType.CFG_WRITE_0:
            return False
        self.held.append(tlp)
        return True

    async def release(self):
        held, self.held = self.held, []
        for tlp in held:
            await self.link._function(tlp)


@cocotb.test()
async def writes_answer_in_aw_order(dut):
    """Writes behind a waiting configuration write of their port get B after it; other destinations go past."""
    env = Env(dut)
    check = env.checker
    rng = env.rng
    hold = ConfigWriteHold(env.links[0])
    env.links[0].responder = hold
    await env.start(ctrl=ctrl_value(cfg.TRIG_ANY_UNCOR))
    endpoint = env.endpoints[0]
    monitor = env.host.monitor

    for round_index in range(3):
        what = f"round {round_index}"
        line = 0x30 + round_index
        b_mark = len(monitor.b_log)
        tx_mark = len(env.links[0].tx_log)

        # The configuration write waits for its completion, the rest follow at once
        config = env.host.start_write(ecam(1, 0, 0, 15), bytes([line, 0, 0, 0]), awid=1, size=2)
        port0 = [
            env.host.start_write(env.host_address(0, 0, 0x4000 + 0x100 * round_index), random_bytes(env, 64),
                                 awid=2),
            env.host.start_write(env.host_address(0, 1, 0x5004 + 0x100 * round_index), random_bytes(env, 24),
                                 awid=3, mask=[rng.random() < 0.6 for _ in range(24)]),
        ]
        others = [
            env.host.start_write(env.host_address(1, 0, 0x6000 + 0x100 * round_index), random_bytes(env, 32),
                                 awid=4),
            env.host.start_write(UNMAPPED, random_bytes(env, 16), awid=5),
            env.host.start_write(ecam(9, 0, 0, 15), bytes(4), awid=6, size=2),
        ]
        await join(env, others, 1500, f"{what}: writes to port 1, unmapped and unrouted")
        await wait_for(env, lambda: len(hold.held) == 1, 1000, f"{what}: configuration write held at the device")
        await settle(env, 300)
        check.equal([task.done() for task in [config] + port0], [False, False, False],
                    f"{what}: port 0 writes answered while the configuration write waits")
        check.equal([int(task.result().resp) for task in others if task.done()], [OKAY, DECERR, OKAY],
                    f"{what}: answers of the other destinations")

        await hold.release()
        await join(env, [config] + port0, 2000, f"{what}: port 0 writes answered")
        for task, name in zip([config] + port0, ("configuration write", "first memory write", "second memory write")):
            if task.done():
                check.equal(int(task.result().resp), OKAY, f"{what}: {name} BRESP")
        order = [entry["id"] for entry in monitor.b_log[b_mark:] if entry["id"] in (1, 2, 3)]
        check.equal(order, [1, 2, 3], f"{what}: B order of port 0 writes")
        check.equal(endpoint.interrupt_line, line, f"{what}: register written by the configuration write")
        configs = sent_since(env.links[0], tx_mark, lambda tlp: tlp.fmt_type == TlpType.CFG_WRITE_0)
        check.equal(len(configs), 1, f"{what}: configuration writes sent")
    await env.quiesce()
    check_device_memory(env)
    await env.finish()


# =============================================================================
# Read after an early B whose MemWr waits for posted credits
# =============================================================================
@cocotb.test()
async def read_after_early_b_behind_held_posted(dut):
    """A write split at MPS with sparse strobes gets B while its MemWr waits; a read after the B follows it."""
    env = Env(dut)
    check = env.checker
    rng = env.rng
    port = 0
    link = env.links[port]
    link.responder = SplitCompleter(link, rng, rcb=64, mps=128)
    env.links[1].responder = SplitCompleter(env.links[1], rng, rcb=64, mps=128)
    link.set_credits(ph=2)
    gate = CreditGate(link, heads=("ph",))
    await env.start(ctrl=ctrl_value(cfg.TRIG_ANY_UNCOR, mps=128))
    monitor = env.host.monitor

    for round_index in range(3):
        what = f"round {round_index}"
        window = round_index % 2
        page = 0x8000 + 0x1000 * round_index

        # Two writes take the posted header credits, which are then held
        gate.closed = True
        mark = len(link.tx_log)
        for index in range(2):
            await env.host.write(env.host_address(port, window, page + 0x800 + 0x40 * index), random_bytes(env, 8),
                                 awid=1)
        await wait_for(env, lambda: len(sent_since(link, mark, is_mwr)) == 2, 500, f"{what}: credited MemWr sent")

        # A burst across the 128-byte block at 0x80, strobes sparse on both sides
        start = page + 0x80 - rng.choice((0x14, 0x1C, 0x24, 0x40))
        length = rng.choice((72, 100, 120))
        old = fill_region(env, port, window, start, length)
        new = random_bytes(env, length)
        mask = [rng.random() < 0.55 for _ in range(length)]
        for position in (0x7F - (start & 0x7F), 0x80 - (start & 0x7F)):
            mask[position] = True
        mark = len(link.tx_log)
        response = await env.host.write(env.host_address(port, window, start), new, awid=2, mask=mask)
        b_cycle = monitor.b_log[-1]["cycle"]
        check.equal(int(response.resp), OKAY, f"{what}: BRESP of the held write")
        check.equal(sent_since(link, mark, is_mwr), [], f"{what}: MemWr sent before the posted credits returned")

        # The read after the B, and a read of the other port
        read = env.host.start_read(env.host_address(port, window, start), length, arid=3)
        other_data = fill_region(env, 1, 0, page, 64)
        other = env.host.start_read(env.host_address(1, 0, page), 64, arid=4)
        await join(env, [other], 1000, f"{what}: port 1 read while port 0 posted credits are held")
        await settle(env, 300)
        check.equal(sent_since(link, mark, is_mrd), [], f"{what}: MRd sent while the MemWr before it waits")
        check.expect(not read.done(), f"{what}: read answered while the write before it waits")
        if other.done():
            check.equal((int(other.result().resp), bytes(other.result().data)), (OKAY, other_data),
                        f"{what}: port 1 read")

        gate.open()
        await join(env, [read], 3000, f"{what}: read after the credits returned")
        expected = bytes(fresh if keep else stale for fresh, stale, keep in zip(new, old, mask))
        if read.done():
            check.equal((int(read.result().resp), bytes(read.result().data).hex()), (OKAY, expected.hex()),
                        f"{what}: read returns the written bytes")
        kinds = ["W" if is_mwr(record.tlp) else "R" for record in link.tx_log[mark:]
                 if is_mwr(record.tlp) or is_mrd(record.tlp)]
        writes = kinds.count("W")
        check.expect(writes >= 2, f"{what}: write across the MPS block sent as {writes} MemWr")
        check.expect("R" in kinds and kinds.index("R") == writes,
                     f"{what}: MRd after every MemWr of the held write, TX order {kinds}")
        first_sent = next((record.sop_cycle for record in link.tx_log[mark:] if is_mwr(record.tlp)), None)
        check.expect(first_sent is not None and b_cycle < first_sent,
                     f"{what}: B at {b_cycle} before the first MemWr at {first_sent}")
        await env.quiesce()
    check_device_memory(env)
    await env.finish()


# =============================================================================
# Error status after successful split completions
# =============================================================================
def error_completion(link, tlp, status, byte_count, lower_address):
    cpl = Tlp.create_completion_for_tlp(tlp, PcieId(link.endpoint.bus_num, 0, 0), False, status)
    cpl.byte_count = byte_count
    cpl.lower_address = lower_address
    return link.send(cpl)


@cocotb.test()
async def error_status_after_split_completions(dut):
    """A read split at RCB into 64-byte completions ends in UR or CA: the delivered beats keep data, the rest fail."""
    env = Env(dut)
    check = env.checker
    rng = env.rng
    port = 0
    link = env.links[port]
    completer = HeldCompleter(link, rcb=64, mps=64)
    link.responder = completer
    await env.start(ctrl=ctrl_value(cfg.TRIG_ANY_UNCOR, mrrs=256))

    cases = (
        ("UR on the first MRd", CplStatus.UR, 0),
        ("CA on the first MRd", CplStatus.CA, 0),
        ("UR on the last MRd", CplStatus.UR, 1),
    )
    for case_index, (what, status, failing) in enumerate(cases):
        offset = 0x10000 + 0x1000 * case_index + rng.choice((0x000, 0x100))
        length = 448
        data = fill_region(env, port, case_index % 2, offset, length)
        arid = 5 + case_index
        mark = env.host.monitor.r_log[-1]["cycle"] + 1 if env.host.monitor.r_log else 0
        task = env.host.start_read(env.host_address(port, case_index % 2, offset), length, arid=arid)
        await wait_for(env, lambda: len(completer.held) == 2, 500, f"{what}: both MRds held")
        mrds = sorted(completer.held, key=lambda tlp: int(tlp.address))
        completer.held.clear()
        pieces = [completer.completions(tlp) for tlp in mrds]
        check.equal([len(cpls) for cpls in pieces], [4, 3], f"{what}: 64-byte completions per MRd")

        # The healthy MRd first, then all but the last completion of the failing one
        good = 1 - failing
        for cpl in pieces[good]:
            link.send(cpl)
        for cpl in pieces[failing][:-1]:
            link.send(cpl)
            await settle(env, rng.randint(0, 8))
        failing_start = 0 if failing == 0 else 256
        released = (failing_start + 64 * (len(pieces[failing]) - 1)) // BEAT_BYTES
        await wait_for(env, lambda: len(beats_of(env, arid, mark)) >= released, 800,
                       f"{what}: beats of the successful completions on R")
        await settle(env, 40)
        check.equal(len(beats_of(env, arid, mark)), released, f"{what}: R beats before the error completion")

        # The error completion for the last 64 bytes of the failing MRd
        last = pieces[failing][-1]
        error_completion(link, mrds[failing], status, int(last.byte_count), int(last.lower_address))
        await join(env, [task], 1000, f"{what}: read answered")
        beats = beats_of(env, arid, mark)
        total = length // BEAT_BYTES
        if not check.equal(len(beats), total, f"{what}: R beats"):
            continue
        failed = range(released, released + 64 // BEAT_BYTES)
        check.equal([entry["resp"] for entry in beats],
                    [SLVERR if index in failed else OKAY for index in range(total)], f"{what}: R responses")
        check.equal([entry["last"] for entry in beats], [int(index == total - 1) for index in range(total)],
                    f"{what}: RLAST")
        wrong = [index for index, entry in enumerate(beats)
                 if index not in failed and beat_bytes(entry) != data[BEAT_BYTES * index:BEAT_BYTES * (index + 1)]]
        check.equal(wrong, [], f"{what}: beats whose data differs")

    # The port keeps working with its tags ended
    completer.hold = False
    data = fill_region(env, port, 0, 0x20000, 200)
    result = await env.host.read(env.host_address(port, 0, 0x20000), 200, arid=9)
    check.equal((int(result.resp), bytes(result.data)), (OKAY, data), "read after the error completions")
    await env.finish()


# =============================================================================
# CRS answers to back-to-back configuration requests
# =============================================================================
class CrsResponder:
    """Answers chosen configuration registers with CRS a set number of times, each after a random delay."""

    def __init__(self, env, link, owed):
        self.env = env
        self.link = link
        self.owed = dict(owed)
        self.answers = []

    async def __call__(self, tlp):
        if not is_cfg(tlp):
            return False
        key = (tlp.fmt_type, (int(tlp.address) & 0xFFC) >> 2)
        if self.owed.get(key, 0) <= 0:
            return False
        self.owed[key] -= 1
        cpl = Tlp.create_crs_completion_for_tlp(tlp, PcieId(tlp.completer_id.bus, 0, 0))
        cpl.byte_count = 4
        cocotb.start_soon(self._later(key, int(tlp.tag), cpl, self.env.rng.randint(0, 90)))
        return True

    async def _later(self, key, tag, cpl, delay):
        await settle(self.env, delay)
        self.answers.append((key, tag, self.link.send(cpl)))


def tick_phases(intervals):
    """Tick phases for which every (first, last) cycle interval holds a tick."""
    return [phase for phase in range(TICK)
            if all(last - first >= TICK - 1 or (phase - first) % TICK <= last - first for first, last in intervals)]


@cocotb.test()
async def crs_retries_back_to_back(dut):
    """Four configuration requests in flight answered CRS: retries after a tick with new tags, exact counts."""
    env = Env(dut)
    check = env.checker
    port = 0
    link = env.links[port]
    env.links[1].responder = SplitCompleter(env.links[1], env.rng, rcb=64, mps=128)
    retries = 3
    read_class, write_line, read_vendor, read_bar = (
        (TlpType.CFG_READ_0, 2), (TlpType.CFG_WRITE_0, 15), (TlpType.CFG_READ_0, 0), (TlpType.CFG_READ_0, 4))
    owed = {read_class: 2, write_line: retries + 2, read_vendor: retries, read_bar: retries + 1}
    responder = CrsResponder(env, link, owed)
    link.responder = responder
    await env.start(ctrl=ctrl_value(cfg.TRIG_ANY_UNCOR))
    await env.write_reg(cfg.port_base(port) + cfg.CRS_RETRY, retries)
    endpoint = env.endpoints[port]
    line_before = endpoint.interrupt_line
    class_code = await endpoint.read_config_register(2)
    ids = endpoint.vendor_id | (endpoint.device_id << 16)
    mark = len(link.tx_log)
    start = now()

    # Back to back, then a read that reuses the first ID on port 1
    tasks = [
        env.host.start_read(ecam(1, 0, 0, 2), 4, arid=1, size=2),
        env.host.start_write(ecam(1, 0, 0, 15), bytes([0x5A, 0, 0, 0]), awid=2, size=2),
        env.host.start_read(ecam(1, 0, 0, 0), 4, arid=3, size=2),
        env.host.start_read(ecam(1, 0, 0, 4), 4, arid=4, size=2),
    ]
    other_data = fill_region(env, 1, 0, 0x7000, 16)
    reuse = env.host.start_read(env.host_address(1, 0, 0x7000), 16, arid=1)
    await join(env, tasks + [reuse], 8000, "configuration requests answered")
    if not all(task.done() for task in tasks + [reuse]):
        await env.finish()
        return

    # Answers
    first, write, vendor, bar = (task.result() for task in tasks)
    check.equal((int(first.resp), int.from_bytes(first.data, "little")), (OKAY, class_code),
                "class code read after two CRS answers")
    check.equal(int(write.resp), OKAY, "write past the retry count: BRESP")
    check.equal(endpoint.interrupt_line, line_before, "register after a write answered UR")
    check.equal((int(vendor.resp), int.from_bytes(vendor.data, "little")), (OKAY, ids),
                "ID read answered on its last retry")
    check.equal((int(bar.resp), bytes(bar.data)), (OKAY, b"\xff" * 4), "read past the retry count")
    check.equal((int(reuse.result().resp), bytes(reuse.result().data)), (OKAY, other_data), "port 1 read with ID 1")

    # Attempts per request, and a new tag on every retry
    attempts = {key: [record for record in sent_since(link, mark, is_cfg)
                      if (record.tlp.fmt_type, (int(record.tlp.address) & 0xFFC) >> 2) == key] for key in owed}
    check.equal({key[1]: len(records) for key, records in attempts.items()},
                {2: 3, 15: retries + 1, 0: retries + 1, 4: retries + 1}, "configuration requests sent per register")
    for key, records in attempts.items():
        tags = [int(record.tlp.tag) for record in records]
        check.expect(all(one != two for one, two in zip(tags, tags[1:])), f"register {key[1]}: retry tags {tags}")

    # Each retry leaves after a tick that follows its CRS completion
    intervals = []
    for key, tag, item in responder.answers:
        records = attempts[key]
        retry = next((record for record in records if record.present_cycle > (item.eop_cycle or 0)), None)
        if retry is None:
            check.expect(item.eop_cycle is not None and len(records) == retries + 1,
                         f"register {key[1]}: CRS completion for tag {tag} without a retry")
            continue
        check.expect(int(retry.tlp.tag) != tag, f"register {key[1]}: retry reuses tag {tag}")
        intervals.append((item.eop_cycle, retry.present_cycle))
    check.equal(len(intervals), 2 + 3 * retries, "retries measured")
    phases = tick_phases(intervals)
    spans = sorted(last - first for first, last in intervals)
    env.log.info("CRS completion to retry: %s cycles, tick phases that fit: %s", spans, phases)
    check.expect(bool(phases), f"no tick phase fits every CRS-to-retry interval {sorted(intervals)}")

    # The ID stays busy on port 0 until its read is answered, so port 1 sees no MRd before that
    ar = [entry["cycle"] for entry in env.host.monitor.ar_log if entry["id"] == 1 and entry["cycle"] >= start]
    r = [entry["cycle"] for entry in env.host.monitor.r_log if entry["id"] == 1 and entry["cycle"] >= start]
    mrds = [record.sop_cycle for record in env.links[1].tx_log if is_mrd(record.tlp) and record.sop_cycle >= start]
    env.log.info("ID 1: AR at %s, R at %s, port 1 MRd at %s", ar, r, mrds)
    check.equal((len(ar), len(r), len(mrds)), (2, 3, 1), "AR, R and port 1 MRd of ID 1")
    if r and mrds:
        check.expect(mrds[0] >= r[0], f"port 1 MRd of the read with ID 1 sent at {mrds[0]}, before the "
                                      f"configuration read with ID 1 was answered at {r[0]}")
    await env.finish()


# =============================================================================
# Last bytes of a page and of a window
# =============================================================================
@cocotb.test()
async def page_and_window_edges(dut):
    """Narrow reads and writes ending on a 4 KB page end and on a window's last byte; the next byte is DECERR."""
    env = Env(dut)
    check = env.checker
    rng = env.rng
    for link in env.links:
        link.responder = SplitCompleter(link, rng, rcb=64, mps=128)
    await env.start(ctrl=ctrl_value(cfg.TRIG_ANY_UNCOR))

    # (bytes, AxSIZE, first BE, last BE, DWs) of accesses that end on the last byte of a page
    shapes = (
        (1, 0, 0b1000, 0b0000, 1),
        (2, 1, 0b1100, 0b0000, 1),
        (3, 0, 0b1110, 0b0000, 1),
        (4, 2, 0b1111, 0b0000, 1),
        (5, 3, 0b1000, 0b1111, 2),
        (7, 0, 0b1110, 0b1111, 2),
    )
    arid = 0
    for port in range(2):
        link = env.links[port]
        for window in range(2):
            pages = (rng.randrange(1, BAR_SIZE // 0x1000 - 1) * 0x1000, BAR_SIZE - 0x1000)
            for page in pages:
                end = page + 0x1000
                fill_region(env, port, window, end - 16, 16)
                for size_bytes, size, first_be, last_be, dwords in shapes:
                    start = end - size_bytes
                    what = f"port {port} window {window}: {size_bytes} B read ending at {end:#x}, size {size}"
                    mark = len(link.tx_log)
                    arid = (arid + 1) % 16
                    result = await env.host.read(env.host_address(port, window, start), size_bytes, arid=arid,
                                                 size=size)
                    expected = bytes(env.model.device_memory[port].read_byte(env.pcie_address(port, window, start)
                                                                             + index) for index in range(size_bytes))
                    check.equal((int(result.resp), bytes(result.data)), (OKAY, expected), what)
                    mrds = sent_since(link, mark, is_mrd)
                    if check.equal(len(mrds), 1, f"{what}: MRds sent"):
                        tlp = mrds[0].tlp
                        pcie_end = env.pcie_address(port, window, end)
                        check.equal((int(tlp.address), int(tlp.length), int(tlp.first_be), int(tlp.last_be)),
                                    (pcie_end - 4 * dwords, dwords, first_be, last_be), f"{what}: MRd fields")
                        check.equal(tlp.fmt_type == TlpType.MEM_READ_64, pcie_end - 4 * dwords >= 1 << 32,
                                    f"{what}: 4DW header")

                # A narrow write on the last byte of the page, read back
                data = random_bytes(env, 3)
                response = await env.host.write(env.host_address(port, window, end - 3), data, awid=1, size=0)
                check.equal(int(response.resp), OKAY, f"port {port} window {window}: write ending at {end:#x}")
                result = await env.host.read(env.host_address(port, window, end - 8), 8, arid=2)
                check.equal((int(result.resp), bytes(result.data)[5:]), (OKAY, data),
                            f"port {port} window {window}: read back at {end:#x}")

            # Just outside the window on either side
            base = HOST_WINDOWS[port][window]
            sent = [len(item.tx_log) for item in env.links]
            for address in (base + BAR_SIZE, base - 1):
                result = await env.host.read(address, 1, arid=3, size=0)
                check.equal(int(result.resp), DECERR, f"port {port} window {window}: read at {address:#x}")
                response = await env.host.write(address, b"\x5A", awid=3, size=0)
                check.equal(int(response.resp), DECERR, f"port {port} window {window}: write at {address:#x}")
            check.equal([len(item.tx_log) for item in env.links], sent,
                        f"port {port} window {window}: TLPs sent for addresses outside the window")
    await env.quiesce()
    check_device_memory(env)
    await env.finish()
