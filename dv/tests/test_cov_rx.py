# =============================================================================
# test_cov_rx.py
# Device request types answered UR, locked completions, messages, long TLPs
# =============================================================================

import cocotb

from model import config as cfg
from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import ROUTE_LOCAL, ROUTE_TO_RC, MessageTlp, is_cpl

from .cont_support import detach_scoreboard, settle
from .err_support import (
    CPL_UR, FMT_3DW, FMT_3DW_DATA, clear_errors, completion_carrier, ctrl_value, dw0, expect_errors,
    header_bytes, memwr_item, nonposted_carrier, posted_carrier, request_header, send_raw, wait_for,
)

SEEDS = {
    "device_request_types_answered_ur": [1],
    "locked_completion_and_other_messages": [1],
    "payload_512_beats_past_length": [1],
}

PORT = 0
AREA = SYSTEM_MEMORY + 0x1C0000

# Type field values
TYPE_MRDLK = 0b00001
TYPE_IO = 0b00010
TYPE_CFG0 = 0b00100
TYPE_CFG1 = 0b00101
TYPE_FETCHADD = 0b01100
TYPE_SWAP = 0b01101
TYPE_CAS = 0b01110
TYPE_CPLLK = 0b01011

MSG_PM_PME = 0x18
MSG_VENDOR_1 = 0x7F

# The RX beat count is 9 bits wide
BEAT_BYTES = 16
BEAT_COUNT_WRAP = 512


# =============================================================================
# Requests the block does not serve
# =============================================================================
@cocotb.test()
async def device_request_types_answered_ur(dut):
    """Locked reads, I/O, configuration and atomic requests from a device each get one UR completion."""
    env = Env(dut)
    detach_scoreboard(env)
    await env.start(ctrl=ctrl_value(cfg.TRIG_OFF))
    link = env.links[PORT]
    rid = env.device_id(PORT)
    check = env.checker
    cases = (
        ("MRdLk", FMT_3DW, TYPE_MRDLK, 1, 0xF, 0x0, b""),
        ("IORd", FMT_3DW, TYPE_IO, 1, 0xF, 0x0, b""),
        ("IOWr", FMT_3DW_DATA, TYPE_IO, 1, 0xF, 0x0, bytes(4)),
        ("CfgRd0", FMT_3DW, TYPE_CFG0, 1, 0xF, 0x0, b""),
        ("CfgWr0", FMT_3DW_DATA, TYPE_CFG0, 1, 0x3, 0x0, bytes(4)),
        ("CfgRd1", FMT_3DW, TYPE_CFG1, 1, 0xF, 0x0, b""),
        ("CfgWr1", FMT_3DW_DATA, TYPE_CFG1, 1, 0xF, 0x0, bytes(4)),
        ("FetchAdd", FMT_3DW_DATA, TYPE_FETCHADD, 1, 0xF, 0x0, bytes(4)),
        ("Swap", FMT_3DW_DATA, TYPE_SWAP, 1, 0xF, 0x0, bytes(4)),
        ("CAS", FMT_3DW_DATA, TYPE_CAS, 2, 0xF, 0xF, bytes(8)),
    )
    for tag, (name, fmt, kind, length, first_be, last_be, payload) in enumerate(cases, start=0x40):
        what = f"{name} request"
        await clear_errors(env, PORT)
        index = len(link.tx_log)
        header = request_header(fmt, kind, length, rid, tag, first_be, last_be, AREA + 0x10 * tag)
        send_raw(link, nonposted_carrier(AREA), header, payload)

        def answered():
            return [entry.tlp for entry in link.tx_log[index:] if is_cpl(entry.tlp) and entry.tlp.tag == tag]

        await wait_for(env, answered, 2000, f"{what}: completion on TX")
        completions = answered()
        check.equal(len(completions), 1, f"{what}: completions sent")
        if completions:
            cpl = completions[0]
            check.equal(int(cpl.status), CPL_UR, f"{what}: completion status")
            check.equal(int(cpl.requester_id), rid, f"{what}: requester ID")
            check.equal(int(cpl.byte_count), 4, f"{what}: byte count")
            check.equal(int(cpl.lower_address), 0, f"{what}: lower address")
            check.expect(not cpl.has_data(), f"{what}: UR completion carries no data")
        await settle(env, 40)
        await expect_errors(env, PORT, [cfg.ERR_UNSUP_REQ], log_bit=cfg.ERR_UNSUP_REQ, header=header, what=what)
    check.final(minimum_checks=len(cases) * 7)


# =============================================================================
# Locked completions and messages without an action
# =============================================================================
@cocotb.test()
async def locked_completion_and_other_messages(dut):
    """A locked completion is unexpected; PM_PME and vendor messages are discarded without an error."""
    env = Env(dut)
    detach_scoreboard(env)
    await env.start(ctrl=ctrl_value(cfg.TRIG_OFF))
    link = env.links[PORT]
    rid = env.device_id(PORT)
    check = env.checker

    # CplLk for tag 3 of the root port
    await clear_errors(env, PORT)
    dw1 = (rid & 0xFFFF) << 16 | 4
    dw2 = 3 << 8
    header = header_bytes([dw0(FMT_3DW, TYPE_CPLLK, 0), dw1, dw2])
    item = send_raw(link, completion_carrier(), header)
    await wait_for(env, lambda: item.eop_cycle is not None, 1000, "CplLk taken")
    await settle(env, 40)
    await expect_errors(env, PORT, [cfg.ERR_UNEXP_CPL], log_bit=cfg.ERR_UNEXP_CPL, header=header,
                        what="locked completion")

    # Messages that only need discarding
    for name, tlp in (("PM_PME", MessageTlp(MSG_PM_PME, ROUTE_TO_RC, rid)),
                      ("Vendor_Defined Type 1 with data", MessageTlp(MSG_VENDOR_1, ROUTE_LOCAL, rid, data=bytes(4)))):
        await clear_errors(env, PORT)
        writes = len(env.memory.writes)
        sent = link.send(tlp)
        await wait_for(env, lambda: sent.eop_cycle is not None, 1000, f"{name} taken")
        await settle(env, 60)
        await expect_errors(env, PORT, [], what=name)
        check.equal(len(env.memory.writes), writes, f"{name}: memory writes")
        check.equal(int(dut.msi_valid.value), 0, f"{name}: interrupt message")
        check.equal(int(dut.pcie0_intx.value), 0, f"{name}: INTx levels")

    # The port still serves a plain write afterwards
    data = bytes(range(32))
    send_raw(link, posted_carrier(AREA, 8), request_header(FMT_3DW_DATA, 0, 8, rid, 0, 0xF, 0xF, AREA), data,
             flags=())
    await wait_for(env, lambda: env.memory.memory.read(AREA, 32) == data, 2000, "write after the messages")
    check.final(minimum_checks=8)


# =============================================================================
# TLP longer than the beat count
# =============================================================================
@cocotb.test()
async def payload_512_beats_past_length(dut):
    """A 4 DW write followed by 512 more beats is malformed, though its beat count modulo 512 matches its length."""
    env = Env(dut)
    detach_scoreboard(env)
    await env.start(ctrl=ctrl_value(cfg.TRIG_OFF))
    link = env.links[PORT]
    rid = env.device_id(PORT)
    check = env.checker

    await clear_errors(env, PORT)
    address = AREA + 0x800
    before = env.memory.memory.read(address, 64)
    writes = len(env.memory.writes)
    length = 4
    payload = bytes(env.rng.getrandbits(8) for _ in range(4 * length + BEAT_BYTES * BEAT_COUNT_WRAP))
    # The link model would count the wire payload as credits, so the header's are counted by hand
    link.ignore_credits = True
    item = memwr_item(link, address, payload, rid, length=length)
    await wait_for(env, lambda: item.eop_cycle is not None, 4000, "long write taken")
    link.ignore_credits = False
    link.rx_consumed["ph"] += 1
    link.rx_consumed["pd"] += 1
    check.expect(item.eop_cycle - item.sop_cycle >= BEAT_COUNT_WRAP, "long write spans more than 512 beats on RX")
    await settle(env, 60)
    await expect_errors(env, PORT, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header,
                        what="write 512 beats past its length")
    check.equal(len(env.memory.writes), writes, "memory writes of the dropped TLP")
    check.equal(env.memory.memory.read(address, 64), before, "memory at the dropped write's address")

    # The port still serves a plain write afterwards
    await clear_errors(env, PORT)
    data = bytes(range(32))
    send_raw(link, posted_carrier(AREA, 8), request_header(FMT_3DW_DATA, 0, 8, rid, 0, 0xF, 0xF, AREA), data,
             flags=())
    await wait_for(env, lambda: env.memory.memory.read(AREA, 32) == data, 2000, "write after the long TLP")
    await expect_errors(env, PORT, [], what="after the long TLP")
    check.final(minimum_checks=9)
