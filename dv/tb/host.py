# =============================================================================
# host.py
# Host AXI4 master and host port monitor
# =============================================================================

import logging

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.axi_master import AxiWriteCmd
from cocotbext.axi.constants import AxiBurstType, AxiLockType, AxiProt

from .common import now, pause_generator


class HostMaster:
    def __init__(self, dut, rng):
        self.rng = rng
        self.axi = AxiMaster(AxiBus.from_prefix(dut, "s_axi"), dut.clk, dut.rst_n, reset_active_level=False)
        self._hold_until_reset_ends(dut)
        self.monitor = HostMonitor(dut)
        self._masks = {}
        writer = self.axi.write_if
        original_send = writer.w_channel.send

        async def masked_send(beat):
            command = writer.current_write_command
            state = self._masks.get(id(command.event)) if command is not None else None
            if state is not None:
                strobe = int(beat.wstrb)
                kept = 0
                for lane in range(8):
                    if (strobe >> lane) & 1:
                        if state["mask"][state["position"]]:
                            kept |= 1 << lane
                        state["position"] += 1
                beat.wstrb = kept
            await original_send(beat)

        writer.w_channel.send = masked_send

    def _hold_until_reset_ends(self, dut):
        """Keep the master in its own reset until rst_n first rises.

        The master follows only edges of rst_n, and the environment drives
        rst_n low before the master exists, so without this hold the master
        would sample the design's X outputs of a netlist during reset.
        """
        writer, reader = self.axi.write_if, self.axi.read_if
        parts = [writer, reader, writer.aw_channel, writer.w_channel, writer.b_channel,
                 reader.ar_channel, reader.r_channel]
        for part in parts:
            part.assert_reset(True)

        async def release():
            await RisingEdge(dut.rst_n)
            for part in parts:
                part.assert_reset(False)

        cocotb.start_soon(release())

    def backpressure(self, aw=0.0, w=0.0, b=0.0, ar=0.0, r=0.0):
        channels = (
            (self.axi.write_if.aw_channel, aw), (self.axi.write_if.w_channel, w),
            (self.axi.write_if.b_channel, b), (self.axi.read_if.ar_channel, ar),
            (self.axi.read_if.r_channel, r),
        )
        for channel, busy in channels:
            if busy > 0.0:
                channel.set_pause_generator(pause_generator(self.rng, busy))
            else:
                # A cleared generator leaves the channel at its last pause value
                channel.clear_pause_generator()
                channel.pause = False

    async def write(self, address, data, awid=0, size=3, mask=None):
        """Write with an optional per-byte enable list; returns the AxiWriteResp."""
        if mask is None:
            return await self.axi.write(address, data, awid=awid, size=size)
        writer = self.axi.write_if
        event = Event()
        self._masks[id(event)] = {"mask": list(mask), "position": 0}
        writer.in_flight_operations += 1
        writer._idle.clear()
        command = AxiWriteCmd(
            address, bytes(data), awid, AxiBurstType.INCR, size, AxiLockType.NORMAL,
            0b0011, AxiProt.NONSECURE, 0, 0, 0, 0, event,
        )
        await writer.write_command_queue.put(command)
        await event.wait()
        del self._masks[id(event)]
        return event.data

    def start_write(self, address, data, awid=0, size=3, mask=None):
        return cocotb.start_soon(self.write(address, data, awid, size, mask))

    async def read(self, address, length, arid=0, size=3, burst=AxiBurstType.INCR):
        return await self.axi.read(address, length, arid=arid, size=size, burst=burst)

    def start_read(self, address, length, arid=0, size=3):
        return cocotb.start_soon(self.read(address, length, arid, size))


class HostMonitor:
    """Per-cycle record of host port handshakes with cycle numbers."""

    def __init__(self, dut):
        self.log = logging.getLogger("cocotb.hostmon")
        self.dut = dut
        names = (
            "awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst",
            "wvalid", "wready", "wlast", "wdata", "wstrb",
            "bvalid", "bready", "bid", "bresp",
            "arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst",
            "rvalid", "rready", "rid", "rdata", "rresp", "rlast",
        )
        self.s = {name: getattr(dut, f"s_axi_{name}") for name in names}
        self.aw_log = []
        self.ar_log = []
        self.r_log = []
        self.b_log = []
        self.w_log = []
        self.r_present = None
        self.ar_listeners = []
        self.aw_listeners = []
        self.r_listeners = []
        self.b_listeners = []
        self.w_listeners = []
        cocotb.start_soon(self._run())

    async def _run(self):
        s = self.s
        while True:
            await RisingEdge(self.dut.clk)
            cycle = now()
            if not int(self.dut.rst_n.value):
                self.r_present = None
                continue
            if int(s["arvalid"].value) and int(s["arready"].value):
                entry = {
                    "cycle": cycle, "id": int(s["arid"].value), "addr": int(s["araddr"].value),
                    "len": int(s["arlen"].value), "size": int(s["arsize"].value),
                    "burst": int(s["arburst"].value),
                }
                self.ar_log.append(entry)
                for listener in self.ar_listeners:
                    listener(entry)
            if int(s["awvalid"].value) and int(s["awready"].value):
                entry = {
                    "cycle": cycle, "id": int(s["awid"].value), "addr": int(s["awaddr"].value),
                    "len": int(s["awlen"].value), "size": int(s["awsize"].value),
                    "burst": int(s["awburst"].value),
                }
                self.aw_log.append(entry)
                for listener in self.aw_listeners:
                    listener(entry)
            if int(s["wvalid"].value) and int(s["wready"].value):
                entry = {
                    "cycle": cycle, "last": int(s["wlast"].value), "data": int(s["wdata"].value),
                    "strb": int(s["wstrb"].value),
                }
                self.w_log.append(entry)
                for listener in self.w_listeners:
                    listener(entry)
            if int(s["rvalid"].value):
                if self.r_present is None:
                    self.r_present = cycle
                if int(s["rready"].value):
                    entry = {
                        "cycle": cycle, "present": self.r_present, "id": int(s["rid"].value),
                        "data": int(s["rdata"].value), "resp": int(s["rresp"].value), "last": int(s["rlast"].value),
                    }
                    self.r_present = None
                    self.r_log.append(entry)
                    for listener in self.r_listeners:
                        listener(entry)
            if int(s["bvalid"].value) and int(s["bready"].value):
                entry = {"cycle": cycle, "id": int(s["bid"].value), "resp": int(s["bresp"].value)}
                self.b_log.append(entry)
                for listener in self.b_listeners:
                    listener(entry)
