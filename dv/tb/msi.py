# =============================================================================
# msi.py
# Interrupt message sink and interrupt level monitor
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from .common import Pacer, now


class MsiRecord:
    def __init__(self, present, cycle, port, requester_id, offset, data):
        self.present = present
        self.cycle = cycle
        self.port = port
        self.requester_id = requester_id
        self.offset = offset
        self.data = data

    def key(self):
        return (self.port, self.requester_id, self.offset, self.data)

    def __repr__(self):
        return (
            f"Msi(port={self.port}, rid={self.requester_id:#06x}, offset={self.offset:#x}, "
            f"data={self.data:#010x}, presented@{self.present})"
        )


class InterruptSink:
    def __init__(self, dut, rng, checker):
        self.dut = dut
        self.checker = checker
        self.pacer = Pacer(rng, 0.0)
        self.valid = dut.msi_valid
        self.ready = dut.msi_ready
        self.fields = (dut.msi_port, dut.msi_rid, dut.msi_offset, dut.msi_data)
        self.levels = (dut.pcie0_intx, dut.pcie1_intx, dut.irq_err)
        self.messages = []
        self.level_log = []
        self.present = None
        self.present_key = None
        self.listeners = []
        self.present_listeners = []
        self.ready.value = 0
        cocotb.start_soon(self._run())

    def intx(self, port):
        return self.level_state[port]

    async def _run(self):
        ready = 0
        self.level_state = [0, 0, 0]
        while True:
            await RisingEdge(self.dut.clk)
            cycle = now()
            if not int(self.dut.rst_n.value):
                self.present = None
                ready = 0
                self.ready.value = 0
                continue
            if int(self.valid.value):
                key = tuple(int(field.value) for field in self.fields)
                if self.present is None:
                    self.present = cycle
                    self.present_key = key
                    for listener in self.present_listeners:
                        listener(cycle, key)
                else:
                    self.checker.equal(key, self.present_key, "MSI fields changed while valid")
                if ready:
                    record = MsiRecord(self.present, cycle, *key)
                    self.messages.append(record)
                    self.present = None
                    for listener in self.listeners:
                        listener(record)
            elif self.present is not None:
                self.checker.expect(False, f"MSI valid dropped before ready at cycle {cycle}")
                self.present = None
            levels = [int(level.value) for level in self.levels]
            if levels != self.level_state:
                self.level_log.append((cycle, levels))
                self.level_state = levels
            ready = int(self.pacer.go())
            self.ready.value = ready
