# =============================================================================
# test_cpl_match.py
# Completion matching against sent requests and split points
# =============================================================================

import cocotb

from model import config as cfg
from tb.common import Pacer
from tb.env import BUSES, ECAM_HOST, Env
from tb.tlp import PcieId, is_cfg, is_mrd

from .cont_support import split_completions
from .err_support import CPL_SC, completion_carrier, completion_header, expect_errors, send_raw
from .trk_support import (
    OKAY, Completer, ReadBook, build_completions, clear_errors, config_completion, ctrl_value, detach_scoreboard, fill,
    settle, start, wait_for, wait_tasks,
)

SEEDS = {
    "completion_before_request_sent": [1, 2],
    "split_completions_at_64_bytes": [1, 2],
}

TAG_VALUES = 32
CTO_US = 50
SPLIT = 64
READ_BYTES = 384
STATUS_IDLE = 1 << 4

# Header type field of the requests on TX
TYPE_MEM = 0b00000
TYPE_CFG0 = 0b00100


class RequestHold:
    """Holds every memory and configuration request of a link until the test answers it."""

    def __init__(self, link):
        self.link = link
        self.held = []
        link.responder = self

    async def __call__(self, tlp):
        if is_mrd(tlp) or is_cfg(tlp):
            self.held.append(tlp)
            return True
        return False


def ecam(bus, register):
    return ECAM_HOST | (bus << 20) | (register << 2)


def request_type(link):
    return (int(link.tx_hdr.value) >> 24) & 0x1F


async def wait_idle(env, port, what):
    for _ in range(200):
        if (await env.read_reg(cfg.port_base(port) + cfg.STATUS)) & STATUS_IDLE:
            return True
        await settle(env, 10)
    env.checker.expect(False, f"{what}: port {port} not idle")
    return False


# =============================================================================
# Completions that arrive while the request waits for TX
# =============================================================================
@cocotb.test()
async def completion_before_request_sent(dut):
    """Completions for every tag while a read waits for tx_ready are unexpected; the real answer is taken."""
    env = Env(dut)
    check = env.checker
    port = 0
    link = env.links[port]
    bus = BUSES[port][0]
    hold = RequestHold(link)
    book = ReadBook(env)
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF))
    requester = (await env.read_reg(cfg.port_base(port) + cfg.REQ_ID)) & 0xFFFF
    completer = PcieId(bus, 0, 0)

    phases = ["memory read", "configuration read"]
    if env.seed % 2:
        phases.reverse()
    for phase, kind in enumerate(phases):
        what = f"{kind} waiting for TX"
        link.tx_pacer = Pacer(env.rng, 1.0)
        sent = len(link.tx_log)

        # Read of one DW, its request held at TX
        if kind == "memory read":
            offset = 0x4000 + 0x1000 * phase + 4 * env.rng.randrange(32)
            data = fill(env, port, offset, 4)
            address = env.host_address(port, 0, offset)
            lower = env.pcie_address(port, 0, offset) & 0x7F
            wanted = TYPE_MEM
        else:
            data = bytes(env.rng.getrandbits(8) for _ in range(4))
            address = ecam(bus, 0x10 + phase)
            lower = 0
            wanted = TYPE_CFG0
        task = env.host.start_read(address, 4, arid=1 + phase, size=2)
        if not await wait_for(env, lambda: int(link.tx_valid.value) and int(link.tx_sop.value), 300,
                              f"{what}: request presented on TX"):
            break
        check.equal(request_type(link), wanted, f"{what}: type of the request presented on TX")

        # One stray completion for each tag value
        stray = bytes(byte ^ 0xA5 for byte in data)
        answered_by = None
        for tag in range(TAG_VALUES):
            header = completion_header(1, int(completer), CPL_SC, 4, requester, tag, lower)
            item = send_raw(link, completion_carrier(), header, stray)
            await item.done.wait()
            await settle(env, 6)
            await expect_errors(env, port, [cfg.ERR_UNEXP_CPL], log_bit=cfg.ERR_UNEXP_CPL, header=header,
                                what=f"{what}: completion with tag {tag}")
            if task.done() and answered_by is None:
                answered_by = tag
            await clear_errors(env, port)
        check.equal(answered_by, None, f"{what}: tag of the completion that answered the host read")
        check.equal(len(link.tx_log), sent, f"{what}: TLPs sent while tx_ready was low")
        check.equal(int(link.tx_valid.value), 1, f"{what}: request still presented on TX")

        # TX resumes and the device answers the request
        link.tx_pacer = Pacer(env.rng, 0.0)
        if not await wait_for(env, lambda: bool(hold.held), 300, f"{what}: request sent"):
            break
        request = hold.held.pop(0)
        if kind == "memory read":
            check.expect(is_mrd(request), f"{what}: MRd sent")
            answers = split_completions(link, request)
        else:
            check.expect(is_cfg(request), f"{what}: CfgRd sent")
            answers = [config_completion(request, completer, data=data)]
        for cpl in answers:
            link.send(cpl)
        if await wait_tasks(env, [task], 1000, f"{what}: host read"):
            result = task.result()
            check.equal((int(result.resp), bytes(result.data).hex()), (OKAY, data.hex()),
                        f"{what}: host read response and data")
        read = book.find(address)
        check.expect(read is not None and read.done and read.resps == [OKAY], f"{what}: R beat OKAY")
        await settle(env, 20)
        await expect_errors(env, port, [], what=f"{what}: after the device's answer")
        await clear_errors(env, port)
    await env.finish()


# =============================================================================
# Completions split at 64-byte boundaries
# =============================================================================
def boundaries(tlp, step):
    start = int(tlp.address) + tlp.get_first_be_offset()
    end = start + tlp.get_be_byte_count()
    return start, end, list(range((start // step + 1) * step, end + 1, step))


async def held_read(env, completer, offset, what):
    """Starts a host read of READ_BYTES and returns its task, the device's data and the held MRd."""
    data = fill(env, completer.link.port, offset, READ_BYTES)
    address = env.host_address(completer.link.port, 0, offset)
    task = env.host.start_read(address, READ_BYTES, arid=3)
    if not await wait_for(env, lambda: bool(completer.held), 400, f"{what}: MRd on TX"):
        return task, data, None
    mrd = completer.held.pop(0)
    env.checker.equal((int(mrd.address), int(mrd.length)),
                      (env.pcie_address(completer.link.port, 0, offset), READ_BYTES // 4), f"{what}: one MRd")
    return task, data, mrd


async def expect_read(env, book, task, port, offset, data, what):
    check = env.checker
    if not await wait_tasks(env, [task], 6000, what):
        return
    read = book.find(env.host_address(port, 0, offset))
    check.equal(read.resps, [OKAY] * (READ_BYTES // 8), f"{what}: R responses")
    check.equal(bytes(task.result().data).hex(), data.hex(), f"{what}: read data")


def send_malformed(link, cpl):
    item = link.send(cpl)
    item.malformed = True
    return item


@cocotb.test()
async def split_completions_at_64_bytes(dut):
    """Completions ending on 64-byte boundaries are accepted under RCB 128; other split points are malformed."""
    env = Env(dut)
    check = env.checker
    detach_scoreboard(env)
    port = 0
    link = env.links[port]
    book = ReadBook(env)
    completer = Completer(env, port)
    completer.hold = True
    await start(env, ctrl_value(trigger=cfg.TRIG_OFF, mps=128, mrrs=512, rcb=128), cto=CTO_US)
    area = 0x50000

    for rcb in (128, 64):
        await wait_idle(env, port, f"RCB {rcb}")
        await env.write_reg(cfg.port_base(port) + cfg.CTRL, ctrl_value(trigger=cfg.TRIG_OFF, mps=128, mrrs=512,
                                                                       rcb=rcb))

        # Six completions of 64 bytes
        what = f"RCB {rcb}: 64-byte completions"
        offset = area + 0x40
        area += 0x1000
        task, data, mrd = await held_read(env, completer, offset, what)
        if mrd is None:
            break
        start_address, end, edges = boundaries(mrd, SPLIT)
        cpls = build_completions(link, mrd, ends=edges)
        check.equal([(int(cpl.byte_count), int(cpl.lower_address), int(cpl.length)) for cpl in cpls],
                    [(READ_BYTES - SPLIT * index, (0x40 + SPLIT * index) & 0x7F, SPLIT // 4)
                     for index in range(READ_BYTES // SPLIT)], f"{what}: byte count, lower address and length")
        for cpl in cpls:
            link.send(cpl)
        await expect_read(env, book, task, port, offset, data, what)
        await expect_errors(env, port, [], what=what)
        await clear_errors(env, port)

        # A first completion ending 32 bytes into a 64-byte block
        what = f"RCB {rcb}: first completion ending at 60h"
        offset = area + 0x40
        area += 0x1000
        task, data, mrd = await held_read(env, completer, offset, what)
        if mrd is None:
            break
        start_address, end, edges = boundaries(mrd, SPLIT)
        bad = build_completions(link, mrd, ends=[start_address + 0x20])[0]
        item = send_malformed(link, bad)
        await wait_for(env, lambda: item.eop_cycle is not None, 200, f"{what}: taken on RX")
        await settle(env, 20)
        await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header, what=what)
        check.expect(not task.done(), f"{what}: host read answered by the malformed completion")
        for cpl in build_completions(link, mrd, ends=edges):
            link.send(cpl)
        await expect_read(env, book, task, port, offset, data, f"{what}, then 64-byte completions")
        await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header,
                            what=f"{what}, then 64-byte completions")
        await clear_errors(env, port)

        # A second completion of 96 bytes ending at E0h
        what = f"RCB {rcb}: second completion ending at E0h"
        offset = area + 0x40
        area += 0x1000
        task, data, mrd = await held_read(env, completer, offset, what)
        if mrd is None:
            break
        start_address, end, edges = boundaries(mrd, SPLIT)
        first, bad = build_completions(link, mrd, ends=[start_address + 0x40, start_address + 0xA0])[:2]
        check.equal((int(bad.byte_count), int(bad.lower_address), int(bad.length)), (READ_BYTES - 0x40, 0x00, 24),
                    f"{what}: byte count, lower address and length")
        link.send(first)
        item = send_malformed(link, bad)
        await wait_for(env, lambda: item.eop_cycle is not None, 200, f"{what}: taken on RX")
        await settle(env, 20)
        await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header, what=what)
        check.expect(not task.done(), f"{what}: host read answered with the malformed completion")
        for cpl in build_completions(link, mrd, ends=edges)[1:]:
            link.send(cpl)
        await expect_read(env, book, task, port, offset, data, f"{what}, then 64-byte completions")
        await expect_errors(env, port, [cfg.ERR_MALFORMED], log_bit=cfg.ERR_MALFORMED, header=item.header,
                            what=f"{what}, then 64-byte completions")
        await clear_errors(env, port)
    await expect_errors(env, 1 - port, [], what="other port")
    check.final(minimum_checks=40)
