# =============================================================================
# test_dma_answers.py
# Device read aborts, drain write errors and atomic UR answers
# =============================================================================

import cocotb

from model import config as cfg
from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import CplStatus, Tlp, make_mrd, make_mwr

from .cont_support import detach_scoreboard
from .dma_answers_support import (
    FailingLine, SlowBresp, completion_tag_runs, completions_by_tag, port_reads, reads_in, request_ended,
    write_records,
)
from .err_support import (
    FMT_3DW, FMT_3DW_DATA, FMT_4DW_DATA, STATE_CONTAINED, STATE_DRAINING, STATE_NORMAL, clear_errors,
    expect_errors, memwr_item, nonposted_carrier, port_state, release, request_header, run_seed, send_raw,
)
from .test_review_cases import retrain_while_disabled
from .trk_support import ctrl_value, settle, wait_for

SEEDS = {
    "staging_slot_held_after_read_error": [1, 2, 3],
    "drain_bresp_errors_reported": [1, 2],
    "atomic_ur_byte_count": [1, 2],
}

REGION = 512
STAGING_SLOTS = 16

# Device read area, so that the long read starts at 200E819Ch
READ_AREA = SYSTEM_MEMORY + 0xE8000
LONG_OFFSET = 0x19C
LONG_BYTES = 1740
LONG_REGIONS = 5
FAILING_OFFSET = 0x6C0
WAITING_READS = 14
QUICK_LATENCY = (1, 4)
WAITING_START = (0xE0, 0x160)

WRITE_AREA = SYSTEM_MEMORY + 0x1E0000
WRITE_BYTES = 64
BRESP_DELAY = (400, 500)

ATOMIC_AREA = SYSTEM_MEMORY + 0x1F0000
ATOMIC_AREA_HIGH = 0x40_2000_0000

# Type field values
TYPE_IO = 0b00010
TYPE_CFG0 = 0b00100
TYPE_CFG1 = 0b00101
TYPE_FETCHADD = 0b01100
TYPE_SWAP = 0b01101
TYPE_CAS = 0b01110


def random_bytes(env, count):
    return bytes(env.rng.getrandbits(8) for _ in range(count))


def pin(env, port, name):
    return int(getattr(env.dut, f"pcie{port}_{name}").value)


# =============================================================================
# RRESP error while a completion of the same slot waits on TX
# =============================================================================
@cocotb.test()
async def staging_slot_held_after_read_error(dut):
    """A 1740-byte device read fails on beat 6 of its fourth AXI read while TX takes few beats and 14 more reads
    wait for staging slots. Every successful completion carries memory's bytes, one CA covers the bytes not yet
    sent, and the later reads keep their own data."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    rng = env.rng
    port = run_seed() % 2
    link = env.links[port]
    rid = env.device_id(port)
    await env.start(ctrl=ctrl_value(trigger=cfg.TRIG_OFF, mps=256, rcb=64))
    env.memory.r_latency = (1, 130)
    env.memory.reorder = True
    link.tx_pacer.busy = rng.uniform(0.85, 0.95)
    failing_line = READ_AREA + FAILING_OFFSET
    failing = FailingLine(env, port, failing_line, quick=QUICK_LATENCY)

    # One long read over five regions, then reads inside one region each. The
    # last ones find every slot taken. They run from a row that the completion
    # planned just before the failure still reads to the end of their region,
    # so that a slot given to them too early is written over where it is read.
    requests = [make_mrd(READ_AREA + LONG_OFFSET, LONG_BYTES, rid, 0x40)]
    for index in range(WAITING_READS):
        if index < STAGING_SLOTS - LONG_REGIONS:
            size = 4 * rng.randint(16, REGION // 4)
            offset = rng.randrange(0, REGION - size + 1, 4)
        else:
            offset = rng.randrange(*WAITING_START, 4)
            size = REGION - offset
        address = READ_AREA + 0x1000 + REGION * index + offset
        requests.append(make_mrd(address, size, rid, 0x41 + index))
    expected = {int(tlp.tag): env.model.device_read_completions(port, tlp, env.memory.memory) for tlp in requests}
    tx_start = len(link.tx_log)
    items = [link.send(tlp) for tlp in requests]
    env.log.info("port %d: TX ready in %.0f %% of cycles, reads %s", port, 100 * (1 - link.tx_pacer.busy),
                 [(hex(int(tlp.address)), 4 * int(tlp.length)) for tlp in requests])

    def ended():
        sent = completions_by_tag(link, tx_start)
        return all(request_ended(sent.get(tag, []), completions) for tag, completions in expected.items())

    await wait_for(env, ended, 40000, "every device read ended on TX")
    await settle(env, 200)
    link.tx_pacer.busy = 0.0
    sent = completions_by_tag(link, tx_start)

    # The long read: memory's bytes, then one CA for the rest
    long_read = requests[0]
    tag = int(long_read.tag)
    plan = expected[tag]
    cpls = sent.get(tag, [])
    good = []
    for cpl in cpls:
        if int(cpl.status) != int(CplStatus.SC):
            break
        good.append(cpl)
    rest = cpls[len(good):]
    for index, cpl in enumerate(good[:len(plan)]):
        diffs = plan[index].differences(cpl)
        check.expect(not diffs, f"long read completion {index} ({plan[index]}): {'; '.join(diffs)}")
    if check.expect(len(good) < len(plan), f"long read: {len(good)} successful completions, the failing beat at "
                                           f"{failing_line:#x} lies inside the request"):
        remaining = plan[len(good)].byte_count
        first_unsent = READ_AREA + LONG_OFFSET + LONG_BYTES - remaining
        check.expect(first_unsent <= failing_line, f"long read: bytes up to {first_unsent:#x} sent as successful, "
                                                   f"past the failing beat at {failing_line:#x}")
        if check.equal(len(rest), 1, "long read: completions from the first one that is not successful"):
            abort = env.model.abort_completion(port, long_read, remaining)
            diffs = abort.differences(rest[0])
            check.expect(not diffs, f"long read: CA completion from {first_unsent:#x} ({abort}): {'; '.join(diffs)}")
        env.log.info("long read: %d successful completions, CA from %#x", len(good), first_unsent)

    # Every later read complete with its own bytes
    for tlp in requests[1:]:
        tag = int(tlp.tag)
        plan = expected[tag]
        cpls = sent.get(tag, [])
        what = f"read tag {tag:#x} at {int(tlp.address):#x}"
        check.equal(len(cpls), len(plan), f"{what}: completions")
        for index, (exp, cpl) in enumerate(zip(plan, cpls)):
            diffs = exp.differences(cpl)
            check.expect(not diffs, f"{what}: completion {index} ({exp}): {'; '.join(diffs)}")
    check.equal(completion_tag_runs(link, tx_start), [int(tlp.tag) for tlp in requests],
                "completion tags in request order, one run per read")

    # The case was reached: a slot of the long read was given to a later read after the failing beat
    records = port_reads(env, port)
    check.expect(failing.record is not None and failing.record.last_cycle is not None,
                 f"memory read with the failing beat at {failing_line:#x} answered")
    long_start = (READ_AREA + LONG_OFFSET) & ~(REGION - 1)
    long_records = reads_in(records, long_start, long_start + LONG_REGIONS * REGION)
    check.equal(len(long_records), LONG_REGIONS, "memory reads of the long read")
    if failing.record is not None and failing.record.last_cycle is not None:
        slots = {record.arid for record in long_records}
        reused = [record for record in records if record not in long_records and record.arid in slots
                  and record.ar_cycle > failing.record.last_cycle]
        check.expect(bool(reused), f"no later read took a slot of the long read ({sorted(slots)}) after the "
                                   f"failing read ended at {failing.record.last_cycle}")
        env.log.info("failing read %s ended at %d, slots reused after it: %s", failing.record,
                     failing.record.last_cycle, [(record.arid, record.ar_cycle) for record in reused])
    check.expect(all(item.eop_cycle is not None for item in items), "every device read taken on RX")
    await expect_errors(env, port, [cfg.ERR_CPL_ABORT], log_bit=cfg.ERR_CPL_ABORT, header=items[0].header,
                        what="RRESP error of the long read")
    await expect_errors(env, 1 - port, [], what="other port")
    check.final(minimum_checks=30)


# =============================================================================
# BRESP errors of a draining port
# =============================================================================
@cocotb.test()
async def drain_bresp_errors_reported(dut):
    """Three writes owe their BRESP at a surprise link down, and the trigger goes to ANY_UNCOR while the port
    drains. Their SLVERRs set the memory write error bit and contain the port until a release. A port already
    contained drops such BRESP errors."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    port = run_seed() % 2
    link = env.links[port]
    rid = env.device_id(port)
    retrain = retrain_while_disabled(link)
    await env.start(ctrl=ctrl_value(trigger=cfg.TRIG_OFF))
    slow = SlowBresp(env, port, BRESP_DELAY)

    # Six writes, the last three answered late with SLVERR
    writes = []
    for index in range(6):
        address = WRITE_AREA + 0x100 * index
        data = random_bytes(env, WRITE_BYTES)
        if index >= 3:
            slow.add(address)
        link.send(make_mwr(address, data, rid))
        writes.append((address, data))
    addresses = [address for address, _ in writes]
    late = addresses[3:]
    await wait_for(env, lambda: len(write_records(env, port, addresses)) == len(addresses), 2000,
                   "six writes on the memory port")
    await wait_for(env, lambda: all(record.b_cycle is not None for record in write_records(env, port, addresses[:3])),
                   500, "BRESPs of the first three writes")
    for address, data in writes:
        check.equal(env.memory.memory.read(address, WRITE_BYTES).hex(), data.hex(), f"write at {address:#x}: memory")

    # Surprise link down with three BRESPs owed, then the trigger changes
    link.forced_down = 40
    await wait_for(env, lambda: not pin(env, port, "dl_up"), 200, "dl_up falls")
    await settle(env, 10)
    check.equal(await port_state(env, port), STATE_DRAINING, "port state after the link down with BRESPs owed")
    check.equal(pin(env, port, "link_disable"), 1, "link_disable while draining")
    await env.write_reg(cfg.port_base(port) + cfg.CTRL, ctrl_value(trigger=cfg.TRIG_ANY_UNCOR))
    check.expect(not any(slow.record(address).b_cycle for address in late),
                 "BRESPs of the last three writes still owed after the trigger write")

    # SLVERRs during the drain
    await wait_for(env, lambda: slow.answered(late), 1000, "late BRESPs")
    await settle(env, 60)
    await expect_errors(env, port, [cfg.ERR_LINK_DOWN, cfg.ERR_MEM_WRITE], what="SLVERRs while draining")
    check.equal(await port_state(env, port), STATE_CONTAINED, "port state after the SLVERRs under ANY_UNCOR")

    # dl_up comes back, the port stays held until the release
    retrain["on"] = True
    await wait_for(env, lambda: pin(env, port, "dl_up"), 500, "dl_up rises again")
    await settle(env, 300)
    check.equal(pin(env, port, "link_disable"), 1, "link_disable with dl_up high and no release")
    check.equal(pin(env, port, "rx_ready"), 0, "RX ready with dl_up high and no release")
    check.equal(await port_state(env, port), STATE_CONTAINED, "port state with dl_up high and no release")
    await release(env, port)
    await wait_for(env, lambda: not pin(env, port, "link_disable"), 200, "link_disable falls after the release")
    retrain["on"] = False
    await env.wait_normal(ports=(port,), timeout=500)
    address = WRITE_AREA + 0x800
    data = random_bytes(env, WRITE_BYTES)
    link.send(make_mwr(address, data, rid))
    await wait_for(env, lambda: env.memory.memory.read(address, WRITE_BYTES) == data, 2000,
                   "write after the release in memory")
    await expect_errors(env, port, [cfg.ERR_LINK_DOWN, cfg.ERR_MEM_WRITE], what="after the release")

    # Already contained: the SLVERRs are dropped
    await clear_errors(env, port)
    late = []
    for index in range(3):
        address = WRITE_AREA + 0x1000 + 0x100 * index
        slow.add(address)
        link.send(make_mwr(address, random_bytes(env, WRITE_BYTES), rid))
        late.append(address)
    await wait_for(env, lambda: len(write_records(env, port, late)) == len(late), 2000,
                   "three more writes on the memory port")
    malformed = memwr_item(link, WRITE_AREA + 0x2000, bytes(12), rid, length=4)
    await wait_for(env, lambda: pin(env, port, "link_disable"), 500, "containment by the malformed write")
    await settle(env, 10)
    check.equal(await port_state(env, port), STATE_CONTAINED, "port state after the malformed write")
    check.expect(not any(slow.record(address).b_cycle for address in late),
                 "BRESPs of the three writes still owed at the containment")
    await wait_for(env, lambda: slow.answered(late), 1000, "BRESPs of the contained port")
    await settle(env, 60)
    await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=malformed.header,
                        what="SLVERRs of a contained port")
    check.equal(await port_state(env, port), STATE_CONTAINED, "port state after the dropped SLVERRs")
    await release(env, port)
    await env.wait_normal(ports=(port,), timeout=2000)
    await expect_errors(env, 1 - port, [], what="other port")
    check.final(minimum_checks=20)


# =============================================================================
# UR answers to atomics and other requests the block does not serve
# =============================================================================
@cocotb.test()
async def atomic_ur_byte_count(dut):
    """FetchAdd and Swap of one and two DWs and CAS of two and four DWs get a UR completion with the operand size
    as byte count; I/O and configuration requests keep byte count 4."""
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    port = 0
    link = env.links[port]
    rid = env.device_id(port)
    await env.start(ctrl=ctrl_value(trigger=cfg.TRIG_FATAL_ONLY))

    # (what, type, length, with data, atomic)
    cases = [
        ("FetchAdd, 32-bit operand", TYPE_FETCHADD, 1, True, True),
        ("FetchAdd, 64-bit operand", TYPE_FETCHADD, 2, True, True),
        ("Swap, 32-bit operand", TYPE_SWAP, 1, True, True),
        ("Swap, 64-bit operand", TYPE_SWAP, 2, True, True),
        ("CAS, 32-bit operands", TYPE_CAS, 2, True, True),
        ("CAS, 64-bit operands", TYPE_CAS, 4, True, True),
        ("IORd", TYPE_IO, 1, False, False),
        ("IOWr", TYPE_IO, 1, True, False),
        ("CfgRd0", TYPE_CFG0, 1, False, False),
        ("CfgWr1", TYPE_CFG1, 1, True, False),
    ]
    env.rng.shuffle(cases)
    for index, (name, kind, length, with_data, atomic) in enumerate(cases):
        tag = 0x60 + index
        four_dw = atomic and env.rng.random() < 0.5
        address = (ATOMIC_AREA_HIGH if four_dw else ATOMIC_AREA) + 0x40 * index
        what = f"{name}{' with a 4DW header' if four_dw else ''}"
        fmt = (FMT_4DW_DATA if four_dw else FMT_3DW_DATA) if with_data else FMT_3DW
        last_be = 0xF if length > 1 else 0x0
        payload = random_bytes(env, 4 * length) if with_data else b""
        header = request_header(fmt, kind, length, rid, tag, 0xF, last_be, address)
        request = Tlp.unpack(bytearray(header + payload))
        answer = env.model.unsupported_completion(port, request)
        reads, writes = len(env.memory.read_log), len(env.memory.writes)
        await clear_errors(env, port)
        mark = len(link.tx_log)
        item = send_raw(link, nonposted_carrier(ATOMIC_AREA), header, payload)
        await wait_for(env, lambda: tag in completions_by_tag(link, mark), 2000, f"{what}: completion on TX")
        await settle(env, 40)
        cpls = completions_by_tag(link, mark).get(tag, [])
        if check.equal(len(cpls), 1, f"{what}: completions sent"):
            diffs = answer.differences(cpls[0])
            check.expect(not diffs, f"{what}: UR completion ({answer}): {'; '.join(diffs)}")
            check.expect(not cpls[0].has_data(), f"{what}: UR completion carries no data")
        check.expect(item.eop_cycle is not None, f"{what}: taken on RX")
        check.equal((len(env.memory.read_log), len(env.memory.writes)), (reads, writes), f"{what}: memory accesses")
        await expect_errors(env, port, [cfg.ERR_UNSUP_REQ], log_bit=cfg.ERR_UNSUP_REQ, header=header, what=what)
        check.equal(await port_state(env, port), STATE_NORMAL, f"{what}: port state under FATAL_ONLY")
    await expect_errors(env, 1 - port, [], what="other port")
    check.final(minimum_checks=len(cases) * 8)
