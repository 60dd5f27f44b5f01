# =============================================================================
# fence_support.py
# INTx messages, level watch and fence event lookups
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from tb.common import now
from tb.tlp import MSG_ASSERT_INTA, MSG_DEASSERT_INTA, ROUTE_LOCAL, MessageTlp, make_mwr

INTA, INTB, INTC, INTD = 0, 1, 2, 3
PIN_NAMES = ("INTA", "INTB", "INTC", "INTD")

# A level change or an MSI later than this after the fence is met counts as held
APPLY_BOUND = 200


def pin_mask(pins):
    mask = 0
    for pin in pins:
        mask |= 1 << pin
    return mask


def intx_message(env, port, pin, asserted):
    code = (MSG_ASSERT_INTA if asserted else MSG_DEASSERT_INTA) + pin
    return MessageTlp(code, ROUTE_LOCAL, env.device_id(port))


def send_intx(env, port, pins, asserted):
    return [env.links[port].send(intx_message(env, port, pin, asserted)) for pin in pins]


def send_writes(env, port, base, count, size=64):
    """Well-formed 32-byte aligned MemWrs; returns (address, data) pairs in send order."""
    sent = []
    for index in range(count):
        address = base + 0x100 * index
        data = bytes(env.rng.getrandbits(8) for _ in range(size))
        env.links[port].send(make_mwr(address, data, env.device_id(port)))
        sent.append((address, data))
    return sent


# =============================================================================
# INTx level watch
# =============================================================================
class IntxWatch:
    """Edges of pcieN_intx, sampled at every rising edge out of reset."""

    def __init__(self, env):
        self.dut = env.dut
        self.signals = (env.dut.pcie0_intx, env.dut.pcie1_intx)
        self.edges = [[], []]
        self.current = [None, None]
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if not int(self.dut.rst_n.value):
                continue
            cycle = now()
            for port in range(2):
                level = int(self.signals[port].value)
                if level != self.current[port]:
                    self.edges[port].append((cycle, level))
                    self.current[port] = level

    def level(self, port):
        return self.current[port]

    def changes(self, port, after):
        return [(cycle, level) for cycle, level in self.edges[port] if cycle > after]

    def first_change(self, port, after):
        found = self.changes(port, after)
        return found[0][0] if found else None

    def reached(self, port, level, after):
        for cycle, value in self.changes(port, after):
            if value == level:
                return cycle
        return None


# =============================================================================
# Memory port lookups
# =============================================================================
def memory_write(env, port, address):
    """The memory port write of a device MemWr, found by AWID and address."""
    for record in env.memory.writes:
        if record.awid == port and record.address == address & ~31:
            return record
    return None


def b_cycles(env, port, addresses):
    """BRESP handshake cycle of each write, None while it has not happened."""
    cycles = []
    for address in addresses:
        record = memory_write(env, port, address)
        cycles.append(None if record is None else record.b_cycle)
    return cycles


def all_answered(env, port, addresses):
    return all(cycle is not None for cycle in b_cycles(env, port, addresses))


def memory_reads(env, port, address):
    """Memory port reads of one port (ARID slot range) that cover an address."""
    found = []
    for record in env.memory.read_log:
        if record.arid // 16 != port:
            continue
        end = record.address + 32 * (record.length + 1)
        if record.address <= address < end:
            found.append(record)
    return found
