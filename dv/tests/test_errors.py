# =============================================================================
# test_errors.py
# Error classification, logging and dropped TLPs
# =============================================================================

import cocotb

from model import config as cfg
from tb.env import DOORBELL, ECAM_HOST, SYSTEM_MEMORY, Env
from tb.tlp import CplStatus, PcieId, Tlp, TlpType, make_mrd, make_mwr

from .cont_support import HeldCompleter, HostTracker, fill_region, join, settle
from .err_support import (
    CPL_CA, CPL_UR, FMT_3DW, FMT_4DW_DATA, OKAY, SLVERR, STATE_NORMAL, TYPE_MEM, ExpiryClock, PinMonitor,
    clear_errors, completion_carrier, completion_header, ctrl_value, expect_errors, memwr_item, mrd_record,
    nonposted_carrier, port_state, posted_carrier, request_header, run_seed, send_raw, start_host_read, wait_for,
)
from .trk_support import TICK, Completer, ReadBook, TxBook, detach_scoreboard, start, until_cycle, wait_tasks

SEEDS = {
    "malformed_requests": [1, 2],
    "malformed_completions": [1],
    "unexpected_and_poisoned_completions": [1],
    "error_completions_to_host": [1],
    "poisoned_write_then_msi": [1],
    "device_requests_above_40_bits": [1],
    "receiver_overflow": [1],
    "first_error_log_held": [1],
    "log_timeout_with_unexpected_cpl": [1, 2],
    "log_host_stall_with_unexpected_cpl": [1],
}

WRITE_AREA = SYSTEM_MEMORY + 0x10000


async def error_env(dut, trigger=cfg.TRIG_OFF, **modes):
    env = Env(dut)
    pins = PinMonitor(env)
    tracker = HostTracker(env)
    await env.start(ctrl=ctrl_value(trigger, **modes))
    return env, pins, tracker


def writes_touching(pins, start, end):
    """Memory AWs whose burst overlaps [start, end)."""
    found = []
    for item in pins.aw.log:
        first = item.fields["awaddr"]
        last = first + 32 * (item.fields["awlen"] + 1)
        if first < end and start < last:
            found.append(item)
    return found


async def good_write(env, port, address, what):
    """A well-formed write that must land, proving the port still works after a drop."""
    data = bytes(env.rng.getrandbits(8) for _ in range(32))
    env.links[port].send(make_mwr(address, data, env.device_id(port)))
    await wait_for(env, lambda: env.memory.memory.read(address, 32) == data, 2000, f"{what}: follow-up write")


# =============================================================================
# Malformed requests from the device
# =============================================================================
def malformed_cases(env, port):
    """Each case builds one faulty TLP; the address it must never write, or None for reads."""
    rid = env.device_id(port)
    link = env.links[port]
    area = WRITE_AREA + 0x2000 * port

    def data(dwords):
        return bytes(env.rng.getrandbits(8) for _ in range(4 * dwords))

    def write(offset, payload, **fields):
        return lambda: (memwr_item(link, area + offset, payload, rid, **fields), area + offset)

    def raw_np(header, address):
        return lambda: (send_raw(link, nonposted_carrier(address), header), None)

    return [
        ("unknown type 3DW", lambda: (send_raw(
            link, nonposted_carrier(), request_header(FMT_3DW, 0b00011, 1, rid, 3, 0xF, 0, area)), None)),
        ("unknown type 4DW with data", lambda: (send_raw(
            link, posted_carrier(area), request_header(FMT_4DW_DATA, 0b11000, 1, rid, 0, 0xF, 0, area + 0x100),
            data(1)), area + 0x100)),
        ("payload shorter than length", write(0x200, data(3), length=4)),
        ("payload longer than length", write(0x300, data(3), length=2)),
        ("digest flag without digest", write(0x400, data(2), td=1)),
        ("write crossing 4 KB", write(0xFF8, data(4))),
        ("read crossing 4 KB", raw_np(request_header(FMT_3DW, TYPE_MEM, 2, rid, 5, 0xF, 0xF, area + 0x1FFC),
                                      area + 0x1FFC)),
        ("payload above MPS", write(0x500, data(33))),
        ("last BE set on a 1 DW write", write(0x600, data(1), first_be=0xF, last_be=0xF)),
        ("first BE zero on a 2 DW write", write(0x700, data(2), first_be=0x0, last_be=0xF)),
        ("last BE zero on a 3 DW write", write(0x800, data(3), first_be=0xF, last_be=0x0)),
        ("first BE with a gap", write(0x900, data(3), first_be=0x5, last_be=0xF)),
        ("last BE not from byte 0", write(0xA00, data(3), first_be=0xF, last_be=0xE)),
        ("2 DW write off a QW boundary with a gap", write(0xB04, data(2), first_be=0x1, last_be=0x8)),
        ("read with a first BE gap", raw_np(request_header(FMT_3DW, TYPE_MEM, 3, rid, 6, 0x5, 0xF, area + 0xC00),
                                            area + 0xC00)),
    ]


@cocotb.test()
async def malformed_requests(dut):
    """Every malformed request kind is dropped, sets bit 0 and logs its header; the port keeps working."""
    env, pins, _ = await error_env(dut, trigger=cfg.TRIG_OFF)
    port = run_seed() % 2
    link = env.links[port]
    tx_before = len(link.tx_log)
    for index, (name, build) in enumerate(malformed_cases(env, port)):
        await clear_errors(env, port)
        ph_before = int(getattr(dut, f"pcie{port}_fc_ph_alloc").value)
        item, address = build()
        await item.done.wait()
        await settle(env, 40)
        await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header,
                            what=name)
        if address is not None:
            env.checker.equal(writes_touching(pins, address & ~31, address + 4 * 64), [],
                              f"{name}: memory writes of the dropped TLP")
        if address is not None and item.header[0] & 0x1F == TYPE_MEM:
            ph_after = int(getattr(dut, f"pcie{port}_fc_ph_alloc").value)
            env.checker.equal((ph_after - ph_before) % 256, 1, f"{name}: PH credit returned for the dropped TLP")
        env.checker.equal(len(link.tx_log), tx_before, f"{name}: TLPs sent toward the device")
        await good_write(env, port, WRITE_AREA + 0x8000 + 0x40 * index, name)
        await clear_errors(env, port)
        await expect_errors(env, port, [], what=f"{name} cleared")

    # Legal corner cases that must not be flagged
    rid = env.device_id(port)
    cases = []
    tlp = make_mwr(WRITE_AREA + 0x9000, bytes(range(8)), rid, first_be=0x1, last_be=0x8)
    cases.append(("2 DW QW-aligned write with gaps", tlp, {}))
    tlp = make_mwr(WRITE_AREA + 0x9100, bytes(range(16)), rid)
    tlp.td = True
    cases.append(("write with digest", tlp, {"digest": True}))
    tlp = make_mwr(WRITE_AREA + 0x9200, bytes(4), rid, first_be=0x0, last_be=0x0)
    cases.append(("zero-length write", tlp, {}))
    for name, tlp, faults in cases:
        link.send(tlp, **faults)
    await env.quiesce()
    await expect_errors(env, port, [], what="legal corner cases")
    await env.finish()


# =============================================================================
# Malformed completions
# =============================================================================
def held_read(env, port, completer, size):
    offset = 0x2000 + 0x1000 * env.rng.randrange(16)
    fill_region(env, port, 0, offset, size)
    task = env.host.start_read(env.host_address(port, 0, offset), size, arid=port)
    return task


async def next_held(env, completer, what):
    await wait_for(env, lambda: bool(completer.held), 500, f"{what}: MRd on TX")
    return completer.held.pop(0)


@cocotb.test()
async def malformed_completions(dut):
    """Completions whose byte count, lower address, length or split disagree with the read."""
    env, pins, tracker = await error_env(dut, trigger=cfg.TRIG_OFF)
    port = 1
    link = env.links[port]
    completer = HeldCompleter(link, rcb=64, mps=128)
    link.responder = completer
    cases = ("byte count", "lower address", "length short", "split off RCB")
    for name in cases:
        await clear_errors(env, port)
        size = 256 if name == "split off RCB" else 64
        task = held_read(env, port, completer, size)
        mrd = await next_held(env, completer, name)
        good = completer.completions(mrd)
        first = good[0]
        payload = bytes(first.data)
        byte_count = int(first.byte_count)
        lower = int(first.lower_address)
        length = len(payload) // 4
        if name == "byte count":
            header = completion_header(length, int(first.completer_id), 0, byte_count + 4, int(mrd.requester_id),
                                       int(mrd.tag), lower)
        elif name == "lower address":
            header = completion_header(length, int(first.completer_id), 0, byte_count, int(mrd.requester_id),
                                       int(mrd.tag), lower ^ 0x8)
        elif name == "length short":
            payload = payload[:-4]
            header = completion_header(length - 1, int(first.completer_id), 0, byte_count, int(mrd.requester_id),
                                       int(mrd.tag), lower)
        else:
            payload = payload[:40]
            header = completion_header(10, int(first.completer_id), 0, byte_count, int(mrd.requester_id),
                                       int(mrd.tag), lower)
        item = send_raw(link, completion_carrier(), header, payload)
        await item.done.wait()
        await settle(env, 40)
        await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header,
                            what=f"completion with wrong {name}")
        env.checker.expect(not task.done(), f"completion with wrong {name}: host read ended on a dropped completion")
        for cpl in good:
            link.send(cpl)
        await join(env, [task], 5000, "host requests answered")
        await clear_errors(env, port)
    await env.finish()


@cocotb.test()
async def unexpected_and_poisoned_completions(dut):
    """Unknown tag and wrong requester ID are dropped as unexpected; a poisoned completion fails its read."""
    env, pins, tracker = await error_env(dut, trigger=cfg.TRIG_OFF)
    port = 0
    link = env.links[port]
    completer = HeldCompleter(link, rcb=64, mps=128)
    link.responder = completer

    for name in ("tag not in flight", "wrong requester ID"):
        await clear_errors(env, port)
        task = held_read(env, port, completer, 32)
        mrd = await next_held(env, completer, name)
        good = completer.completions(mrd)
        cpl = good[0]
        tag = (int(mrd.tag) + 7) % 32 if name == "tag not in flight" else int(mrd.tag)
        requester = int(mrd.requester_id) if name == "tag not in flight" else int(mrd.requester_id) ^ 0x0100
        header = completion_header(len(cpl.data) // 4, int(cpl.completer_id), 0, int(cpl.byte_count), requester,
                                   tag, int(cpl.lower_address))
        item = send_raw(link, completion_carrier(), header, bytes(cpl.data))
        await item.done.wait()
        await settle(env, 40)
        await expect_errors(env, port, [cfg.ERR_UNEXP_CPL], log_bit=cfg.ERR_UNEXP_CPL, header=item.header,
                            what=name)
        env.checker.expect(not task.done(), f"{name}: host read ended on an unexpected completion")
        for cpl in good:
            link.send(cpl)
        await join(env, [task], 5000, "host requests answered")

    # Poisoned completion: the read fails with SLVERR
    await clear_errors(env, port)
    task = held_read(env, port, completer, 64)
    mrd = await next_held(env, completer, "poisoned completion")
    items = completer.answer(mrd, poison_index=0)
    await join(env, [task], 5000, "host requests answered")
    await settle(env, 20)
    await expect_errors(env, port, [cfg.ERR_POISON], log_bit=cfg.ERR_POISON, header=items[0].header,
                        what="poisoned completion")
    reads = [request for request in tracker.requests if request.kind == "read" and request.port == port]
    env.checker.equal([entry["resp"] for entry in reads[-1].beats], [SLVERR] * (reads[-1].length + 1),
                      "poisoned completion: R responses")
    await clear_errors(env, port)
    await env.finish()


@cocotb.test()
async def error_completions_to_host(dut):
    """UR and CA completions fail memory reads with SLVERR; a configuration UR reads all-ones OKAY."""
    env, pins, tracker = await error_env(dut, trigger=cfg.TRIG_OFF)
    port = 0
    link = env.links[port]
    completer = HeldCompleter(link, rcb=64, mps=128)
    link.responder = completer
    for status in (CPL_UR, CPL_CA):
        task = held_read(env, port, completer, 16)
        mrd = await next_held(env, completer, f"status {status}")
        completer.error_completion(mrd, status)
        await join(env, [task], 5000, "host requests answered")
    await settle(env, 10)
    reads = [request for request in tracker.requests if request.kind == "read"]
    for request, name in zip(reads[-2:], ("UR", "CA")):
        env.checker.equal([entry["resp"] for entry in request.beats], [SLVERR, SLVERR],
                          f"memory read answered {name}: R responses")

    # Configuration requests: the endpoint answers CA when told, and a Type 1 request to an empty bus gets UR
    async def config_abort(tlp):
        if tlp.fmt_type in (TlpType.CFG_READ_0, TlpType.CFG_WRITE_0) and (int(tlp.address) & 0xFFC) == 0x10 << 2:
            cpl = Tlp.create_completion_for_tlp(tlp, PcieId(tlp.completer_id.bus, 0, 0), False, CplStatus.CA)
            link.send(cpl)
            return True
        return await completer(tlp)

    link.responder = config_abort
    ecam_port0 = ECAM_HOST | (1 << 20)
    value = await env.host.read(ecam_port0 | (0x10 << 2), 4, arid=3, size=2)
    env.checker.equal(int(value.resp), SLVERR, "configuration read answered CA: RRESP")
    response = await env.host.write(ecam_port0 | (0x10 << 2), b"\x01\x02\x03\x04", awid=3, size=2)
    env.checker.equal(int(response.resp), SLVERR, "configuration write answered CA: BRESP")
    ecam_port1_type1 = ECAM_HOST | (3 << 20)
    value = await env.host.read(ecam_port1_type1, 4, arid=4, size=2)
    env.checker.equal((int(value.resp), bytes(value.data)), (OKAY, b"\xff" * 4), "configuration read answered UR")
    response = await env.host.write(ecam_port1_type1 | 0x10, b"\x01\x02\x03\x04", awid=4, size=2)
    env.checker.equal(int(response.resp), OKAY, "configuration write answered UR: BRESP")
    await settle(env, 20)
    for index in range(2):
        await expect_errors(env, index, [], what="received UR and CA completions are not block errors")
    await env.finish()


# =============================================================================
# Device writes that must not reach memory
# =============================================================================
@cocotb.test()
async def poisoned_write_then_msi(dut):
    """A poisoned MemWr is dropped and logged, and a later MSI is not held by it (off and fatal-only)."""
    env, pins, tracker = await error_env(dut, trigger=cfg.TRIG_OFF)
    env.memory.b_delay = (20, 60)
    for trigger in (cfg.TRIG_OFF, cfg.TRIG_FATAL_ONLY):
        for port in range(2):
            await env.write_reg(cfg.port_base(port) + cfg.CTRL, ctrl_value(trigger))
        port = env.rng.randrange(2)
        link = env.links[port]
        rid = env.device_id(port)
        await clear_errors(env, port)
        address = WRITE_AREA + 0x4000 + 0x100 * trigger
        before = env.memory.memory.read(address, 64)
        link.send(make_mwr(address - 0x40, bytes(range(64)), rid))
        poisoned = make_mwr(address, bytes(0xA5 for _ in range(64)), rid, ep=True)
        item = link.send(poisoned)
        link.send(make_mwr(address + 0x40, bytes(range(64)), rid))
        msi = make_mwr(DOORBELL + 0x10, (0x5A000000 + trigger).to_bytes(4, "little"), rid)
        link.send(msi)
        await env.quiesce()
        await expect_errors(env, port, [cfg.ERR_POISON], log_bit=cfg.ERR_POISON, header=item.header,
                            what=f"poisoned write, trigger {trigger}")
        env.checker.equal(env.memory.memory.read(address, 64), before, "poisoned write data in memory")
        env.checker.equal(writes_touching(pins, address, address + 64), [], "memory writes of the poisoned TLP")
        env.checker.equal((await env.read_reg(cfg.port_base(port) + cfg.STATUS)) >> 2 & 3, 1,
                          f"port state after a poisoned write, trigger {trigger}")
        await clear_errors(env, port)
    env.checker.equal(len(env.irq.messages), 2, "MSIs raised after poisoned writes")
    await env.finish()


@cocotb.test()
async def device_requests_above_40_bits(dut):
    """Writes and reads at or above 2^40, and a doorbell read, are unsupported requests."""
    env, pins, tracker = await error_env(dut, trigger=cfg.TRIG_OFF)
    port = 1
    link = env.links[port]
    rid = env.device_id(port)
    alias = WRITE_AREA + 0x6000
    high = (1 << 40) | alias
    before = env.memory.memory.read(alias, 64)
    item = link.send(make_mwr(high, bytes(range(64)), rid))
    link.send(make_mwr(DOORBELL + 0x20, (0x40000001).to_bytes(4, "little"), rid))
    await env.quiesce()
    await expect_errors(env, port, [cfg.ERR_UNSUP_REQ], log_bit=cfg.ERR_UNSUP_REQ, header=item.header,
                        what="write above 2^40")
    env.checker.equal(env.memory.memory.read(alias, 64), before, "memory at the 40-bit alias of the write")
    env.checker.equal(writes_touching(pins, alias, alias + 64), [], "memory writes at the 40-bit alias")
    env.checker.equal(len(env.irq.messages), 1, "MSI after the unsupported write")

    for name, address in (("read above 2^40", high), ("doorbell read", DOORBELL)):
        await clear_errors(env, port)
        tlp = make_mrd(address, 16, rid, 9)
        item = link.send(tlp)
        await env.quiesce()
        await expect_errors(env, port, [cfg.ERR_UNSUP_REQ], log_bit=cfg.ERR_UNSUP_REQ, header=item.header,
                            what=name)
        env.checker.equal([entry for entry in pins.ar.log if entry.fields["araddr"] == (address & ~31) % (1 << 40)],
                          [], f"{name}: memory read issued")
    await clear_errors(env, port)
    await env.finish()


# =============================================================================
# Credits
# =============================================================================
@cocotb.test()
async def receiver_overflow(dut):
    """A posted TLP beyond the advertised PH or PD credits is dropped as a receiver overflow."""
    env, pins, tracker = await error_env(dut, trigger=cfg.TRIG_OFF, mps256=True)
    port = 0
    link = env.links[port]
    rid = env.device_id(port)
    for name, dwords in (("PH", 1), ("PD", 64)):
        await clear_errors(env, port)
        env.memory.aw_pacer.busy = 1.0
        env.memory.w_pacer.busy = 1.0
        base = WRITE_AREA + (0x0 if name == "PH" else 0x8000)
        sent = []
        for index in range(40):
            sent.append(link.send(make_mwr(base + 0x100 * index, bytes(4 * dwords), rid)))

        streak = {"count": 0}

        def stuck():
            if len(link.rx_queue) > 0 and link.rx_current is None:
                streak["count"] += 1
            else:
                streak["count"] = 0
            return streak["count"] >= 20

        await wait_for(env, stuck, 4000, f"{name}: link model out of credits")
        alloc_name = "ph" if name == "PH" else "pd"
        alloc = int(getattr(dut, f"pcie{port}_fc_{alloc_name}_alloc").value)
        await settle(env, 50)
        env.checker.equal(int(getattr(dut, f"pcie{port}_fc_{alloc_name}_alloc").value), alloc,
                          f"{name}: credits freed with the memory port stalled")
        accepted = [item for item in sent if item.eop_cycle is not None]
        link.rx_queue.clear()
        extra_address = base + 0x100 * len(sent)
        item = memwr_item(link, extra_address, bytes(range(4 * dwords)), rid, flags=())
        link.ignore_credits = True
        await item.done.wait()
        link.ignore_credits = False
        await settle(env, 40)
        await expect_errors(env, port, [cfg.ERR_RX_OVERFLOW], log_bit=cfg.ERR_RX_OVERFLOW, header=item.header,
                            what=f"{name} overflow")
        env.memory.aw_pacer.busy = 0.0
        env.memory.w_pacer.busy = 0.0
        await wait_for(env, lambda: len(writes_touching(pins, base, extra_address)) >= len(accepted), 4000,
                       f"{name}: accepted writes reach memory")
        await settle(env, 100)
        env.checker.equal(writes_touching(pins, extra_address, extra_address + 4 * dwords), [],
                          f"{name}: memory write of the overflowing TLP")
        env.checker.equal(len(writes_touching(pins, base, extra_address)), len(accepted),
                          f"{name}: writes of the accepted TLPs")
    await clear_errors(env, port)
    await env.finish()


# =============================================================================
# Log behaviour
# =============================================================================
@cocotb.test()
async def first_error_log_held(dut):
    """The log keeps the first error until cleared, while status collects every error."""
    env, pins, tracker = await error_env(dut, trigger=cfg.TRIG_OFF)
    port = 1
    link = env.links[port]
    rid = env.device_id(port)
    first = memwr_item(link, WRITE_AREA + 0x100, bytes(12), rid, length=4)
    second = link.send(make_mwr(WRITE_AREA + 0x200, bytes(8), rid, ep=True))
    await env.quiesce()
    await expect_errors(env, port, [cfg.ERR_MALFORMED, cfg.ERR_POISON], log_bit=cfg.ERR_MALFORMED,
                        header=first.header, what="two errors")
    await env.write_reg(cfg.port_base(port) + cfg.LOG_CTRL, 1)
    status = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
    env.checker.equal(status, (1 << cfg.ERR_MALFORMED) | (1 << cfg.ERR_POISON), "status kept when the log clears")
    third = link.send(make_mwr(WRITE_AREA + 0x300, bytes(8), rid, ep=True))
    await env.quiesce()
    await expect_errors(env, port, [cfg.ERR_MALFORMED, cfg.ERR_POISON], log_bit=cfg.ERR_POISON,
                        header=third.header, what="error after the log was cleared")
    env.checker.equal(int(dut.irq_err.value), 1, "irq_err with unmasked status")
    await env.write_reg(cfg.port_base(port) + cfg.ERR_MASK, (1 << cfg.ERR_MALFORMED) | (1 << cfg.ERR_POISON))
    await settle(env, 4)
    env.checker.equal(int(dut.irq_err.value), 0, "irq_err with every set bit masked")
    env.checker.equal(await env.read_reg(cfg.IRQ_STATUS), 0, "IRQ_STATUS with every set bit masked")
    await env.write_reg(cfg.port_base(port) + cfg.ERR_MASK, 0)
    await settle(env, 4)
    env.checker.equal(await env.read_reg(cfg.IRQ_STATUS), 1 << port, "IRQ_STATUS of the port")
    await clear_errors(env, port)
    await settle(env, 4)
    env.checker.equal(int(dut.irq_err.value), 0, "irq_err after clearing")
    await env.finish()


# =============================================================================
# Headerless and logged errors in one cycle
# =============================================================================
CTO_US = 50
PERIOD = CTO_US * TICK
TAG_VALUES = 32
R_SLACK = 8


async def timer_env(dut, trigger):
    env = Env(dut)
    detach_scoreboard(env)
    port = run_seed() % 2
    env.links[port].line_rate = False
    book = ReadBook(env)
    tx = TxBook(env)
    completer = Completer(env, port)
    completer.hold = True
    await start(env, ctrl_value(trigger), cto=CTO_US)
    env.log.info("port %d", port)
    return env, port, ExpiryClock(env, port, completer, book, tx, CTO_US)


async def beats_taken(env, items, what):
    return await wait_for(env, lambda: all(item.eop_cycle is not None for item in items), 400, what)


def tags_not_in_flight(clock, in_flight=()):
    """Tag values of the port that are neither in flight nor timed out."""
    held_out = {int(record.tlp.tag) for record in clock.timed_out}
    return sorted(set(range(TAG_VALUES)) - set(in_flight) - held_out)


def stray_completion(env, completer, mrd, tag):
    """A one-beat completion shaped like the answer to mrd, sent with another tag value."""
    template = completer.completions(mrd)[0]
    payload = bytes(env.rng.getrandbits(8) for _ in range(len(template.data)))
    header = completion_header(len(payload) // 4, int(template.completer_id), 0, int(template.byte_count),
                               int(mrd.requester_id), tag, int(template.lower_address))
    return send_raw(completer.link, completion_carrier(), header, payload)


@cocotb.test()
async def log_timeout_with_unexpected_cpl(dut):
    """A timeout and an unexpected completion in one cycle: the log holds the completion with its own code."""
    env, port, clock = await timer_env(dut, cfg.TRIG_FATAL_ONLY)
    check = env.checker
    link = env.links[port]
    completer = clock.completer
    book = clock.book
    if not await clock.learn(0):
        check.final()
        return
    await settle(env, 40)

    # Unexpected completion on its own
    watch_from = await clock.unmask_only(cfg.ERR_UNEXP_CPL)
    free = tags_not_in_flight(clock)
    if not check.expect(free, "a tag value neither in flight nor timed out"):
        check.final()
        return
    probe = stray_completion(env, completer, clock.timed_out[-1].tlp, env.rng.choice(free))
    unexpected_delay = await clock.irq_delay(watch_from, probe, "unexpected completion alone")
    if unexpected_delay is None:
        check.final()
        return

    # Read A and two witness reads in one tick interval
    watch_from = await clock.unmask_only(cfg.ERR_CPL_TIMEOUT)
    await clock.align(8)
    shapes = (("read A", 0x80040, 8), ("witness before", 0x81040, 32), ("witness after", 0x82040, 8))
    tasks = [start_host_read(env, port, offset, size, arid=index + 1)
             for index, (_, offset, size) in enumerate(shapes)]
    if not await wait_for(env, lambda: len(completer.held) >= len(shapes), 500, "MRds of read A and the witnesses"):
        check.final()
        return
    mrds = [completer.take(env.pcie_address(port, 0, offset)) for _, offset, _ in shapes]
    records = [mrd_record(env, clock.tx, port, offset) for _, offset, _ in shapes]
    expiry = clock.expiry(records[0].sop_cycle)
    for (name, _, _), record in zip(shapes, records):
        check.expect(clock.safe(record.sop_cycle),
                     f"{name}: MRd {clock.offset_in_tick(record.sop_cycle)} cycles after a tick")
        check.equal(clock.expiry(record.sop_cycle), expiry, f"{name}: expiry cycle")
    env.log.info("read A: MRd at cycle %d, expiry at cycle %d", records[0].sop_cycle, expiry)
    free = tags_not_in_flight(clock, [int(record.tlp.tag) for record in records])
    if not check.expect(free, "a tag value neither in flight nor timed out"):
        check.final()
        return

    # Last beats at expiry - 1, expiry and expiry + 1
    await until_cycle(env, expiry - 30)
    completions = completer.completions(mrds[1])
    check.equal([len(cpl.data) for cpl in completions], [32], "one two-beat completion for the witness before")
    before = link.send(completions[0])
    before.hold_last = lambda cycle: cycle < expiry - 2
    unexpected = stray_completion(env, completer, mrds[2], env.rng.choice(free))
    after = link.send(completer.completions(mrds[2])[0])
    await wait_tasks(env, tasks, 2 * TICK + 400, "read A and the witness reads")
    await beats_taken(env, [before, unexpected, after], "completions around the expiry")
    await settle(env, 40)

    # Alignment
    check.equal([before.eop_cycle, unexpected.sop_cycle, unexpected.eop_cycle, after.eop_cycle],
                [expiry - 1, expiry, expiry, expiry + 1],
                "witness last beat, unexpected completion first and last beat, witness last beat")
    reads = [book.find(env.host_address(port, 0, offset)) for _, offset, _ in shapes]
    book.expect_failed(reads[0], "read A, never answered")
    book.expect_model(reads[1], "witness answered a cycle before the expiry")
    book.expect_failed(reads[2], "witness answered a cycle after the expiry")
    if reads[0].done:
        check.expect(reads[0].first_present > expiry,
                     f"SLVERR of read A at cycle {reads[0].first_present}, expiry at {expiry}")
    timeout_rise = clock.pins.irq_after(watch_from)
    check.equal(timeout_rise, expiry + clock.timeout_delay, "irq_err rise of the timeout bit")
    check.equal(unexpected.eop_cycle + unexpected_delay, timeout_rise,
                "ERR_STATUS unexpected completion bit against the timeout bit, cycle of the rise")

    # Status and log
    await expect_errors(env, port, [cfg.ERR_CPL_TIMEOUT, cfg.ERR_UNEXP_CPL], log_bit=cfg.ERR_UNEXP_CPL,
                        header=unexpected.header, what="timeout and unexpected completion in one cycle")
    check.equal(await port_state(env, port), STATE_NORMAL, "port state under the fatal-only trigger")
    check.final()


@cocotb.test()
async def log_host_stall_with_unexpected_cpl(dut):
    """The timeout of the last tag value raises a host stall; a completion in that cycle is logged with code 8."""
    env, port, clock = await timer_env(dut, cfg.TRIG_OFF)
    check = env.checker
    link = env.links[port]
    completer = clock.completer
    book = clock.book
    if not await clock.learn(0):
        check.final()
        return
    await settle(env, 40)

    # Late completion on its own
    watch_from = await clock.unmask_only(cfg.ERR_UNEXP_CPL)
    probe = link.send(completer.completions(clock.timed_out[-1].tlp)[0])
    unexpected_delay = await clock.irq_delay(watch_from, probe, "late completion alone")
    if unexpected_delay is None:
        check.final()
        return

    # Every value but one timed out
    index = 0
    while len(clock.timed_out) < TAG_VALUES - 1:
        count = min(16, TAG_VALUES - 1 - len(clock.timed_out))
        offsets = [0x90040 + 0x1000 * (index + number) for number in range(count)]
        index += count
        tasks = [start_host_read(env, port, offset, 8, arid=number) for number, offset in enumerate(offsets)]
        if not await wait_for(env, lambda: len(completer.held) >= count, 600, f"{count} MRds left to time out"):
            check.final()
            return
        completer.held.clear()
        if not await wait_tasks(env, tasks, PERIOD + 2 * TICK + 400, "reads left to time out"):
            check.final()
            return
        for offset in offsets:
            book.expect_failed(book.find(env.host_address(port, 0, offset)), "read left to time out")
            clock.timed_out.append(mrd_record(env, clock.tx, port, offset))
    await settle(env, 40)
    status = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
    check.equal((status >> cfg.ERR_HOST_STALL) & 1, 0, f"host stall with {len(clock.timed_out)} values timed out")

    # Last read, alone in its tick interval
    watch_from = await clock.unmask_only(cfg.ERR_HOST_STALL)
    await clock.align(8)
    offset = 0xC0040
    task = start_host_read(env, port, offset, 8, arid=1)
    if not await wait_for(env, lambda: len(completer.held) >= 1, 500, "MRd of the last read"):
        check.final()
        return
    last_mrd = completer.held.pop(0)
    record = mrd_record(env, clock.tx, port, offset)
    expiry = clock.expiry(record.sop_cycle)
    check.expect(clock.safe(record.sop_cycle), f"last MRd {clock.offset_in_tick(record.sop_cycle)} cycles after a tick")
    tags = [int(entry.tlp.tag) for entry in clock.timed_out + [record]]
    check.equal(sorted(tags), list(range(TAG_VALUES)), "tag values of the reads that time out")
    env.log.info("last read: MRd at cycle %d, expiry at cycle %d", record.sop_cycle, expiry)

    # A posted write ends a cycle before the expiry, so that the late completion
    # of the first timed-out read ends exactly at it and the last read's own
    # completion a cycle later.
    await until_cycle(env, expiry - 30)
    address = WRITE_AREA + 0xA000
    data = bytes(env.rng.getrandbits(8) for _ in range(32))
    leader = link.send(make_mwr(address, data, env.device_id(port)))
    leader.hold_last = lambda cycle: cycle < expiry - 2
    unexpected = link.send(completer.completions(clock.first_mrd)[0])
    late = link.send(completer.completions(last_mrd)[0])
    await wait_tasks(env, [task], 2 * TICK + 400, "last read")
    await beats_taken(env, [leader, unexpected, late], "TLPs around the last expiry")
    await wait_for(env, lambda: env.memory.memory.read(address, len(data)) == data, 1000, "posted write in memory")
    await settle(env, 40)

    # Alignment
    check.equal([leader.eop_cycle, unexpected.sop_cycle, unexpected.eop_cycle, late.eop_cycle],
                [expiry - 1, expiry, expiry, expiry + 1],
                "posted write last beat, unexpected completion first and last beat, late completion last beat")
    read = book.find(env.host_address(port, 0, offset))
    book.expect_failed(read, "last read, answered a cycle after its expiry")
    if read.done:
        check.expect(1 <= read.first_present - expiry <= R_SLACK,
                     f"SLVERR of the last read {read.first_present - expiry} cycles after its expiry at {expiry}, "
                     f"window [1, {R_SLACK}]")
    stall_rise = clock.pins.irq_after(watch_from)
    check.equal(stall_rise, expiry + clock.timeout_delay, "irq_err rise of the host stall bit against the timeout")
    check.equal(unexpected.eop_cycle + unexpected_delay, stall_rise,
                "ERR_STATUS unexpected completion bit against the host stall bit, cycle of the rise")

    # Status and log
    await expect_errors(env, port, [cfg.ERR_HOST_STALL, cfg.ERR_CPL_TIMEOUT, cfg.ERR_UNEXP_CPL],
                        log_bit=cfg.ERR_UNEXP_CPL, header=unexpected.header,
                        what="host stall, timeout and unexpected completion in one cycle")
    check.equal(await port_state(env, port), STATE_NORMAL, "port state under the off trigger")
    check.final()
