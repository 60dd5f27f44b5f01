# =============================================================================
# cr_support.py
# Credit gates, traffic streams and checks for credit tests
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from model import config as cfg
from tb.env import SYSTEM_MEMORY
from tb.link import CLASS_CREDITS
from tb.tlp import data_credits, fc_class, is_cpl, make_mrd, make_mwr

OKAY, SLVERR = 0, 2
STATE_NORMAL = 1


# =============================================================================
# Credit return gate
# =============================================================================
class CreditGate:
    """Holds back the credit returns of chosen classes while closed."""

    def __init__(self, link, heads=("nph",)):
        self.link = link
        self.heads = set(heads)
        self.closed = False
        self.held = []
        self.original = link._return_credits
        link._return_credits = self._gated

    def _gated(self, tlp):
        if self.closed and CLASS_CREDITS[fc_class(tlp)][0] in self.heads:
            self.held.append(tlp)
            return
        self.original(tlp)

    def open(self):
        self.closed = False
        held, self.held = self.held, []
        for tlp in held:
            self.original(tlp)


def tx_usage(link, start_index):
    """Header and data credits of each type used by the TLPs sent since a tx_log index."""
    used = {"ph": 0, "pd": 0, "nph": 0, "npd": 0, "cplh": 0, "cpld": 0}
    for record in link.tx_log[start_index:]:
        header, data = CLASS_CREDITS[fc_class(record.tlp)]
        used[header] += 1
        used[data] += data_credits(record.tlp)
    return used


# =============================================================================
# Two-way traffic on one port
# =============================================================================
class PortTraffic:
    """Host writes and reads plus device writes and reads on one port."""

    def __init__(self, env, port, read_fill):
        self.env = env
        self.port = port
        self.read_fill = read_fill
        self.running = False
        self.host_tasks = []
        self.device_writes = []
        self.device_reads = []
        self.write_offset = 0
        self.memory_offset = 0
        self.tag = 0
        self.host_enabled = True

    def start(self):
        self.running = True
        cocotb.start_soon(self._host_writes())
        cocotb.start_soon(self._host_reads())
        cocotb.start_soon(self._device_writes())
        cocotb.start_soon(self._device_reads())

    def stop(self):
        self.running = False

    def active(self, kind):
        return [task for kind_of, task in self.host_tasks if kind_of == kind and not task.done()]

    async def _host_writes(self):
        env = self.env
        while self.running:
            if self.host_enabled and len(self.active("write")) < 2:
                offset = 0x80000 + self.write_offset
                self.write_offset = (self.write_offset + 0x100) % 0x40000
                length = env.rng.choice((8, 64, 128))
                data = bytes(env.rng.getrandbits(8) for _ in range(length))
                awid = 16 + 4 * self.port + env.rng.randrange(4)
                task = env.host.start_write(env.host_address(self.port, 0, offset), data, awid=awid)
                self.host_tasks.append(("write", task))
            await RisingEdge(env.dut.clk)

    async def _host_reads(self):
        env = self.env
        base, size = self.read_fill
        while self.running:
            if self.host_enabled and len(self.active("read")) < 3:
                offset = base + env.rng.randrange(0, size - 64, 8)
                arid = 32 + 8 * self.port + env.rng.randrange(8)
                task = env.host.start_read(env.host_address(self.port, 0, offset), 64, arid=arid)
                self.host_tasks.append(("read", task))
            await RisingEdge(env.dut.clk)

    async def _device_writes(self):
        env = self.env
        link = env.links[self.port]
        base = SYSTEM_MEMORY + 0x200000 + 0x100000 * self.port
        while self.running:
            if len(link.rx_queue) < 3:
                address = base + self.memory_offset
                self.memory_offset = (self.memory_offset + 0x80) % 0x80000
                data = bytes(env.rng.getrandbits(8) for _ in range(128))
                item = link.send(make_mwr(address, data, env.device_id(self.port)))
                self.device_writes.append((item, address, data))
            await RisingEdge(env.dut.clk)

    async def _device_reads(self):
        env = self.env
        link = env.links[self.port]
        base = SYSTEM_MEMORY + 0x600000 + 0x100000 * self.port
        while self.running:
            address = base + 0x100 * (self.tag % 0x800)
            tlp = make_mrd(address, 128, env.device_id(self.port), self.tag % 256)
            self.tag += 1
            item = link.send(tlp)
            self.device_reads.append(item)
            for _ in range(60):
                if not self.running:
                    break
                await RisingEdge(env.dut.clk)


def check_device_reads(env, link, items, what, after=0):
    """Each MRd accepted after cycle after is completed in full with the memory data."""
    check = env.checker
    by_tag = {}
    for record in link.tx_log:
        if is_cpl(record.tlp) and record.sop_cycle > after:
            by_tag.setdefault(int(record.tlp.tag), []).append(record)
    checked = 0
    for item in items:
        if item.eop_cycle is None or item.eop_cycle <= after or item.dropped:
            continue
        tag = int(item.tlp.tag)
        records = [record for record in by_tag.get(tag, []) if record.sop_cycle > item.eop_cycle]
        payload = b""
        for record in records:
            payload += bytes(record.tlp.data)
            if int(record.tlp.byte_count) <= len(record.tlp.data):
                break
        expected = env.memory.memory.read(int(item.tlp.address), 4 * int(item.tlp.length))
        check.equal(payload[:len(expected)].hex(), expected.hex(),
                    f"{what}: completion data of device MRd tag {tag} at {int(item.tlp.address):#x}")
        checked += 1
    return checked


def check_device_writes(env, writes, what, after=0):
    bad = []
    counted = 0
    for item, address, data in writes:
        if item.sop_cycle is None or item.sop_cycle <= after or item.dropped:
            continue
        counted += 1
        if env.memory.memory.read(address, len(data)) != data:
            bad.append(hex(address))
    env.checker.equal(bad, [], f"{what}: device writes missing from memory")
    return counted


async def port_errors(env, port):
    return await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
