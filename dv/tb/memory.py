# =============================================================================
# memory.py
# System memory slave on the 256-bit memory port
# =============================================================================

import logging
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from .common import Pacer, now

BUS_BYTES = 32
PAGE = 4096
OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3


def background(address):
    return ((address * 0x9E3779B1) >> 13) & 0xFF


class Memory:
    """Sparse byte store with a deterministic background pattern."""

    def __init__(self):
        self.pages = {}

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            base = number * PAGE
            page = bytearray(background(base + index) for index in range(PAGE))
            self.pages[number] = page
        return page

    def read(self, address, length):
        out = bytearray()
        while length > 0:
            page = self._page(address // PAGE)
            offset = address % PAGE
            take = min(length, PAGE - offset)
            out += page[offset:offset + take]
            address += take
            length -= take
        return bytes(out)

    def write(self, address, data, mask=None):
        for index, byte in enumerate(data):
            if mask is None or mask[index]:
                self._page((address + index) // PAGE)[(address + index) % PAGE] = byte


class WriteRecord:
    def __init__(self, aw_cycle, awid, address, length, size):
        self.aw_cycle = aw_cycle
        self.awid = awid
        self.address = address
        self.length = length
        self.size = size
        self.beats = []
        self.wlast_cycle = None
        self.resp = OKAY
        self.due = None
        self.b_cycle = None

    def byte_writes(self):
        """(address, byte) pairs with a strobe."""
        out = []
        for index, (data, strobe) in enumerate(self.beats):
            line = (beat_address(self.address, self.size, index)) & ~(BUS_BYTES - 1)
            raw = data.to_bytes(BUS_BYTES, "little")
            for lane in range(BUS_BYTES):
                if (strobe >> lane) & 1:
                    out.append((line + lane, raw[lane]))
        return out

    def __repr__(self):
        return f"Write(id={self.awid}, addr={self.address:#x}, len={self.length}, aw@{self.aw_cycle}, b@{self.b_cycle})"


class ReadRecord:
    def __init__(self, cycle, arid, address, length, size):
        self.ar_cycle = cycle
        self.arid = arid
        self.address = address
        self.length = length
        self.size = size
        self.beats = []
        self.resp = OKAY
        self.due = None
        self.index = 0
        self.last_cycle = None

    def __repr__(self):
        return f"Read(id={self.arid}, addr={self.address:#x}, len={self.length}, ar@{self.ar_cycle})"


def beat_address(address, size, index):
    step = 1 << size
    if index == 0:
        return address
    return (address & ~(step - 1)) + index * step


class MemorySlave:
    def __init__(self, dut, rng, checker, prefix="m_axi"):
        self.rng = rng
        self.checker = checker
        self.log = logging.getLogger("cocotb.memory")
        self.clk = dut.clk
        self.rst_n = dut.rst_n

        def sig(name):
            return getattr(dut, f"{prefix}_{name}")

        self.aw = {name: sig(name) for name in ("awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst")}
        self.w = {name: sig(name) for name in ("wvalid", "wready", "wdata", "wstrb", "wlast")}
        self.b = {name: sig(name) for name in ("bvalid", "bready", "bid", "bresp")}
        self.ar = {name: sig(name) for name in ("arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst")}
        self.r = {name: sig(name) for name in ("rvalid", "rready", "rid", "rdata", "rresp", "rlast")}

        self.memory = Memory()
        self.aw_pacer = Pacer(rng, 0.0)
        self.w_pacer = Pacer(rng, 0.0)
        self.ar_pacer = Pacer(rng, 0.0)
        self.r_pacer = Pacer(rng, 0.0)
        self.b_delay = (1, 1)
        self.r_latency = (2, 2)
        self.reorder = False
        self.bresp_hook = None
        self.rresp_hook = None

        self.pending_aw = deque()
        self.pending_w = deque()
        self.w_current = []
        self.b_queues = {}
        self.b_current = None
        self.reads = []
        self.r_current = None
        self.writes = []
        self.read_log = []
        self.b_listeners = []
        self.write_listeners = []
        self.w_beats = 0
        self.w_cycles = []
        self.ar_present = None
        self.read_listeners = []

        self.aw["awready"].value = 0
        self.w["wready"].value = 0
        self.ar["arready"].value = 0
        self.b["bvalid"].value = 0
        self.r["rvalid"].value = 0
        cocotb.start_soon(self._run())

    def idle(self):
        return (
            not self.pending_aw and not self.pending_w and not self.w_current and self.b_current is None
            and not any(self.b_queues.values()) and not self.reads and self.r_current is None
        )

    def _reset(self):
        self.ar_present = None
        self.pending_aw.clear()
        self.pending_w.clear()
        self.w_current = []
        self.b_queues = {}
        self.b_current = None
        self.reads = []
        self.r_current = None

    def _w_beat(self, cycle):
        """W data and strobe, with only the strobed bytes resolved."""
        strobe = int(self.w["wstrb"].value)
        data = self.w["wdata"].value
        if data.is_resolvable:
            return data.to_unsigned(), strobe

        # A clear lane can be X in a netlist run, which AXI allows, and reads
        # as zero. An X in a strobed lane fails the check.
        value = 0
        for lane in range(BUS_BYTES):
            if (strobe >> lane) & 1:
                byte = data[8 * lane + 7:8 * lane]
                if self.checker.expect(byte.is_resolvable, f"memory W byte {lane} strobed but {byte} at cycle {cycle}"):
                    value |= byte.to_unsigned() << (8 * lane)
        return value, strobe

    async def _run(self):
        aw_ready = w_ready = ar_ready = 0
        b_valid = r_valid = 0
        while True:
            await RisingEdge(self.clk)
            cycle = now()
            if not int(self.rst_n.value):
                self._reset()
                aw_ready = w_ready = ar_ready = b_valid = r_valid = 0
                self.aw["awready"].value = 0
                self.w["wready"].value = 0
                self.ar["arready"].value = 0
                self.b["bvalid"].value = 0
                self.r["rvalid"].value = 0
                continue

            # Handshakes of the cycle that just ended
            if aw_ready and int(self.aw["awvalid"].value):
                record = WriteRecord(
                    cycle, int(self.aw["awid"].value), int(self.aw["awaddr"].value),
                    int(self.aw["awlen"].value), int(self.aw["awsize"].value),
                )
                self.checker.equal(int(self.aw["awburst"].value), 1, f"memory AW burst type {record}")
                self._check_4k(record.address, record.length, record.size, "AW")
                self.pending_aw.append(record)
            if w_ready and int(self.w["wvalid"].value):
                self.w_beats += 1
                self.w_cycles.append(cycle)
                self.w_current.append(self._w_beat(cycle))
                if int(self.w["wlast"].value):
                    self.pending_w.append((self.w_current, cycle))
                    self.w_current = []
            if b_valid and int(self.b["bready"].value):
                record = self.b_current
                record.b_cycle = cycle
                self.b_current = None
                b_valid = 0
                for listener in self.b_listeners:
                    listener(record)
            if int(self.ar["arvalid"].value):
                if self.ar_present is None:
                    self.ar_present = cycle
                if ar_ready:
                    self._accept_read(cycle, self.ar_present)
                    self.ar_present = None
            if r_valid and int(self.r["rready"].value):
                record = self.r_current
                record.index += 1
                r_valid = 0
                if record.index > record.length:
                    record.last_cycle = cycle
                    self.r_current = None

            # Pair each AW with its W burst
            while self.pending_aw and self.pending_w:
                record = self.pending_aw.popleft()
                beats, wlast_cycle = self.pending_w.popleft()
                record.beats = beats
                record.wlast_cycle = wlast_cycle
                self.checker.equal(len(beats), record.length + 1, f"memory W beats with WLAST for {record}")
                for address, byte in record.byte_writes():
                    self.memory.write(address, bytes([byte]))
                record.resp = self.bresp_hook(record) if self.bresp_hook else OKAY
                queue = self.b_queues.setdefault(record.awid, deque())
                due = max(wlast_cycle, record.aw_cycle) + self.rng.randint(*self.b_delay)
                if queue:
                    due = max(due, queue[-1].due)
                record.due = due
                queue.append(record)
                self.writes.append(record)
                for listener in self.write_listeners:
                    listener(record)

            # Write response
            if not b_valid:
                ready = [queue[0] for queue in self.b_queues.values() if queue and queue[0].due <= cycle]
                if ready:
                    record = min(ready, key=lambda entry: (entry.due, entry.awid))
                    self.b_queues[record.awid].popleft()
                    self.b_current = record
                    self.b["bid"].value = record.awid
                    self.b["bresp"].value = record.resp
                    b_valid = 1
                self.b["bvalid"].value = b_valid

            # Read data
            if not r_valid:
                if self.r_current is None:
                    self.r_current = self._pick_read(cycle)
                if self.r_current is not None and self.r_pacer.go():
                    record = self.r_current
                    self.r["rid"].value = record.arid
                    self.r["rdata"].value = record.beats[record.index]
                    self.r["rresp"].value = record.resp
                    self.r["rlast"].value = int(record.index == record.length)
                    r_valid = 1
                self.r["rvalid"].value = r_valid

            aw_ready = int(self.aw_pacer.go())
            w_ready = int(self.w_pacer.go())
            ar_ready = int(self.ar_pacer.go())
            self.aw["awready"].value = aw_ready
            self.w["wready"].value = w_ready
            self.ar["arready"].value = ar_ready

    def _check_4k(self, address, length, size, channel):
        last = beat_address(address, size, length) | ((1 << size) - 1)
        self.checker.expect(
            address // PAGE == last // PAGE, f"memory {channel} burst at {address:#x} len {length} crosses 4 KB"
        )

    def _accept_read(self, cycle, present):
        record = ReadRecord(
            cycle, int(self.ar["arid"].value), int(self.ar["araddr"].value),
            int(self.ar["arlen"].value), int(self.ar["arsize"].value),
        )
        record.present = present
        self.checker.equal(int(self.ar["arburst"].value), 1, f"memory AR burst type {record}")
        self._check_4k(record.address, record.length, record.size, "AR")
        for index in range(record.length + 1):
            line = beat_address(record.address, record.size, index) & ~(BUS_BYTES - 1)
            record.beats.append(int.from_bytes(self.memory.read(line, BUS_BYTES), "little"))
        record.resp = self.rresp_hook(record) if self.rresp_hook else OKAY
        record.due = cycle + self.rng.randint(*self.r_latency)
        self.reads.append(record)
        self.read_log.append(record)
        for listener in self.read_listeners:
            listener(record)

    def _pick_read(self, cycle):
        candidates = []
        seen = set()
        for record in self.reads:
            if record.arid in seen:
                continue
            seen.add(record.arid)
            if record.due <= cycle:
                candidates.append(record)
            if not self.reorder:
                break
        if not candidates:
            return None
        record = self.rng.choice(candidates) if self.reorder else candidates[0]
        self.reads.remove(record)
        return record
