# =============================================================================
# cmp_hosts.py
# Block and library root complex behind one host interface
# =============================================================================

import logging

from cocotb.triggers import Event, Timer
from cocotbext.axi import MemoryRegion
from cocotbext.pcie.core import Device, MemoryEndpoint, RootComplex, Switch
from cocotbext.pcie.core.caps import MsiCapability
from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.utils import PcieId

from model import config as cfg
from tb.env import ECAM_BASE, ECAM_HOST, Env
from tb.tlp import Tlp, TlpType

# =============================================================================
# Address plan shared by both root complexes
# =============================================================================
BAR_SIZE = 1 << 20
BUSES = ((1, 1), (2, 3))
BAR32 = (0xC000_0000, 0xC010_0000)
BAR64 = (0x8000_0000_0000_0000, 0x8000_0000_0010_0000)
HOST_WINDOWS = ((0x01_0000_0000, 0x01_1000_0000), (0x02_0000_0000, 0x02_1000_0000))
MSI_ADDRESS = 0x8000_0000
MSI_VECTORS = 16
HOST_BUFFER = 0x2000_0000
HOST_BUFFER_SIZE = 0x10000
VENDOR_ID = 0x1D0F
DEVICE_IDS = (0x5310, 0x5311)

# Request, completion and configuration kinds
CONFIG_KINDS = {TlpType.CFG_READ_0, TlpType.CFG_WRITE_0, TlpType.CFG_READ_1, TlpType.CFG_WRITE_1}
COMPLETION_KINDS = {TlpType.CPL, TlpType.CPL_DATA, TlpType.CPL_LOCKED, TlpType.CPL_LOCKED_DATA}
NON_POSTED_KINDS = CONFIG_KINDS | {TlpType.MEM_READ, TlpType.MEM_READ_64, TlpType.IO_READ, TlpType.IO_WRITE}


def make_endpoint(port, device_id=None):
    """The endpoint model used behind port N on both root complexes, not yet enumerated."""
    endpoint = MemoryEndpoint()
    endpoint.vendor_id = VENDOR_ID
    endpoint.device_id = DEVICE_IDS[port] if device_id is None else device_id
    endpoint.add_mem_region(BAR_SIZE)
    endpoint.add_prefetchable_mem_region(BAR_SIZE)
    endpoint.msi_cap = MsiCapability()
    endpoint.msi_cap.msi_multiple_message_capable = 2
    endpoint.register_capability(endpoint.msi_cap)
    endpoint.log.setLevel(logging.WARNING)
    return endpoint


# =============================================================================
# Endpoint-visible record
# =============================================================================
def tlp_record(tlp):
    """Every field of a TLP that the endpoint can see, as a plain dictionary."""
    kind = tlp.fmt_type
    record = {
        "kind": kind.name, "tc": int(tlp.tc), "attr": int(tlp.attr), "td": bool(tlp.td), "ep": bool(tlp.ep),
        "tag": int(tlp.tag), "requester_id": int(tlp.requester_id),
    }
    if kind in COMPLETION_KINDS:
        record.update(completer_id=int(tlp.completer_id), status=int(tlp.status), byte_count=int(tlp.byte_count),
                      lower_address=int(tlp.lower_address), length=int(tlp.length) if tlp.has_data() else 0)
        enables = [True] * (4 * int(tlp.length)) if tlp.has_data() else []
    else:
        record.update(address=int(tlp.address), length=int(tlp.length), first_be=int(tlp.first_be),
                      last_be=int(tlp.last_be))
        if kind in CONFIG_KINDS:
            record.update(register=(int(tlp.address) >> 2) & 0x3FF, completer_id=int(tlp.completer_id))
        enables = []
        for index in range(int(tlp.length)):
            if index == 0:
                be = int(tlp.first_be)
            elif index == int(tlp.length) - 1:
                be = int(tlp.last_be)
            else:
                be = 0xF
            enables += [bool((be >> bit) & 1) for bit in range(4)]
    data = bytes(tlp.data) if tlp.has_data() else b""
    record["data"] = data
    record["enables"] = enables[:len(data)]
    return record


class EndpointRecorder:
    """Wraps an endpoint function to log what it receives and what it sends."""

    def __init__(self, endpoint):
        self.endpoint = endpoint
        self.received = []
        self.sent = []
        receive = endpoint.upstream_recv

        async def upstream_recv(tlp):
            self.received.append(tlp_record(tlp))
            await receive(tlp)

        endpoint.upstream_recv = upstream_recv

    def attach_transmit(self, handler):
        async def transmit(tlp):
            self.sent.append(tlp_record(tlp))
            await handler(tlp)

        self.endpoint.upstream_tx_handler = transmit


# =============================================================================
# Back end (a): the block
# =============================================================================
def transfer_size(address, length, widest=3):
    """Widest AXI size whose beats cover exactly [address, address + length)."""
    for size in range(widest, -1, -1):
        step = 1 << size
        if address % step == 0 and length % step == 0:
            return size
    return 0


class BlockHost:
    name = "block"

    def __init__(self, dut):
        self.env = Env(dut)
        self.endpoints = [make_endpoint(port) for port in range(2)]
        self.recorders = []
        for port, endpoint in enumerate(self.endpoints):
            link = self.env.links[port]
            recorder = EndpointRecorder(endpoint)
            recorder.attach_transmit(link.send_tlp)
            link.endpoint = endpoint
            self.recorders.append(recorder)
        self.msi_seen = [0, 0]

    async def start(self):
        env = self.env
        await env.reset()
        await env.write_reg(cfg.ECAM, (1 << 31) | ECAM_BASE)
        await env.write_reg(cfg.DB_BASE_LO, MSI_ADDRESS | 1)
        await env.write_reg(cfg.DB_BASE_HI, 0)
        await env.write_reg(cfg.DB_LIMIT_LO, MSI_ADDRESS)
        await env.write_reg(cfg.DB_LIMIT_HI, 0)
        for port in range(2):
            base = cfg.port_base(port)
            sec, sub = BUSES[port]
            await env.write_reg(base + cfg.BUS, sec | (sub << 8))
            # MPS 128, MRRS 128, RCB 64, as the library root complex is set up below
            await env.write_reg(base + cfg.CTRL, 0x000)
            for window, target in enumerate((BAR32[port], BAR64[port])):
                await env.set_window(port, window, HOST_WINDOWS[port][window], BAR_SIZE, target)
        await env.wait_normal()

    def _host_address(self, port, pcie_address):
        for window, base in enumerate((BAR32[port], BAR64[port])):
            if base <= pcie_address < base + BAR_SIZE:
                return HOST_WINDOWS[port][window] + pcie_address - base
        raise ValueError(f"{pcie_address:#x} is outside the BARs of port {port}")

    @staticmethod
    def _ecam(bus, device, function, offset):
        return ECAM_HOST | (bus << 20) | (device << 15) | (function << 12) | offset

    async def config_read(self, port, bus, offset, length, device=0, function=0):
        size = transfer_size(offset, length, 2)
        result = await self.env.host.read(self._ecam(bus, device, function, offset), length, arid=port, size=size)
        return bytes(result.data)

    async def config_write(self, port, bus, offset, data, device=0, function=0):
        size = transfer_size(offset, len(data), 2)
        await self.env.host.write(self._ecam(bus, device, function, offset), bytes(data), awid=port, size=size)

    async def mem_write(self, port, address, data):
        await self.env.host.write(self._host_address(port, address), bytes(data), awid=8 + port, size=3)

    async def mem_read(self, port, address, length):
        size = transfer_size(address, length)
        result = await self.env.host.read(self._host_address(port, address), length, arid=8 + port, size=size)
        return bytes(result.data)

    def host_memory_write(self, address, data):
        self.env.memory.memory.write(address, bytes(data))
        self.env.scoreboard.memory_mirror.write(address, bytes(data))

    def host_memory_read(self, address, length):
        return self.env.memory.memory.read(address, length)

    async def next_msi(self, port):
        while True:
            mine = [message for message in self.env.irq.messages if message.port == port]
            if len(mine) > self.msi_seen[port]:
                message = mine[self.msi_seen[port]]
                self.msi_seen[port] += 1
                return MSI_ADDRESS + message.offset, message.data
            await self.env.cycles(4)

    async def settle(self):
        await self.env.quiesce()

    async def finish(self):
        await self.env.finish()


# =============================================================================
# Back end (b): the cocotbext-pcie root complex
# =============================================================================
class LibraryHost:
    name = "library"

    def __init__(self):
        self.rc = RootComplex()
        self.rc.log.setLevel(logging.WARNING)
        self.endpoints = [make_endpoint(port) for port in range(2)]
        self.recorders = []
        self.root_ports = []
        self.devices = []
        for port, endpoint in enumerate(self.endpoints):
            root_port = self.rc.make_port()
            root_port.log.setLevel(logging.WARNING)
            device = Device(endpoint)
            device.log.setLevel(logging.WARNING)
            recorder = EndpointRecorder(endpoint)
            recorder.attach_transmit(endpoint.upstream_tx_handler)
            root_port.connect(device)
            self.root_ports.append(root_port)
            self.devices.append(device)
            self.recorders.append(recorder)
        self.memory = MemoryRegion(HOST_BUFFER_SIZE)
        self.msi_log = [[], []]
        self.msi_event = Event()
        self.msi_seen = [0, 0]

    async def start(self):
        rc = self.rc
        rc.max_payload_size = 0
        rc.max_read_request_size = 0
        rc.read_completion_boundary = False
        rc.mem_pool.register_region(self.memory, HOST_BUFFER)
        rc.msi_alloc_vectors(MSI_VECTORS)
        original = rc.msi_region.write

        async def msi_write(address, data, **kwargs):
            number = int.from_bytes(bytes(data), "little")
            port = 0 if number < MSI_VECTORS // 2 else 1
            self.msi_log[port].append((rc.msi_region.get_absolute_address(address), number))
            self.msi_event.set()
            await original(address, data, **kwargs)

        rc.msi_region.write = msi_write

        # Root ports: bus numbers and forwarding windows as the block's BUS and window registers
        bridge = rc.upstream_bridge
        bridge.mem_base, bridge.mem_limit = BAR32[0], BAR32[1] + BAR_SIZE - 1
        bridge.prefetchable_mem_base, bridge.prefetchable_mem_limit = BAR64[0], BAR64[1] + BAR_SIZE - 1
        for port, root_port in enumerate(self.root_ports):
            sec, sub = BUSES[port]
            identity = root_port.pcie_id
            await rc.config_write_dword(identity, 0x18, sec << 8 | sub << 16)
            root_port.mem_base, root_port.mem_limit = BAR32[port], BAR32[port] + BAR_SIZE - 1
            root_port.prefetchable_mem_base = BAR64[port]
            root_port.prefetchable_mem_limit = BAR64[port] + BAR_SIZE - 1
            await rc.config_write_word(identity, 0x04, 0x0006)

    async def config_read(self, port, bus, offset, length, device=0, function=0):
        return bytes(await self.rc.config_read(PcieId(bus, device, function), offset, length))

    async def config_write(self, port, bus, offset, data, device=0, function=0):
        await self.rc.config_write(PcieId(bus, device, function), offset, bytes(data))

    async def mem_write(self, port, address, data):
        await self.rc.mem_write(address, bytes(data))

    async def mem_read(self, port, address, length):
        return bytes(await self.rc.mem_read(address, length))

    def host_memory_write(self, address, data):
        offset = address - HOST_BUFFER
        self.memory[offset:offset + len(data)] = bytes(data)

    def host_memory_read(self, address, length):
        offset = address - HOST_BUFFER
        return bytes(self.memory[offset:offset + length])

    async def next_msi(self, port):
        while len(self.msi_log[port]) <= self.msi_seen[port]:
            self.msi_event.clear()
            await self.msi_event.wait()
        record = self.msi_log[port][self.msi_seen[port]]
        self.msi_seen[port] += 1
        return record

    async def settle(self):
        await Timer(2, "us")

    async def finish(self):
        pass


# =============================================================================
# Switch tree behind one port
# =============================================================================
TREE_PORT = 0
TREE_BUSES = (1, 5)
SWITCH_BUSES = (1, 2, 4)
TREE_DEVICE_IDS = (0x5320, 0x5321)


class SwitchTree:
    """A cocotbext-pcie switch with one endpoint below each of its two downstream ports.

    The port's bus range is left one bus wider than the switch's, so that a
    bus inside the range has no device on it.
    """

    def __init__(self):
        self.switch = Switch()
        self.upstream = self.switch.upstream_bridge
        self.downstream = []
        self.endpoints = []
        self.devices = []
        for device_id in TREE_DEVICE_IDS:
            bridge = self.switch.make_port()
            endpoint = make_endpoint(TREE_PORT, device_id)
            device = Device(endpoint)
            bridge.connect(device)
            self.downstream.append(bridge)
            self.endpoints.append(endpoint)
            self.devices.append(device)
        for model in [self.switch, self.upstream, *self.downstream, *self.devices]:
            model.log.setLevel(logging.WARNING)
        for port in [self.upstream.upstream_port] + [bridge.downstream_port for bridge in self.downstream]:
            port.log.setLevel(logging.WARNING)

        # What crosses the link, then what reaches each endpoint
        self.link_recorder = EndpointRecorder(self.upstream)
        self.recorders = [EndpointRecorder(endpoint) for endpoint in self.endpoints]
        for recorder in self.recorders:
            recorder.attach_transmit(recorder.endpoint.upstream_tx_handler)

    def all_recorders(self):
        return [("link", self.link_recorder)] + [(f"endpoint {index}", recorder)
                                                for index, recorder in enumerate(self.recorders)]


class BlockTreeHost(BlockHost):
    """The block with the switch tree on its link model."""

    def __init__(self, dut):
        self.env = Env(dut)
        self.tree = SwitchTree()
        link = self.env.links[TREE_PORT]
        upstream = self.tree.upstream

        # The switch's own upstream SimPort carries no TLP here, but its flow
        # control start-up needs a partner, and an unconnected port raises.
        self.idle_partner = SimPort()
        self.idle_partner.log.setLevel(logging.WARNING)
        upstream.upstream_port.connect(self.idle_partner)

        # The SimPort copies every TLP it delivers, and so does this hook,
        # because the bridge rewrites Type 1 to Type 0 in place.
        async def respond(tlp):
            await upstream.upstream_recv(Tlp(tlp))
            return True

        link.responder = respond
        self.tree.link_recorder.attach_transmit(link.send_tlp)
        self.recorders = [recorder for _, recorder in self.tree.all_recorders()]

    async def start(self):
        env = self.env
        await env.reset()
        await env.write_reg(cfg.ECAM, (1 << 31) | ECAM_BASE)
        sec, sub = TREE_BUSES
        await env.write_reg(cfg.port_base(TREE_PORT) + cfg.BUS, sec | (sub << 8))
        await env.write_reg(cfg.port_base(TREE_PORT) + cfg.CTRL, 0x000)
        await env.wait_normal()


class LibraryTreeHost(LibraryHost):
    """cocotbext-pcie's root complex with the switch tree on one root port."""

    def __init__(self):
        self.rc = RootComplex()
        self.rc.log.setLevel(logging.WARNING)
        self.tree = SwitchTree()
        self.root_port = self.rc.make_port()
        self.root_port.log.setLevel(logging.WARNING)
        self.root_port.connect(self.tree.switch)
        upstream = self.tree.upstream
        self.tree.link_recorder.attach_transmit(upstream.upstream_tx_handler)
        # The SimPort took the bridge's receive handler before it was wrapped
        upstream.upstream_port.rx_handler = upstream.upstream_recv
        self.recorders = [recorder for _, recorder in self.tree.all_recorders()]

    async def start(self):
        sec, sub = TREE_BUSES
        identity = self.root_port.pcie_id
        await self.rc.config_write_dword(identity, 0x18, sec << 8 | sub << 16)
        await self.rc.config_write_word(identity, 0x04, 0x0006)
