# =============================================================================
# link.py
# Data link layer model of one PCIe port
# =============================================================================

import heapq
import logging
from collections import deque

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import RisingEdge

from .common import Pacer, now
from .tlp import (
    FcType, MessageTlp, PcieId, Tlp, TlpType, data_credits, fc_class, header_bytes,
    sideband_dwords, sideband_to_header, to_beats, wire_bytes, is_cfg, is_cpl, is_mrd, is_mwr,
)

HDR_MOD = 1 << 8
DATA_MOD = 1 << 12

CREDIT_NAMES = ("ph", "pd", "nph", "npd", "cplh", "cpld")
CLASS_CREDITS = {FcType.P: ("ph", "pd"), FcType.NP: ("nph", "npd"), FcType.CPL: ("cplh", "cpld")}


def credit_ok(limit, consumed, needed, modulus):
    return ((limit - consumed - needed) % modulus) <= modulus // 2


class RxItem:
    """One TLP toward the block, with optional faults."""

    def __init__(self, tlp, header=None, payload=None, digest=False, gaps=None):
        self.tlp = tlp
        self.header = bytes(header) if header is not None else header_bytes(tlp)
        self.payload = bytes(payload) if payload is not None else bytes(tlp.data)
        if digest:
            self.payload += b"\xA5\x5A\xC3\x3C"
        self.gaps = gaps
        self.sop_cycle = None
        self.eop_cycle = None
        self.dropped = False
        self.done = None

    @property
    def wire(self):
        return wire_bytes(len(self.header), len(self.payload))


class TxRecord:
    def __init__(self, tlp, present_cycle, sop_cycle, eop_cycle, epoch):
        self.tlp = tlp
        self.present_cycle = present_cycle
        self.sop_cycle = sop_cycle
        self.eop_cycle = eop_cycle
        self.epoch = epoch

    def __repr__(self):
        return f"TxRecord({self.tlp!r} @{self.present_cycle})"


class LinkModel:
    def __init__(self, dut, port, rng, checker):
        self.port = port
        self.rng = rng
        self.checker = checker
        self.log = logging.getLogger(f"cocotb.link{port}")
        prefix = f"pcie{port}_"

        def sig(name):
            return getattr(dut, prefix + name)

        self.clk = dut.clk
        self.rst_n = dut.rst_n
        self.tx_valid = sig("tx_valid")
        self.tx_ready = sig("tx_ready")
        self.tx_sop = sig("tx_sop")
        self.tx_eop = sig("tx_eop")
        self.tx_hdr = sig("tx_hdr")
        self.tx_data = sig("tx_data")
        self.tx_keep = sig("tx_keep")
        self.rx_valid = sig("rx_valid")
        self.rx_ready = sig("rx_ready")
        self.rx_sop = sig("rx_sop")
        self.rx_eop = sig("rx_eop")
        self.rx_hdr = sig("rx_hdr")
        self.rx_data = sig("rx_data")
        self.rx_keep = sig("rx_keep")
        self.fc_inf = sig("fc_inf")
        self.fc_limit = {name: sig(f"fc_{name}_limit") for name in CREDIT_NAMES}
        self.fc_alloc = {name: sig(f"fc_{name}_alloc") for name in ("ph", "pd", "nph", "npd")}
        self.fc_adv = {name: sig(f"fc_{name}_adv") for name in CREDIT_NAMES}
        self.dl_up = sig("dl_up")
        self.link_disable = sig("link_disable")

        # Partner receive buffers (the limits we grant to the block)
        self.credit_init = {"ph": 32, "pd": 1024, "nph": 32, "npd": 64, "cplh": 0, "cpld": 0}
        self.credit_delay = (2, 12)
        self.credit_hold = False
        self.limit = dict(self.credit_init)
        self.tx_consumed = {name: 0 for name in CREDIT_NAMES}
        self.returns = []

        # Block receive credits (what we may send)
        self.rx_consumed = {name: 0 for name in CREDIT_NAMES}
        self.ignore_credits = False

        # Pacing and backpressure
        self.tx_pacer = Pacer(rng, 0.0)
        self.line_rate = True
        self.bytes_per_cycle = 12.5
        self.rx_gap = 0.0
        self.budget = 0.0

        # Link state
        self.train_delay = 12
        self.train_count = 0
        self.up = False
        self.forced_down = 0
        self.epoch = 0
        self.up_cycles = []
        self.down_cycles = []

        # Queues and logs
        self.rx_queue = deque()
        self.rx_current = None
        self.rx_beats = None
        self.rx_index = 0
        self.rx_presented = False
        self.rx_accepted_beats = 0
        self.rx_log = []
        self.tx_log = []
        self.tx_current = None
        self.tx_present = None
        self.tx_listeners = []
        self.rx_listeners = []
        self.lost = []

        # Function model and fault hooks
        self.endpoint = None
        self.hang = None
        self.responder = None
        self.crs_remaining = 0
        self.deliver_queue = Queue()

        self._drive_idle()
        self._drive_limits()
        self.dl_up.value = 0
        cocotb.start_soon(self._run())
        cocotb.start_soon(self._deliver())

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------
    def send(self, tlp, **faults):
        item = RxItem(tlp, **faults)
        self.rx_queue.append(item)
        return item

    async def send_tlp(self, tlp):
        # The library function leaves the byte count of data-less completions at
        # 0, while the PCIe rules give 4 for configuration and I/O completions,
        # which are the only ones it sends without data.
        if is_cpl(tlp) and not tlp.has_data() and tlp.byte_count == 0:
            tlp.byte_count = 4
        self.send(tlp)

    def idle(self):
        return not self.rx_queue and self.rx_current is None

    def set_credits(self, **values):
        self.credit_init.update(values)
        self.limit.update(values)
        self._drive_limits()

    # -------------------------------------------------------------------------
    # Signal helpers
    # -------------------------------------------------------------------------
    def _drive_idle(self):
        self.rx_valid.value = 0
        self.rx_sop.value = 0
        self.rx_eop.value = 0
        self.rx_hdr.value = 0
        self.rx_data.value = 0
        self.rx_keep.value = 0
        self.tx_ready.value = 0

    def _drive_limits(self):
        infinite = 0
        for index, name in enumerate(CREDIT_NAMES):
            if self.credit_init[name] == 0:
                infinite |= 1 << index
            modulus = HDR_MOD if name.endswith("h") else DATA_MOD
            self.fc_limit[name].value = self.limit[name] % modulus
        self.fc_inf.value = infinite

    def _link_reset(self):
        self.limit = dict(self.credit_init)
        self.tx_consumed = {name: 0 for name in CREDIT_NAMES}
        self.rx_consumed = {name: 0 for name in CREDIT_NAMES}
        self.returns = []
        self._drive_limits()

    # -------------------------------------------------------------------------
    # Per-cycle process
    # -------------------------------------------------------------------------
    async def _run(self):
        tx_ready = 0
        rx_valid = 0
        while True:
            await RisingEdge(self.clk)
            cycle = now()
            in_reset = not int(self.rst_n.value)

            # Transmit side of the block
            if self.debug_window and self.debug_window[0] <= cycle <= self.debug_window[1]:
                self.log.warning("link %d cycle %d: tx_valid %d tx_ready(driven) %d sop %d hdr %032x data %032x", self.port, cycle,
                                 int(self.tx_valid.value), tx_ready, int(self.tx_sop.value), int(self.tx_hdr.value), int(self.tx_data.value))
            # A link that is down takes no TX beat, and a TLP cut by it is lost
            if in_reset or not self.up:
                self.tx_current = None
                self.tx_present = None
            elif int(self.tx_valid.value):
                sop = int(self.tx_sop.value)
                if self.tx_current is None and self.tx_present is None:
                    self.tx_present = cycle
                    self.checker.expect(sop, f"port {self.port}: TX valid without sop outside a TLP")
                if tx_ready:
                    self._tx_beat(cycle, sop)
            elif self.tx_current is not None and not in_reset:
                self.checker.expect(False, f"port {self.port}: TX gap inside a TLP at cycle {cycle}")
                self.tx_current = None

            # Receive side of the block
            if rx_valid:
                if int(self.rx_ready.value):
                    self._rx_accepted(cycle)
                else:
                    self.ready_stalls += 1

            # Link state
            self._link_step(cycle, in_reset)

            # Credit returns to the block
            changed = False
            while self.returns and self.returns[0][0] <= cycle and not self.credit_hold:
                _, name, amount, epoch = heapq.heappop(self.returns)
                if epoch == self.epoch:
                    self.limit[name] += amount
                    changed = True
            if changed:
                self._drive_limits()

            # Next cycle
            tx_ready = 1 if (not in_reset and self.up and self.tx_pacer.go()) else 0
            self.tx_ready.value = tx_ready
            rx_valid = self._rx_next(cycle, in_reset)

    def _link_step(self, cycle, in_reset):
        # link_disable is not read in reset, because a netlist drives X there
        # until the first clock edge of reset.
        disable = 1 if in_reset else int(self.link_disable.value)
        if self.forced_down > 0:
            self.forced_down -= 1
            self.train_count = 0
            want = False
        elif disable:
            self.train_count = 0
            want = False
        else:
            self.train_count += 1
            want = self.up or self.train_count >= self.train_delay
        if want != self.up:
            self.up = want
            self.dl_up.value = int(want)
            if want:
                self.epoch += 1
                self._link_reset()
                self.up_cycles.append(cycle)
            else:
                self.down_cycles.append(cycle)
                self._drop_rx()

    def _drop_rx(self):
        if self.rx_current is not None:
            self.rx_current.dropped = True
            self.lost.append(self.rx_current)
        for item in self.rx_queue:
            item.dropped = True
        self.lost.extend(self.rx_queue)
        self.rx_queue.clear()
        self.rx_current = None
        self.rx_beats = None
        self.rx_presented = False
        self._drive_idle_rx()

    def _drive_idle_rx(self):
        if self.rx_driven:
            self.rx_valid.value = 0
            self.rx_sop.value = 0
            self.rx_eop.value = 0
            self.rx_driven = False

    # -------------------------------------------------------------------------
    # Transmit side of the block (TLPs toward the device)
    # -------------------------------------------------------------------------
    def _tx_beat(self, cycle, sop):
        eop = int(self.tx_eop.value)
        keep = int(self.tx_keep.value)
        if sop:
            if self.tx_current is not None:
                self.checker.expect(False, f"port {self.port}: TX sop inside a TLP at cycle {cycle}")
            hdr = int(self.tx_hdr.value)
            self.tx_current = {"hdr": hdr, "payload": bytearray(), "sop": cycle, "present": self.tx_present}
            self.tx_present = None
        elif self.tx_current is None:
            self.checker.expect(False, f"port {self.port}: TX beat without sop at cycle {cycle}")
            return
        if keep:
            dwords = bin(keep).count("1")
            self.checker.expect(keep == (1 << dwords) - 1, f"port {self.port}: TX keep {keep:#x} not from lane 0")
            data = int(self.tx_data.value)
            self.tx_current["payload"] += data.to_bytes(16, "little")[:4 * dwords]
        if eop:
            record = self.tx_current
            self.tx_current = None
            self._tx_complete(record, cycle)

    def _tx_complete(self, record, cycle):
        hdr = record["hdr"]
        dwords = sideband_dwords(hdr)
        header = sideband_to_header(hdr, dwords)
        try:
            tlp = Tlp.unpack(bytearray(header + bytes(record["payload"])))
        except Exception as error:  # noqa: BLE001
            self.checker.expect(False, f"port {self.port}: TX TLP header {hdr:#034x} not decodable: {error}")
            return
        if tlp.has_data():
            self.checker.expect(
                len(tlp.data) == 4 * tlp.length,
                f"port {self.port}: TX payload {len(tlp.data)} B against length {tlp.length} DW",
            )
        entry = TxRecord(tlp, record["present"], record["sop"], cycle, self.epoch)
        self.tx_log.append(entry)

        # Credits consumed against the partner limits
        names = CLASS_CREDITS[fc_class(tlp)]
        for name, amount in zip(names, (1, data_credits(tlp))):
            if self.credit_init[name] == 0:
                continue
            modulus = HDR_MOD if name.endswith("h") else DATA_MOD
            self.tx_consumed[name] += amount
            self.checker.expect(
                credit_ok(self.limit[name], self.tx_consumed[name], 0, modulus),
                f"port {self.port}: block exceeded partner {name} credits "
                f"(limit {self.limit[name]}, consumed {self.tx_consumed[name]})",
            )
        for listener in self.tx_listeners:
            listener(entry)
        if self.up:
            self.deliver_queue.put_nowait((tlp, self.epoch))
        else:
            self.lost.append(entry)

    def _return_credits(self, tlp):
        names = CLASS_CREDITS[fc_class(tlp)]
        due = now() + self.rng.randint(*self.credit_delay)
        for name, amount in zip(names, (1, data_credits(tlp))):
            if self.credit_init[name] != 0 and amount:
                heapq.heappush(self.returns, (due, name, amount, self.epoch))

    async def _deliver(self):
        while True:
            tlp, epoch = await self.deliver_queue.get()
            # A TLP whose link went down in the cycle it ended never reaches the function
            if epoch != self.epoch or not self.up:
                self.lost.append(tlp)
                continue
            self.delivering = True
            self._return_credits(tlp)
            if self.hang is not None and self.hang(tlp):
                self.delivering = False
                continue
            if self.responder is None or not await self.responder(tlp):
                await self._function(tlp)
            self.delivering = False

    async def _function(self, tlp):
        endpoint = self.endpoint
        if endpoint is None:
            return
        if tlp.fmt_type in (TlpType.CFG_READ_0, TlpType.CFG_WRITE_0):
            if self.crs_remaining > 0:
                self.crs_remaining -= 1
                cpl = Tlp.create_crs_completion_for_tlp(tlp, PcieId(tlp.completer_id.bus, 0, 0))
                cpl.byte_count = 4
                self.send(cpl)
                return
            if endpoint.match_tlp(tlp):
                await endpoint.upstream_recv(tlp)
                return
        elif is_cpl(tlp) or is_mrd(tlp) or is_mwr(tlp):
            if endpoint.match_tlp(tlp):
                await endpoint.upstream_recv(tlp)
                return
            if is_mwr(tlp) or is_cpl(tlp):
                return
        cpl = Tlp.create_ur_completion_for_tlp(tlp, PcieId(endpoint.bus_num, 0, 0))
        cpl.byte_count = tlp.get_be_byte_count() if is_mrd(tlp) else 4
        self.send(cpl)

    # -------------------------------------------------------------------------
    # Receive side of the block (TLPs toward the root complex)
    # -------------------------------------------------------------------------
    def _rx_accepted(self, cycle):
        item = self.rx_current
        beat = self.rx_beats[self.rx_index]
        self.rx_accepted_beats += 1
        self.budget -= self.beat_cost
        if beat[0]:
            item.sop_cycle = cycle
        self.rx_index += 1
        self.rx_presented = False
        if beat[1]:
            item.eop_cycle = cycle
            self.rx_log.append(item)
            self.rx_current = None
            self.rx_beats = None
            for listener in self.rx_listeners:
                listener(item)
            if item.done is not None:
                item.done.set()

    def _rx_credit_check(self, item):
        if self.ignore_credits:
            return True
        names = CLASS_CREDITS[fc_class(item.tlp)]
        needed = (1, (len(item.payload) // 4 + 3) // 4)
        for name, amount in zip(names, needed):
            if name not in self.fc_alloc or int(self.fc_adv[name].value) == 0:
                continue
            modulus = HDR_MOD if name.endswith("h") else DATA_MOD
            alloc = int(self.fc_alloc[name].value)
            if not credit_ok(alloc, self.rx_consumed[name] % modulus, amount, modulus):
                return False
        for name, amount in zip(names, needed):
            self.rx_consumed[name] += amount
        return True

    def _rx_next(self, cycle, in_reset):
        if in_reset or not self.up:
            if self.rx_current is not None:
                self._drop_rx()
            self._drive_idle_rx()
            self.budget = 0.0
            return 0
        if self.rx_presented:
            self._add_budget()
            return 1
        if self.rx_current is None:
            if not self.rx_queue:
                self._add_budget()
                self._drive_idle_rx()
                return 0
            item = self.rx_queue[0]
            if not self._rx_credit_check(item):
                self.credit_stalls += 1
                self._add_budget()
                self._drive_idle_rx()
                return 0
            self.rx_queue.popleft()
            self.rx_current = item
            self.rx_beats = to_beats(item.header, item.payload)
            self.rx_index = 0
            self.beat_cost = item.wire / len(self.rx_beats)
        self._add_budget()
        if self.rx_index > 0 and self.rx_gap > 0.0 and self.rng.random() < self.rx_gap:
            self._drive_idle_rx()
            return 0
        if self.line_rate and self.budget < self.beat_cost:
            self._drive_idle_rx()
            return 0
        sop, eop, hdr, data, keep = self.rx_beats[self.rx_index]
        self.rx_valid.value = 1
        self.rx_sop.value = sop
        self.rx_eop.value = eop
        self.rx_hdr.value = hdr
        self.rx_data.value = data
        self.rx_keep.value = keep
        self.rx_presented = True
        self.rx_driven = True
        return 1

    def _add_budget(self):
        if self.line_rate:
            self.budget = min(self.budget + self.bytes_per_cycle, self.beat_cost + self.bytes_per_cycle)

    beat_cost = 16.0
    delivering = False
    debug_window = None
    credit_stalls = 0
    ready_stalls = 0
    rx_driven = True
