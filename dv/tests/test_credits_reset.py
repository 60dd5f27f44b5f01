# =============================================================================
# test_credits_reset.py
# Partner credit starvation, link loss per port, device read splits
# =============================================================================

import cocotb
from cocotb.triggers import Combine, RisingEdge

from model import config as cfg
from model.rc_model import first_be_offset, request_byte_count
from tb.common import now
from tb.device import SplitCompleter
from tb.env import BAR32, SYSTEM_MEMORY, Env
from tb.tlp import is_cpl, is_mrd, is_mwr, make_mrd

from .cmp_modes import completion_pieces, ctrl, wait_until
from .cont_support import (
    HeldCompleter, HostTracker, beat_matches_model, detach_scoreboard, fill_region, join, settle,
)
from .cr_support import (
    OKAY, SLVERR, STATE_NORMAL, CreditGate, PortTraffic, check_device_reads, check_device_writes, port_errors,
    tx_usage,
)
from .err_support import PinMonitor, port_state, wait_for
from .host_write import check_device_memory

SEEDS = {
    "credit_starvation_and_recovery": [1],
    "dr12_np_behind_many_posted": [1],
    "link_down_each_port_alone": [1],
    "device_reads_all_sizes": [1],
}

SMALL_CREDITS = {"ph": 2, "pd": 8, "nph": 1, "npd": 2}
DEFAULT_CREDITS = {"ph": 32, "pd": 1024, "nph": 32, "npd": 64}
INFINITE_CREDITS = {"ph": 0, "pd": 0, "nph": 0, "npd": 0, "cplh": 0, "cpld": 0}
HOLD_CYCLES = 3000
DOWN_CYCLES = 300
READ_AREA = 0x40000
WRITE_AREA = 0x10000


def random_bytes(env, length):
    return bytes(env.rng.getrandbits(8) for _ in range(length))


# =============================================================================
# Credit starvation
# =============================================================================
async def starved_burst(env, port, read_data, what, hold):
    """Writes and reads to one port while its partner returns no credit, then recovery."""
    check = env.checker
    link = env.links[port]
    rng = env.rng
    first = len(link.tx_log)
    link.credit_hold = hold
    start = now()

    writes = []
    for index in range(20):
        length = 8 if index < 2 else rng.choice((4, 8, 60, 64, 100, 128, 200, 256))
        offset = WRITE_AREA + 0x200 * index + rng.choice((0, 4, 8, 0x40))
        data = random_bytes(env, length)
        task = env.host.start_write(env.host_address(port, 0, offset), data, awid=index % 8)
        writes.append((task, offset, data))
    reads = []
    for index in range(10):
        length = rng.choice((8, 64, 128, 256, 512))
        offset = rng.randrange(0, len(read_data) - length, 8)
        task = env.host.start_read(env.host_address(port, 0, READ_AREA + offset), length, arid=8 + index % 8)
        reads.append((task, offset, length))

    if hold:
        await settle(env, HOLD_CYCLES)
        used = tx_usage(link, first)
        limits = link.credit_init
        check.expect(used["ph"] <= limits["ph"] and used["pd"] <= limits["pd"],
                     f"{what}: posted TLPs during the hold use {used['ph']} PH and {used['pd']} PD, "
                     f"limits {limits['ph']} and {limits['pd']}")
        check.expect(used["nph"] <= limits["nph"] and used["npd"] <= limits["npd"],
                     f"{what}: NP TLPs during the hold use {used['nph']} NPH, limit {limits['nph']}")
        # The first two writes are one-credit TLPs, so the posted header credits run out first
        check.equal(used["ph"], limits["ph"], f"{what}: posted TLPs sent with the initial credits")
        pending = sum(1 for task, _, _ in reads if not task.done())
        check.expect(pending > 0, f"{what}: every read answered although NP credits were withheld")
        env.log.info("%s: during the hold %s, %d reads pending", what, used, pending)
        link.credit_hold = False

    done = await join(env, [task for task, _, _ in writes + reads], 40000, f"{what}: host requests answered")
    env.log.info("%s: all answered %d cycles after start", what, now() - start)
    if not done:
        return
    for task, offset, data in writes:
        check.equal(int(task.result().resp), OKAY, f"{what}: BRESP of the write at {offset:#x}")
    for task, offset, length in reads:
        result = task.result()
        check.equal(int(result.resp), OKAY, f"{what}: RRESP of the read at {offset:#x}")
        check.equal(bytes(result.data).hex(), read_data[offset:offset + length].hex(),
                    f"{what}: data of the read at {offset:#x}, {length} B")
    await env.quiesce()
    check.equal(link.lost, [], f"{what}: TLPs lost on the link")

    # Each write's bytes sent exactly once, in AW order
    sent = [record.tlp for record in link.tx_log[first:] if is_mwr(record.tlp)]
    expected_bytes = sum(len(data) for _, _, data in writes)
    sent_bytes = sum(bin(int(tlp.first_be)).count("1") + (bin(int(tlp.last_be)).count("1") if tlp.length > 1 else 0)
                     + 4 * max(0, int(tlp.length) - 2) for tlp in sent)
    check.equal(sent_bytes, expected_bytes, f"{what}: enabled MemWr bytes sent")


@cocotb.test()
async def credit_starvation_and_recovery(dut):
    env = Env(dut)
    check = env.checker
    for link in env.links:
        link.responder = SplitCompleter(link, env.rng, rcb=64, mps=128)
        link.credit_delay = (2, 12)
    read_data = random_bytes(env, 0x2000)

    for port in range(2):
        other = 1 - port
        env.links[port].set_credits(**SMALL_CREDITS)
        env.links[other].set_credits(**DEFAULT_CREDITS)
        await env.start(ctrl=ctrl(trigger=cfg.TRIG_OFF))
        env.fill_bar(port, env.pcie_address(port, 0, READ_AREA), read_data)
        await starved_burst(env, port, read_data, f"port {port} starved", hold=True)
        check_device_memory(env)
        env.scoreboard.final()
        for number in range(2):
            check.equal(await port_errors(env, number), 0, f"port {port} starved: port {number} ERR_STATUS")

    # Every type infinite
    for link in env.links:
        link.set_credits(**INFINITE_CREDITS)
    await env.start(ctrl=ctrl(trigger=cfg.TRIG_OFF))
    for port in range(2):
        check.equal(int(env.links[port].fc_inf.value), 0x3F, f"port {port} fc_inf with every type infinite")
        env.fill_bar(port, env.pcie_address(port, 0, READ_AREA), read_data)
    await Combine(*(cocotb.start_soon(starved_burst(env, port, read_data, f"port {port} infinite", hold=False))
                    for port in range(2)))
    check_device_memory(env)
    await env.finish()


# =============================================================================
# DR-12: a non-posted head waiting on NPH while many posted TLPs are granted
# =============================================================================
@cocotb.test()
async def dr12_np_behind_many_posted(dut):
    env = Env(dut)
    check = env.checker
    port = 0
    link = env.links[port]
    link.responder = SplitCompleter(link, env.rng, rcb=64, mps=128)
    link.set_credits(nph=1)
    gate = CreditGate(link, heads=("nph",))
    await env.start(ctrl=ctrl(trigger=cfg.TRIG_OFF))
    first_data = random_bytes(env, 64)
    waiting_data = random_bytes(env, 64)
    env.fill_bar(port, env.pcie_address(port, 0, 0x1000), first_data)
    env.fill_bar(port, env.pcie_address(port, 0, 0x2000), waiting_data)
    target = 0x8000

    # The only NPH credit goes to a first read, whose return is withheld
    gate.closed = True
    result = await env.host.read(env.host_address(port, 0, 0x1000), 64, arid=1)
    check.equal((int(result.resp), bytes(result.data).hex()), (OKAY, first_data.hex()), "first read")

    # A second read waits at the NP head while 40 posted writes are granted
    waiting = env.host.start_read(env.host_address(port, 0, 0x2000), 64, arid=2)
    await wait_until(env, lambda: len(env.host.monitor.ar_log) >= 2, 200, "AR of the waiting read")
    mark = len(link.tx_log)
    payloads = [bytes([index]) * 32 + random_bytes(env, 32) for index in range(40)]
    for index, data in enumerate(payloads):
        response = await env.host.write(env.host_address(port, 0, target), data, awid=3 + index % 4)
        check.equal(int(response.resp), OKAY, f"BRESP of posted write {index}")
    await wait_until(env, lambda: sum(1 for r in link.tx_log[mark:] if is_mwr(r.tlp)) >= 40, 5000,
                     "40 MemWr sent while NPH is withheld")
    await settle(env, 200)
    check.equal(sum(1 for r in link.tx_log[mark:] if is_mrd(r.tlp)), 0, "MRd sent while NPH is withheld")
    check.expect(not waiting.done(), "waiting read answered while NPH is withheld")

    # A read of the written address, then NPH returns
    late = env.host.start_read(env.host_address(port, 0, target), 64, arid=7)
    await settle(env, 200)
    check.equal(sum(1 for r in link.tx_log[mark:] if is_mrd(r.tlp)), 0, "MRd sent before NPH returned")
    gate.open()
    done = await join(env, [waiting, late], 5000, "reads after NPH returned")
    if done:
        check.equal((int(waiting.result().resp), bytes(waiting.result().data).hex()), (OKAY, waiting_data.hex()),
                    "read that waited at the NP head")
        check.equal((int(late.result().resp), bytes(late.result().data).hex()), (OKAY, payloads[-1].hex()),
                    "read after 40 writes returns the last write")
    order = [("W" if is_mwr(r.tlp) else "R", int(r.tlp.address)) for r in link.tx_log[mark:]]
    target_pcie = BAR32[port] + target
    last_write = max((i for i, (kind, _) in enumerate(order) if kind == "W"), default=None)
    late_read = [i for i, (kind, address) in enumerate(order) if kind == "R" and address == target_pcie]
    check.expect(len(late_read) == 1 and last_write is not None and late_read[0] > last_write,
                 f"MRd of the late read after all 40 MemWr: MRd at {late_read}, last MemWr at {last_write}")
    await env.finish()


# =============================================================================
# Link down of one port under two-way traffic
# =============================================================================
class FirstCycleAccess:
    """Starts a host read and write of a port when its dl_up rises."""

    def __init__(self, env, port, read_offset, write_offset, write_data):
        self.env = env
        self.port = port
        self.link = env.links[port]
        self.armed = False
        self.rise = None
        self.tasks = []
        self.read_offset = read_offset
        self.write_offset = write_offset
        self.write_data = write_data
        self.original = self.link._link_step
        self.link._link_step = self._step

    def _step(self, cycle, in_reset):
        was_up = self.link.up
        self.original(cycle, in_reset)
        if self.armed and self.link.up and not was_up:
            self.armed = False
            self.rise = cycle
            self.env.model.port_normal[self.port] = True
            host = self.env.host
            self.tasks.append(host.start_read(self.env.host_address(self.port, 0, self.read_offset), 64, arid=60))
            self.tasks.append(host.start_write(self.env.host_address(self.port, 0, self.write_offset),
                                               self.write_data, awid=61))


def healthy(env, tracker, port, begin, what):
    """Every request to a port that stayed up answered OKAY with the model's data."""
    check = env.checker
    for request in tracker.to_port(port):
        if request.issue < begin or request.route != "port":
            continue
        if not check.expect(request.answered and request.done != "reset", f"{what}: {request} never answered"):
            continue
        if request.kind == "read":
            wrong = [index for index in range(len(request.beats)) if not beat_matches_model(env, request, index)]
            check.equal(wrong, [], f"{what}: {request} beats differing from the model")
        else:
            check.equal(request.b["resp"], OKAY, f"{what}: {request} BRESP")


async def first_high(env, signal, after, timeout):
    while now() - after <= timeout:
        await RisingEdge(env.dut.clk)
        if int(signal.value):
            return now()
    return None


@cocotb.test()
async def link_down_each_port_alone(dut):
    env = Env(dut)
    detach_scoreboard(env)
    check = env.checker
    pins = PinMonitor(env)
    tracker = HostTracker(env)
    for link in env.links:
        completer = HeldCompleter(link, rcb=64, mps=128)
        completer.hold = False
        link.responder = completer
    await env.start(ctrl=ctrl(trigger=cfg.TRIG_OFF))
    fills = {}
    for port in range(2):
        fills[port] = (READ_AREA, 0x2000)
        fill_region(env, port, 0, READ_AREA, 0x2000)
    first_read = {port: fill_region(env, port, 0, 0x3000, 64) for port in range(2)}

    for port in range(2):
        other = 1 - port
        what = f"link down of port {port}"
        link = env.links[port]
        begin = now()
        traffic = [PortTraffic(env, number, fills[number]) for number in range(2)]
        for stream in traffic:
            stream.start()
        await settle(env, 600)

        # Surprise link down of this port alone
        fall_mark = now()
        link.forced_down = DOWN_CYCLES
        await wait_for(env, lambda: pins.first_edge(pins.dl_up[port], 0, fall_mark) is not None, 50, "dl_up falls")
        fall = pins.first_edge(pins.dl_up[port], 0, fall_mark)
        env.model.port_normal[port] = False
        access = FirstCycleAccess(env, port, 0x3000, 0x5000, random_bytes(env, 32))
        await wait_for(env, lambda: int(getattr(dut, f"pcie{port}_link_disable").value) == 0
                       and now() > fall + DOWN_CYCLES - 40,
                       4000, f"{what}: link_disable falls")
        traffic[port].host_enabled = False
        traffic[other].host_enabled = False
        await settle(env, 3)
        access.armed = True
        await wait_for(env, lambda: access.rise is not None, 200, f"{what}: dl_up rises again")
        rx_up = await first_high(env, getattr(dut, f"pcie{port}_rx_ready"), access.rise, 10)
        await join(env, access.tasks, 3000, f"{what}: first-cycle access answered")
        for stream in traffic:
            stream.host_enabled = True
        await settle(env, 600)
        for stream in traffic:
            stream.stop()
        await join(env, [task for stream in traffic for _, task in stream.host_tasks], 6000,
                   f"{what}: host traffic answered")
        await settle(env, 400)
        relink = access.rise

        # The first-cycle access
        ar = [entry for entry in env.host.monitor.ar_log if entry["id"] == 60 and entry["cycle"] > fall]
        check.expect(bool(ar) and rx_up is not None, f"{what}: AR of the first-cycle read and RX ready seen")
        if ar and rx_up is not None:
            env.log.info("%s: dl_up rise %d, RX ready first high %d, AR handshake %d", what, relink, rx_up,
                         ar[0]["cycle"])
            check.expect(ar[0]["cycle"] == rx_up,
                         f"{what}: AR at {ar[0]['cycle']} not in the first cycle the port is up ({rx_up})")
        if all(task.done() for task in access.tasks):
            result = access.tasks[0].result()
            check.equal((int(result.resp), bytes(result.data).hex()), (OKAY, first_read[port].hex()),
                        f"{what}: read in the first cycle the port is up")
            check.equal(int(access.tasks[1].result().resp), OKAY, f"{what}: write in the first cycle the port is up")
            readback = await env.host.read(env.host_address(port, 0, 0x5000), 32, arid=62)
            check.equal((int(readback.resp), bytes(readback.data).hex()), (OKAY, access.write_data.hex()),
                        f"{what}: read back of the first-cycle write")

        # The downed port: everything outstanding gets the contained response
        grace = fall + 4
        contained = 0
        outstanding = 0
        for request in tracker.to_port(port):
            if request.issue < begin or request.id in (60, 61, 62):
                continue
            if not check.expect(request.answered and request.done != "reset", f"{what}: {request} never answered"):
                continue
            answer = request.beats[0]["present"] if request.kind == "read" else request.done
            if request.issue >= relink + 3:
                normal = True
            elif answer >= grace and request.issue < relink:
                normal = False
            else:
                continue
            if request.kind == "read":
                if not normal:
                    contained += 1
                    outstanding += request.issue < fall
                    check.equal([entry["resp"] for entry in request.beats], [SLVERR] * len(request.beats),
                                f"{what}: {request} answered after the link down")
                elif request.route == "port":
                    wrong = [i for i in range(len(request.beats)) if not beat_matches_model(env, request, i)]
                    check.equal(wrong, [], f"{what}: {request} after the link returned, beats differing")
            else:
                expected = OKAY if normal else SLVERR
                contained += 0 if normal else 1
                outstanding += 0 if normal else request.issue < fall
                check.equal(request.b["resp"], expected, f"{what}: {request} BRESP")
        env.log.info("%s: %d contained answers, %d to requests outstanding at the link down", what, contained,
                     outstanding)
        check.expect(outstanding > 0, f"{what}: no host request outstanding at the link down")

        # The other port kept going without error
        healthy(env, tracker, other, begin, f"{what}: port {other}")
        beats = [entry for request in tracker.to_port(other) for entry in request.beats
                 if fall <= entry["cycle"] <= relink]
        mem_writes = [item for item in pins.aw.log if item.port == other and item.cycle is not None
                      and fall <= item.cycle <= relink]
        check.expect(beats and mem_writes,
                     f"{what}: port {other} traffic while port {port} was down: {len(beats)} R beats, "
                     f"{len(mem_writes)} memory writes")
        check_device_writes(env, traffic[other].device_writes, f"{what}: port {other}")
        check_device_reads(env, env.links[other], traffic[other].device_reads, f"{what}: port {other}")
        check_device_writes(env, traffic[port].device_writes, f"{what}: port {port} after relink", after=relink)
        check_device_reads(env, link, traffic[port].device_reads, f"{what}: port {port} after relink",
                           after=relink)
        check.equal(await port_errors(env, other), 0, f"{what}: port {other} ERR_STATUS")
        check.equal(await port_errors(env, port), 1 << cfg.ERR_LINK_DOWN, f"{what}: port {port} ERR_STATUS")
        check.equal(await port_state(env, other), STATE_NORMAL, f"{what}: port {other} state")
        check.equal(await port_state(env, port), STATE_NORMAL, f"{what}: port {port} state after relink")
        await env.write_reg(cfg.port_base(port) + cfg.ERR_STATUS, 0x3FFF)
    check.final(minimum_checks=50)


# =============================================================================
# Device reads of every size under each RCB and MPS
# =============================================================================
LENGTHS = (1, 2, 3, 4, 5, 15, 16, 17, 31, 32, 33, 63, 64, 65, 127, 128, 129, 255, 256, 257,
           511, 512, 513, 767, 1000, 1023, 1024)
ALIGNMENTS = (0x000, 0x004, 0x00C, 0x03C, 0x040, 0x044, 0x07C, 0x080, 0x0C4)
CONTIGUOUS = ((0xF, 0xF), (0xE, 0xF), (0xF, 0x7), (0xC, 0x3), (0x8, 0x1))


@cocotb.test()
async def device_reads_all_sizes(dut):
    env = Env(dut)
    check = env.checker
    port_of = (0, 1)
    for mps, rcb in ((128, 64), (128, 128), (256, 64), (256, 128)):
        what = f"MPS {mps} RCB {rcb}"
        await env.start(ctrl=ctrl(mps=mps, rcb=rcb))
        marks = [len(link.tx_log) for link in env.links]
        requests = [[], []]
        tag = [0, 0]
        page = 0
        for length in LENGTHS:
            for alignment in ALIGNMENTS:
                if alignment + 4 * length > 4096:
                    continue
                if length > 128 and alignment not in (0x000, 0x004, 0x044):
                    continue
                port = port_of[page % 2]
                address = SYSTEM_MEMORY + 0x1000 * page + alignment
                page += 1
                tlp = make_mrd(address, 4 * length, env.device_id(port), tag[port])
                first_be, last_be = CONTIGUOUS[page % len(CONTIGUOUS)]
                if length == 1:
                    first_be, last_be = (first_be & last_be) or 0xF, 0
                elif length == 2 and first_be == 0x8 and last_be == 0x1:
                    first_be, last_be = 0xC, 0x3
                tlp.first_be, tlp.last_be = first_be, last_be
                tag[port] = (tag[port] + 1) % 256
                env.links[port].send(tlp)
                requests[port].append(tlp)
        await env.quiesce(timeout=60000)
        env.scoreboard.final()

        # Each request's completions against the split rule and memory
        for port in range(2):
            link = env.links[port]
            by_tag = {}
            for record in link.tx_log[marks[port]:]:
                if is_cpl(record.tlp):
                    by_tag.setdefault(int(record.tlp.tag), []).append(record.tlp)
            for tlp in requests[port]:
                address = int(tlp.address)
                start = address + first_be_offset(int(tlp.first_be))
                end = start + request_byte_count(int(tlp.length), int(tlp.first_be), int(tlp.last_be))
                seen = by_tag.get(int(tlp.tag), [])
                label = f"{what}: port {port} MRd {int(tlp.length)} DW at {address:#x} BE {int(tlp.first_be):x}/" \
                        f"{int(tlp.last_be):x}"
                check.equal([(int(c.lower_address), int(c.byte_count) % 4096, int(c.length)) for c in seen],
                            [(la, bc % 4096, dw) for la, bc, dw in completion_pieces(start, end - start, mps, rcb)],
                            f"{label}: completions (lower address, byte count, DWs)")
                payload = b""
                for cpl in seen:
                    lower = int(cpl.lower_address) & 3
                    payload += bytes(cpl.data)[lower:] if not payload else bytes(cpl.data)
                expected = env.memory.memory.read(start, end - start)
                check.equal(payload[:end - start].hex(), expected.hex(), f"{label}: data")
                check.expect(all(int(c.status) == 0 for c in seen), f"{label}: completion status")
    await env.finish()
