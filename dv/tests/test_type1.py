# =============================================================================
# test_type1.py
# Type 1 enumeration through a switch behind one port
# =============================================================================

import cocotb
from cocotb.triggers import with_timeout

from .cmp_hosts import BAR32, BAR64, SWITCH_BUSES, TREE_BUSES, BlockTreeHost, transfer_size
from .cmp_scripts import enumerate_tree

SEEDS = {"type1_through_switch": [1, 2]}

OKAY = 0
SC, UR = 0, 1
SCRIPT_TIMEOUT_US = 400
COMMAND_MEMORY_MASTER = 0x0006


def identity(bus, device, function=0):
    return bus << 8 | device << 3 | function


class CheckedTreeHost(BlockTreeHost):
    """Checks every ECAM access of the script against the expected routing and the switch models.

    The routing follows from the port's BUS register alone, and the data a
    present function returns is what its model holds at that moment.
    """

    def __init__(self, dut):
        super().__init__(dut)
        self.check = self.env.checker
        self.successful = {"CFG_READ_1": 0, "CFG_WRITE_1": 0}
        self.absent_answers = 0

    # -------------------------------------------------------------------------
    # Expected routing and target
    # -------------------------------------------------------------------------
    @staticmethod
    def route(bus, device):
        secondary, subordinate = TREE_BUSES
        if bus == secondary:
            return 0 if device == 0 else None
        if secondary < bus <= subordinate:
            return 1
        return None

    def target(self, bus, device):
        """The model function at bus and device once the script has given out the bus numbers."""
        tree = self.tree
        if (bus, device) == (TREE_BUSES[0], 0):
            return tree.upstream
        for index, bridge in enumerate(tree.downstream):
            if (bus, device) == (SWITCH_BUSES[1], bridge.device_num):
                return bridge
            if (bus, device) == (SWITCH_BUSES[1] + 1 + index, 0):
                return tree.endpoints[index]
        return None

    # -------------------------------------------------------------------------
    # Checked accesses
    # -------------------------------------------------------------------------
    async def config_read(self, port, bus, offset, length, device=0, function=0):
        size = transfer_size(offset, length, 2)
        recorder = self.tree.link_recorder
        received, sent = len(recorder.received), len(recorder.sent)
        result = await self.env.host.read(self._ecam(bus, device, function, offset), length, arid=port, size=size)
        data = bytes(result.data)
        where = f"CfgRd {bus:02x}:{device:02x}.{function} offset {offset:#05x}/{length}"
        self.check.equal(int(result.resp), OKAY, f"{where} RRESP")
        enables = ((1 << length) - 1) << (offset & 3)
        status = self._request_seen(where, "CFG_READ", bus, device, function, offset, enables, received, sent)
        model = self.target(bus, device) if function == 0 else None
        if status is None or status == UR:
            self.check.equal(data.hex(), "ff" * length, f"{where} data")
            self.absent_answers += 1
        elif model is not None:
            value = await model.read_config_register(offset >> 2)
            expected = value.to_bytes(4, "little")[offset & 3:(offset & 3) + length]
            self.check.equal(data.hex(), expected.hex(), f"{where} data against the device model")
        return data

    async def config_write(self, port, bus, offset, data, device=0, function=0):
        size = transfer_size(offset, len(data), 2)
        recorder = self.tree.link_recorder
        received, sent = len(recorder.received), len(recorder.sent)
        response = await self.env.host.write(self._ecam(bus, device, function, offset), bytes(data), awid=port,
                                             size=size)
        where = f"CfgWr {bus:02x}:{device:02x}.{function} offset {offset:#05x}/{len(data)}"
        self.check.equal(int(response.resp), OKAY, f"{where} BRESP")
        enables = ((1 << len(data)) - 1) << (offset & 3)
        status = self._request_seen(where, "CFG_WRITE", bus, device, function, offset, enables, received, sent)
        if status is None or status == UR:
            self.absent_answers += 1

    def _request_seen(self, where, kind, bus, device, function, offset, enables, received, sent):
        """The TLP the switch received for one request and the status it answered with, or None if unrouted."""
        recorder = self.tree.link_recorder
        new = recorder.received[received:]
        route = self.route(bus, device)
        if route is None:
            self.check.equal(len(new), 0, f"{where}: TLPs sent for a request that is not routed")
            return None
        if not self.check.equal(len(new), 1, f"{where}: TLPs received by the switch"):
            return None
        request = new[0]
        self.check.equal(request["kind"], f"{kind}_{route}", f"{where} type")
        self.check.equal(request["completer_id"], identity(bus, device, function), f"{where} bus, device, function")
        self.check.equal(request["register"], offset >> 2, f"{where} register")
        self.check.equal(request["first_be"], enables, f"{where} first BE")
        answers = [record for record in recorder.sent[sent:] if record["tag"] == request["tag"]]
        if not self.check.equal(len(answers), 1, f"{where}: completions from the switch"):
            return None
        status = answers[0]["status"]
        present = self.target(bus, device) is not None and function == 0
        self.check.equal(status, SC if present else UR, f"{where} completion status")
        if status == SC and route == 1:
            self.successful[request["kind"]] += 1
        return status


@cocotb.test()
async def type1_through_switch(dut):
    """Enumeration of a switch and two endpoints through the ECAM window, Type 0 and Type 1."""
    host = CheckedTreeHost(dut)
    env = host.env
    check = env.checker
    tree = host.tree
    env.host.backpressure(ar=0.2, r=0.2, aw=0.2, w=0.2, b=0.2)
    await host.start()

    results = await with_timeout(cocotb.start_soon(enumerate_tree(host)), SCRIPT_TIMEOUT_US, "us")

    # Not routed: bus 0, a non-zero device on the secondary bus
    for bus, device in ((0, 0), (0, 1), (TREE_BUSES[0], 1), (TREE_BUSES[0], 31)):
        data = await host.config_read(0, bus, 0x00, 4, device=device)
        check.equal(data.hex(), "ff" * 4, f"{bus:02x}:{device:02x}.0 not routed")
        await host.config_write(0, bus, 0x04, COMMAND_MEMORY_MASTER.to_bytes(2, "little"), device=device)

    # Routing found every function and no absent one
    primary, secondary, subordinate = SWITCH_BUSES
    check.equal(results["upstream header"], 1, "upstream port header type")
    headers = [results[f"bus {secondary} device {device} header"] for device in range(4)]
    expected = [1 if any(bridge.device_num == device for bridge in tree.downstream) else None for device in range(4)]
    check.equal(headers, expected, f"header types of the devices on bus {secondary}")
    for index in range(len(tree.endpoints)):
        bus = secondary + 1 + index
        check.equal(results[f"bus {bus} header"], 0, f"endpoint header type on bus {bus}")
        check.equal(results[f"bus {bus} device 1 header"], None, f"device 1 on bus {bus}")
    for bus in (subordinate + 1, TREE_BUSES[1] + 1, 0x20):
        check.equal(results[f"bus {bus} header"], None, f"bus {bus} has no device")

    # Bus numbers, windows and command registers that the models hold
    upstream = tree.upstream
    check.equal((upstream.pri_bus_num, upstream.sec_bus_num, upstream.sub_bus_num), SWITCH_BUSES,
                "upstream port bus numbers")
    check.equal(upstream.pcie_id.bus, TREE_BUSES[0], "upstream port captured its bus")
    check.equal((upstream.mem_base, upstream.mem_limit), (BAR32[0], BAR32[0] + 0x1FFFFF), "upstream memory window")
    for index, (bridge, endpoint) in enumerate(zip(tree.downstream, tree.endpoints)):
        bus = secondary + 1 + index
        check.equal((bridge.pri_bus_num, bridge.sec_bus_num, bridge.sub_bus_num), (secondary, bus, bus),
                    f"downstream port {index} bus numbers")
        check.equal(bridge.pcie_id.bus, secondary, f"downstream port {index} captured its bus")
        check.equal((bridge.prefetchable_mem_base, bridge.prefetchable_mem_limit),
                    (BAR64[index], BAR64[index] + 0xFFFFF), f"downstream port {index} prefetchable window")
        check.equal(endpoint.pcie_id.bus, bus, f"endpoint {index} captured its bus")
        check.equal(endpoint.bar[0] & ~0xF, BAR32[index], f"endpoint {index} BAR0")
        check.equal((endpoint.bar[1] | endpoint.bar[2] << 32) & ~0xF, BAR64[index], f"endpoint {index} BAR1 and 2")
        for name, model in ((f"downstream port {index}", bridge), (f"endpoint {index}", endpoint)):
            check.equal((model.memory_space_enable, model.bus_master_enable), (True, True), f"{name} command")
    check.equal((upstream.memory_space_enable, upstream.bus_master_enable), (True, True), "upstream port command")

    # Port 1 has no bus range, so nothing left on it
    check.equal(len(env.links[1].tx_log), 0, "TLPs sent on port 1")

    # Each endpoint saw only Type 0 requests, converted by its downstream port
    for index, recorder in enumerate(tree.recorders):
        kinds = {record["kind"] for record in recorder.received}
        check.equal(kinds, {"CFG_READ_0", "CFG_WRITE_0"}, f"endpoint {index} request types")
        buses = {record["completer_id"] >> 8 for record in recorder.received}
        check.equal(buses, {secondary + 1 + index}, f"endpoint {index} request buses")

    # Type 1 reads and writes completed successfully, and absent targets were answered
    env.log.info("successful Type 1 requests %s, absent or unrouted answers %d", host.successful,
                 host.absent_answers)
    check.expect(host.successful["CFG_READ_1"] >= 60, f"successful Type 1 reads: {host.successful}")
    check.expect(host.successful["CFG_WRITE_1"] >= 20, f"successful Type 1 writes: {host.successful}")
    check.expect(host.absent_answers >= 20, f"absent or unrouted answers: {host.absent_answers}")
    await env.finish()
