# =============================================================================
# test_device_cases.py
# Device requests meeting on one address or resource
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import now
from tb.env import DOORBELL, SYSTEM_MEMORY, Env
from tb.memory import DECERR, EXOKAY, OKAY, SLVERR
from tb.tlp import is_cpl, make_mrd, make_mwr

from .cont_support import detach_scoreboard
from .err_support import clear_errors, ctrl_value, expect_errors, run_seed, wait_for
from .fence_support import APPLY_BOUND, INTA, INTB, INTC, IntxWatch, send_intx

SEEDS = {
    "msi_holds_later_writes_while_other_port_streams": [1, 2],
    "write_and_read_of_one_address_from_both_ports": [1, 2],
    "memory_write_error_responses_retire": [1, 2],
    "intx_back_to_back_behind_write": [1, 2],
    "read_and_write_edges_of_regions": [1, 2],
    "zero_length_read_behind_slow_write": [1, 2],
}

AREA = SYSTEM_MEMORY + 0x240000
ADDRESS_TOP = 1 << 40
SLOT_BYTES = 512
LINE_BYTES = 32
SLOW_BRESP = 1000
WAIT = 6000

CPL_SC, CPL_UR = 0, 1
RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}
STATE_NORMAL = 1
STATUS_INTX_SHIFT = 8


# =============================================================================
# Memory port helpers
# =============================================================================
class SlowBresp:
    """Delays the BRESP of the first memory write that match accepts, optionally with another response."""

    def __init__(self, env, match, delay, resp=None):
        self.match = match
        self.delay = delay
        self.resp = resp
        self.record = None
        env.memory.write_listeners.append(self._on_write)

    def _on_write(self, record):
        if self.record is not None or not self.match(record):
            return
        self.record = record
        record.due = now() + self.delay
        if self.resp is not None:
            record.resp = self.resp

    def answered(self):
        return self.record is not None and self.record.b_cycle is not None


def port_reads(env, port, first, last):
    """Memory reads of a port whose burst overlaps the byte range [first, last)."""
    found = []
    for record in env.memory.read_log:
        if record.arid // 16 != port:
            continue
        end = record.address + LINE_BYTES * (record.length + 1)
        if record.address < last and first < end:
            found.append(record)
    return found


def port_writes(env, port, address):
    return [record for record in env.memory.writes if record.awid == port and record.address == address & ~31]


def completions(link, tag, start=0):
    return [record for record in link.tx_log[start:] if is_cpl(record.tlp) and int(record.tlp.tag) == tag]


def random_bytes(env, count):
    return bytes(env.rng.getrandbits(8) for _ in range(count))


def msi_write(env, port, offset, value):
    return make_mwr(DOORBELL + offset, value.to_bytes(4, "little"), env.device_id(port), 0xF, 0)


def slot_plan(first, last):
    """The 32-byte aligned reads, one per 512-byte slot, that cover [first, last)."""
    plan = []
    start = first & ~(LINE_BYTES - 1)
    while start < last:
        stop = min((start // SLOT_BYTES + 1) * SLOT_BYTES, (last + LINE_BYTES - 1) & ~(LINE_BYTES - 1))
        plan.append((start, (stop - start) // LINE_BYTES - 1))
        start = stop
    return plan


# =============================================================================
# MSI at the queue head holds later writes of its port only
# =============================================================================
@cocotb.test()
async def msi_holds_later_writes_while_other_port_streams(dut):
    """An MSI behind the slowest BRESP holds later writes of its port; the other port's writes and MSIs flow."""
    env = Env(dut)
    check = env.checker
    await env.start()
    port = run_seed() % 2
    other = 1 - port
    rid = env.device_id(port)
    address = AREA + 0x100
    slow = SlowBresp(env, lambda record: record.awid == port and record.address == address, SLOW_BRESP)

    # Slow write, MSI, then two writes to the same address
    first = random_bytes(env, 64)
    second = random_bytes(env, 64)
    third = random_bytes(env, 4)
    link = env.links[port]
    link.send(make_mwr(address, first, rid))
    link.send(msi_write(env, port, 0x100, 0x0A000000 | port))
    link.send(make_mwr(address, second, rid))
    link.send(make_mwr(address + 4, third, rid, 0x6, 0))
    expected = bytearray(second)
    expected[5:7] = third[1:3]

    # Other port streams writes with an MSI after every third
    other_link = env.links[other]
    other_rid = env.device_id(other)
    other_base = AREA + 0x8000
    other_msis = []
    for index in range(12):
        other_link.send(make_mwr(other_base + 0x40 * index, random_bytes(env, 64), other_rid))
        if index % 3 == 2:
            value = 0x0B000000 | (other << 16) | index
            other_link.send(msi_write(env, other, 0x200 + 4 * index, value))
            other_msis.append(value)

    def settled():
        ours = [msi for msi in env.irq.messages if msi.port == port]
        theirs = [msi for msi in env.irq.messages if msi.port == other]
        return slow.answered() and len(ours) == 1 and len(theirs) == len(other_msis) and \
            len(port_writes(env, port, address)) == 3

    await wait_for(env, settled, WAIT, "slow BRESP, both ports' MSIs and the later writes")
    if not check.expect(slow.answered(), "BRESP of the slow write"):
        check.final()
        return
    b_cycle = slow.record.b_cycle
    ours = [msi for msi in env.irq.messages if msi.port == port]
    theirs = [msi for msi in env.irq.messages if msi.port == other]

    # MSI of the slow port
    if check.equal(len(ours), 1, f"port {port} MSIs"):
        msi = ours[0]
        check.expect(b_cycle < msi.present <= b_cycle + APPLY_BOUND,
                     f"port {port} MSI presented at {msi.present}, slow BRESP at {b_cycle}")
    later = [record for record in port_writes(env, port, address) if record is not slow.record]
    check.equal(len(later), 2, f"port {port} writes after the MSI on the memory port")
    for index, record in enumerate(later):
        check.expect(record.aw_cycle > b_cycle,
                     f"port {port} write {index + 1} after the MSI: AW at {record.aw_cycle}, before the MSI's "
                     f"fence was met by the BRESP at {b_cycle}")
    if ours and later:
        env.log.info("slow BRESP %d, MSI %d, later AWs %s", b_cycle, ours[0].present,
                     [record.aw_cycle for record in later])

    # Other port is not held by the slow port
    check.equal([msi.data for msi in theirs], other_msis, f"port {other} MSIs in order")
    late = [msi.present for msi in theirs if msi.present >= b_cycle]
    check.equal(late, [], f"port {other} MSIs presented at or after port {port}'s slow BRESP at {b_cycle}")
    other_aws = [record.aw_cycle for record in env.memory.writes if record.awid == other]
    check.equal(len(other_aws), 12, f"port {other} memory writes")
    check.equal([cycle for cycle in other_aws if cycle >= b_cycle], [],
                f"port {other} AWs at or after port {port}'s slow BRESP at {b_cycle}")

    # Later write wins
    await env.quiesce()
    check.equal(env.memory.memory.read(address, 64).hex(), bytes(expected).hex(),
                "memory after three writes of one address")
    await env.finish()


# =============================================================================
# One address written by one port and read by both
# =============================================================================
@cocotb.test()
async def write_and_read_of_one_address_from_both_ports(dut):
    """A MemWr and MRds of one address at once: only the writer's read waits for the BRESP and sees the write."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    await env.start()
    for round_index, writer in enumerate((run_seed() % 2, 1 - run_seed() % 2)):
        reader = 1 - writer
        address = AREA + 0x10000 + 0x1000 * round_index + 0x40 * env.rng.randrange(32)
        old = env.memory.memory.read(address, 64)
        new = random_bytes(env, 64)
        what = f"port {writer} writes, port {reader} reads"
        slow = SlowBresp(env, lambda record, writer=writer, address=address:
                         record.awid == writer and record.address == address, SLOW_BRESP)
        writer_link = env.links[writer]
        reader_link = env.links[reader]
        writer_start = len(writer_link.tx_log)
        reader_start = len(reader_link.tx_log)
        writer_tag = 0x10 + round_index
        reader_tags = (0x20 + round_index, 0x28 + round_index)

        # Both last beats near the same cycle, then a second read once the write is in memory
        write_item = writer_link.send(make_mwr(address, new, env.device_id(writer)))
        writer_link.send(make_mrd(address, 64, env.device_id(writer), writer_tag))
        await env.cycles(3)
        read_items = [reader_link.send(make_mrd(address, 64, env.device_id(reader), reader_tags[0]))]
        await wait_for(env, lambda: slow.record is not None, WAIT, f"{what}: write on the memory port")
        await env.cycles(10)
        read_items.append(reader_link.send(make_mrd(address, 64, env.device_id(reader), reader_tags[1])))

        def done():
            return slow.answered() and bool(completions(writer_link, writer_tag, writer_start)) and \
                all(completions(reader_link, tag, reader_start) for tag in reader_tags)

        await wait_for(env, done, WAIT, f"{what}: BRESP and every completion")
        if not check.expect(slow.answered(), f"{what}: BRESP of the write"):
            continue
        record = slow.record
        b_cycle = record.b_cycle
        landed = max(record.aw_cycle, record.wlast_cycle)
        env.log.info("%s: MemWr eop %s, MRd eops %s, write in memory at %d, BRESP %d", what,
                     write_item.eop_cycle, [item.eop_cycle for item in read_items], landed, b_cycle)

        # Reader: no wait for the other port's write, data as memory held it at the AR
        reads = sorted(port_reads(env, reader, address, address + 64), key=lambda entry: entry.ar_cycle)
        check.equal(len(reads), 2, f"{what}: memory reads of port {reader}")
        for index, (tag, read) in enumerate(zip(reader_tags, reads)):
            label = f"{what}, read {index}"
            check.expect(read.present < b_cycle, f"{label}: port {reader} AR presented at {read.present}, waited "
                                                 f"for port {writer}'s BRESP at {b_cycle}")
            seen_new = read.ar_cycle > landed
            if index == 1:
                check.expect(seen_new, f"{label}: AR at {read.ar_cycle}, sent after the write landed at {landed}")
            expected = new if seen_new else old
            cpls = completions(reader_link, tag, reader_start)
            if check.equal(len(cpls), 1, f"{label}: port {reader} completions"):
                cpl = cpls[0]
                fields = (int(cpl.tlp.status), int(cpl.tlp.byte_count), int(cpl.tlp.lower_address),
                          int(cpl.tlp.length), int(cpl.tlp.completer_id), int(cpl.tlp.requester_id))
                check.equal(fields, (CPL_SC, 64, address & 0x7F, 16, env.model.port(reader).req_id,
                                     env.device_id(reader)), f"{label}: port {reader} completion fields")
                check.equal(bytes(cpl.tlp.data).hex(), expected.hex(),
                            f"{label}: port {reader} data ({'after' if seen_new else 'before'} the write landed)")
                check.expect(cpl.present_cycle < b_cycle,
                             f"{label}: port {reader} completion at {cpl.present_cycle}, BRESP at {b_cycle}")

        # Writer: its own read waits and returns the new data
        reads = port_reads(env, writer, address, address + 64)
        if check.equal(len(reads), 1, f"{what}: memory reads of port {writer}"):
            check.expect(reads[0].present > b_cycle,
                         f"{what}: port {writer} AR presented at {reads[0].present}, BRESP at {b_cycle}")
        cpls = completions(writer_link, writer_tag, writer_start)
        if check.equal(len(cpls), 1, f"{what}: port {writer} completions"):
            check.equal(bytes(cpls[0].tlp.data).hex(), new.hex(), f"{what}: port {writer} reads its own write")
            check.equal(int(cpls[0].tlp.completer_id), env.model.port(writer).req_id,
                        f"{what}: port {writer} completer ID")
        check.equal(env.memory.memory.read(address, 64).hex(), new.hex(), f"{what}: memory after the write")
        await env.quiesce()
    await env.finish()


# =============================================================================
# BRESP errors retire the write
# =============================================================================
@cocotb.test()
async def memory_write_error_responses_retire(dut):
    """SLVERR, DECERR and EXOKAY on a device write each log bit 11 and retire it, so fenced TLPs follow."""
    env = Env(dut)
    watch = IntxWatch(env)
    check = env.checker
    await env.start(ctrl=ctrl_value(cfg.TRIG_FATAL_ONLY))
    port = run_seed() % 2
    link = env.links[port]
    rid = env.device_id(port)
    for index, resp in enumerate((SLVERR, DECERR, EXOKAY)):
        what = f"port {port} BRESP {RESP_NAMES[resp]}"
        address = AREA + 0x20000 + 0x1000 * index
        data = random_bytes(env, 64)
        slow = SlowBresp(env, lambda record, address=address: record.awid == port and record.address == address,
                         300, resp)
        tx_start = len(link.tx_log)
        tag = 0x30 + index
        msi_value = 0x0C000000 | (port << 16) | index
        count = len(env.irq.messages)

        # Failing write, then an MSI, a read of its data and an INTx message
        link.send(make_mwr(address, data, rid))
        link.send(msi_write(env, port, 0x300 + 4 * index, msi_value))
        link.send(make_mrd(address, 64, rid, tag))
        send_intx(env, port, (INTA,), True)

        def done():
            return slow.answered() and len(env.irq.messages) > count and bool(completions(link, tag, tx_start)) \
                and watch.level(port) == 1 << INTA

        await wait_for(env, done, WAIT, f"{what}: BRESP, MSI, completion and INTA")
        if not check.expect(slow.answered(), f"{what}: BRESP given"):
            continue
        b_cycle = slow.record.b_cycle
        env.log.info("%s: BRESP at %d, MSI at %s, AR at %s", what, b_cycle,
                     [msi.present for msi in env.irq.messages[count:]],
                     [read.present for read in port_reads(env, port, address, address + 64)])

        # Retired: every fenced TLP follows the BRESP within the bound
        msi = env.irq.messages[count] if len(env.irq.messages) > count else None
        if check.expect(msi is not None, f"{what}: MSI raised"):
            check.equal((msi.port, msi.offset, msi.data), (port, 0x300 + 4 * index, msi_value), f"{what}: MSI fields")
            check.expect(b_cycle < msi.present <= b_cycle + APPLY_BOUND,
                         f"{what}: MSI presented at {msi.present}, BRESP at {b_cycle}")
        reads = port_reads(env, port, address, address + 64)
        if check.equal(len(reads), 1, f"{what}: memory reads"):
            check.expect(b_cycle < reads[0].present <= b_cycle + APPLY_BOUND,
                         f"{what}: AR presented at {reads[0].present}, BRESP at {b_cycle}")
        cpls = completions(link, tag, tx_start)
        if check.equal(len(cpls), 1, f"{what}: completions"):
            check.equal(int(cpls[0].tlp.status), CPL_SC, f"{what}: completion status")
            check.equal(bytes(cpls[0].tlp.data).hex(), env.memory.memory.read(address, 64).hex(),
                        f"{what}: completion data")
        raised = watch.reached(port, 1 << INTA, b_cycle - 1)
        check.expect(raised is not None and b_cycle < raised <= b_cycle + APPLY_BOUND,
                     f"{what}: INTA raised at {raised}, BRESP at {b_cycle}")

        # Error bit, no containment, interrupt line
        await env.cycles(20)
        status = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
        check.equal(status, 1 << cfg.ERR_MEM_WRITE, f"{what}: ERR_STATUS")
        check.equal(await env.port_state(port), STATE_NORMAL, f"{what}: port state under FATAL_ONLY")
        check.equal(int(dut.irq_err.value), 1, f"{what}: irq_err with the bit unmasked")
        irq_status = await env.read_reg(cfg.IRQ_STATUS)
        check.equal(irq_status, 1 << port, f"{what}: IRQ_STATUS")
        await clear_errors(env, port)
        await env.cycles(4)
        check.equal(int(dut.irq_err.value), 0, f"{what}: irq_err after clearing")

        # Deassert for the next round
        send_intx(env, port, (INTA,), False)
        await wait_for(env, lambda: watch.level(port) == 0, WAIT, f"{what}: Deassert_INTA")
        await env.quiesce()
    await env.finish()


# =============================================================================
# INTx messages back to back
# =============================================================================
def in_order(levels, states):
    """True when the observed levels are the states reached by applying the messages in order, some skipped."""
    position = 0
    for level in levels:
        while position < len(states) and states[position] != level:
            position += 1
        if position == len(states):
            return False
    return True


def applied_states(start, messages):
    states = []
    level = start
    for pin, asserted in messages:
        level = level | (1 << pin) if asserted else level & ~(1 << pin)
        states.append(level)
    return states


@cocotb.test()
async def intx_back_to_back_behind_write(dut):
    """Assert and Deassert pairs back to back behind a slow write act after its BRESP, in order."""
    env = Env(dut)
    watch = IntxWatch(env)
    check = env.checker
    await env.start()
    port = run_seed() % 2
    other = 1 - port
    link = env.links[port]
    rid = env.device_id(port)
    address = AREA + 0x30000
    rounds = (
        ("behind a slow write", True, ((INTA, True), (INTA, False), (INTB, True), (INTA, True), (INTB, False),
                                       (INTC, False))),
        ("with nothing pending", False, ((INTA, False), (INTA, True), (INTA, False), (INTC, True), (INTC, False))),
    )
    level = 0
    for index, (what, fenced, messages) in enumerate(rounds):
        states = applied_states(level, messages)
        target = states[-1]
        slow = None
        mark = now()
        if fenced:
            target_address = address + 0x1000 * index
            slow = SlowBresp(env, lambda record, target_address=target_address:
                             record.awid == port and record.address == target_address, 600)
            link.send(make_mwr(target_address, random_bytes(env, 64), rid))
        items = []
        for pin, asserted in messages:
            items += send_intx(env, port, (pin,), asserted)

        def done():
            landed = all(item.eop_cycle is not None for item in items) and watch.level(port) == target
            return landed and (slow is None or slow.answered())

        await wait_for(env, done, WAIT, f"{what}: messages applied")
        await env.cycles(APPLY_BOUND)
        changes = watch.changes(port, mark)
        levels = [value for _, value in changes]
        env.log.info("%s: levels %s, states %s, BRESP %s", what, changes, states,
                     None if slow is None or slow.record is None else slow.record.b_cycle)
        check.equal(watch.level(port), target, f"{what}: pcie{port}_intx after the messages")
        check.expect(in_order(levels, [level] + states), f"{what}: levels {levels} not reached in message order "
                                                         f"{states}")
        check.equal(watch.changes(other, mark), [], f"{what}: pcie{other}_intx changes")
        last_eop = max(item.eop_cycle or 0 for item in items)
        if slow is not None and check.expect(slow.answered(), f"{what}: BRESP of the write"):
            b_cycle = slow.record.b_cycle
            check.expect(all(item.eop_cycle is not None and item.eop_cycle < b_cycle for item in items),
                         f"{what}: messages received before the BRESP at {b_cycle}")
            early = [(cycle, value) for cycle, value in changes if cycle <= b_cycle]
            check.equal(early, [], f"{what}: pcie{port}_intx changes at or before the BRESP at {b_cycle}")
            settled = changes[-1][0] if changes else None
            check.expect(settled is not None and settled <= b_cycle + APPLY_BOUND,
                         f"{what}: final level at {settled}, BRESP at {b_cycle}")
        else:
            settled = changes[-1][0] if changes else None
            check.expect(settled is None or settled <= last_eop + APPLY_BOUND,
                         f"{what}: final level at {settled}, last message at {last_eop}")
        status = await env.read_reg(cfg.port_base(port) + cfg.STATUS)
        check.equal((status >> STATUS_INTX_SHIFT) & 0xF, target, f"{what}: STATUS INTx bits of port {port}")
        status = await env.read_reg(cfg.port_base(other) + cfg.STATUS)
        check.equal((status >> STATUS_INTX_SHIFT) & 0xF, 0, f"{what}: STATUS INTx bits of port {other}")
        level = target
    await env.finish()


# =============================================================================
# Edges of staging slots, pages, the doorbell range and the 40-bit space
# =============================================================================
@cocotb.test()
async def read_and_write_edges_of_regions(dut):
    """Requests at the last DW of a slot, a page, the doorbell range and the 40-bit space, and just past them."""
    env = Env(dut)
    check = env.checker
    await env.start(ctrl=ctrl_value(cfg.TRIG_FATAL_ONLY))
    port = run_seed() % 2
    link = env.links[port]
    rid = env.device_id(port)
    base = AREA + 0x40000

    # Reads served from memory: (what, address, bytes, first BE, last BE)
    served = [
        ("last DW below 2^40", ADDRESS_TOP - 4, 4, 0xF, 0),
        ("two DWs ending at 2^40", ADDRESS_TOP - 8, 8, 0xF, 0xF),
        ("last DW of a slot", base + 0x1FC, 4, 0xF, 0),
        ("two DWs across a slot end", base + 0x13FC, 8, 0xE, 0x7),
        ("512 bytes across a slot end", base + 0x2204, 512, 0xC, 0x3),
        ("last DW of a page", base + 0x3FFC, 4, 0xF, 0),
        ("first DW past the doorbell range", DOORBELL + 0x1000, 4, 0xF, 0),
    ]
    tx_start = len(link.tx_log)
    for tag, (what, address, size, first_be, last_be) in enumerate(served):
        tlp = make_mrd(address, size, rid, tag)
        tlp.first_be = first_be
        tlp.last_be = last_be
        link.send(tlp)

    # Writes at the same edges
    top_data = random_bytes(env, 4)
    past_data = random_bytes(env, 4)
    link.send(make_mwr(ADDRESS_TOP - 4, top_data, rid, 0xF, 0))
    link.send(msi_write(env, port, 0xFFC, 0x0D000000 | port))
    link.send(make_mwr(DOORBELL + 0x1000, past_data, rid, 0xF, 0))

    # Unsupported: at 2^40 and inside the doorbell range
    first_ur = link.send(make_mrd(ADDRESS_TOP, 4, rid, 20))
    link.send(make_mrd(DOORBELL + 0xFFC, 4, rid, 21))
    link.send(make_mwr(ADDRESS_TOP, random_bytes(env, 4), rid, 0xF, 0))
    await env.quiesce()

    # Memory reads: one per slot touched, each inside its slot
    # The two reads below 2^40 share a line, so the reads are compared as one set.
    planned = []
    reads = {}
    for tag, (what, address, size, first_be, last_be) in enumerate(served):
        planned += slot_plan(address, address + size)
        for record in port_reads(env, port, address, address + size):
            reads[id(record)] = record
            end = record.address + LINE_BYTES * (record.length + 1) - 1
            inside = record.address // SLOT_BYTES == end // SLOT_BYTES
            check.expect(inside and record.arid // 16 == port,
                         f"{what}: memory read {record} outside one slot of port {port}")
        check.expect(bool(completions(link, tag, tx_start)), f"{what}: completion sent")
    seen = sorted((record.address, record.length) for record in reads.values())
    env.log.info("memory reads of the served reads: %s", [(f"{address:#x}", length) for address, length in seen])
    check.equal([(f"{address:#x}", length) for address, length in seen],
                [(f"{address:#x}", length) for address, length in sorted(planned)],
                "memory reads (address, ARLEN) of the served reads")

    # Unsupported requests reach no memory
    for what, address in (("read at 2^40", 0), ("doorbell read", DOORBELL + 0xFFC)):
        check.equal(port_reads(env, port, address, address + 4), [], f"{what}: memory reads")
    check.equal(port_writes(env, port, 0), [], "write at 2^40: memory writes at its 40-bit alias")
    for tag in (20, 21):
        cpls = completions(link, tag, tx_start)
        if check.equal(len(cpls), 1, f"tag {tag}: completions"):
            tlp = cpls[0].tlp
            check.equal((int(tlp.status), int(tlp.byte_count), int(tlp.lower_address), tlp.has_data()),
                        (CPL_UR, 4, 0, False), f"tag {tag}: UR completion fields")

    # Writes at the edges
    check.equal(env.memory.memory.read(ADDRESS_TOP - 4, 4).hex(), top_data.hex(), "memory at the last DW below 2^40")
    check.equal(env.memory.memory.read(DOORBELL + 0x1000, 4).hex(), past_data.hex(),
                "memory at the first DW past the doorbell range")
    msis = [msi for msi in env.irq.messages if msi.port == port]
    check.equal([(msi.offset, msi.data) for msi in msis], [(0xFFC, 0x0D000000 | port)],
                "MSI at the last DW of the doorbell range")
    await expect_errors(env, port, [cfg.ERR_UNSUP_REQ], log_bit=cfg.ERR_UNSUP_REQ, header=first_ur.header,
                        what="unsupported requests at the edges")
    check.equal(await env.port_state(port), STATE_NORMAL, "port state under FATAL_ONLY")
    await clear_errors(env, port)
    await env.finish()


# =============================================================================
# Zero-length reads and the fence
# =============================================================================
@cocotb.test()
async def zero_length_read_behind_slow_write(dut):
    """A zero-length read is answered only after an earlier write's BRESP, with no memory read."""
    env = Env(dut)
    check = env.checker
    await env.start()
    port = run_seed() % 2
    other = 1 - port
    link = env.links[port]
    other_link = env.links[other]
    address = AREA + 0x50000
    read_address = address + 0x1044
    other_address = address + 0x2088
    slow = SlowBresp(env, lambda record: record.awid == port and record.address == address, 600)
    tx_start = len(link.tx_log)
    other_start = len(other_link.tx_log)

    # Slow write then a zero-length read on one port, a zero-length read alone on the other
    link.send(make_mwr(address, random_bytes(env, 64), env.device_id(port)))
    for tag, owner, target in ((7, port, read_address), (8, other, other_address)):
        tlp = make_mrd(target, 4, env.device_id(owner), tag)
        tlp.first_be = 0
        tlp.last_be = 0
        env.links[owner].send(tlp)

    def done():
        answered = bool(completions(link, 7, tx_start)) and bool(completions(other_link, 8, other_start))
        return slow.answered() and answered

    await wait_for(env, done, WAIT, "BRESP and both zero-length completions")
    if slow.answered():
        b_cycle = slow.record.b_cycle
        for what, target, tag, read, start, fenced, owner in (
            ("fenced", link, 7, read_address, tx_start, True, port),
            ("unfenced", other_link, 8, other_address, other_start, False, other),
        ):
            cpls = completions(target, tag, start)
            if not check.equal(len(cpls), 1, f"{what} zero-length read: completions"):
                continue
            cpl = cpls[0]
            tlp = cpl.tlp
            check.equal((int(tlp.status), int(tlp.length), int(tlp.byte_count), int(tlp.lower_address),
                         int(tlp.completer_id)),
                        (CPL_SC, 1, 1, read & 0x7F, env.model.port(owner).req_id),
                        f"{what} zero-length read: CplD fields")
            check.equal(port_reads(env, owner, read & ~31, (read & ~31) + 32), [],
                        f"{what} zero-length read: memory reads")
            if fenced:
                check.expect(b_cycle < cpl.present_cycle <= b_cycle + APPLY_BOUND,
                             f"fenced zero-length read: CplD presented at {cpl.present_cycle}, BRESP at {b_cycle}")
            else:
                check.expect(cpl.present_cycle < b_cycle,
                             f"unfenced zero-length read: CplD presented at {cpl.present_cycle}, port {port} "
                             f"BRESP at {b_cycle}")
    else:
        check.expect(False, "BRESP of the slow write")
    await env.finish()
