# =============================================================================
# test_np_register.py
# Completions for queued requests and the NP register
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from model import config as cfg
from tb.env import ECAM_HOST, Env

from .cont_support import HeldCompleter, HostTracker, detach_scoreboard, fill_region, join, settle
from .err_support import (
    CPL_UR, OKAY, completion_carrier, completion_header, ctrl_value, send_raw, wait_for,
)

SEEDS = {"early_completions_for_queued_requests": [1]}

MRRS_128 = 0
READ_BYTES = 2048
MRD_BYTES = 128
BEAT_BYTES = 8
MRDS = READ_BYTES // MRD_BYTES


class NpWatch:
    """Tags loaded into the NP register of one port, and the cycles it waits on the NP queue."""

    def __init__(self, env, port):
        self.env = env
        self.np = env.dut.u_host_bridge.g_port[port].u_np
        self.tags = []
        self.held_cycles = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.env.dut.clk)
            if int(self.np.fire.value):
                self.tags.append(int(self.np.tag.value))
            if int(self.np.valid_q.value) and not int(self.np.np_ready.value):
                self.held_cycles += 1


def ecam(bus, register):
    return ECAM_HOST | (bus << 20) | (register << 2)


async def early_ur(env, port, requester, tag):
    """A UR completion for a request that still waits in the NP queue."""
    header = completion_header(0, 0x0100, CPL_UR, 4, requester, tag, 0, with_data=False)
    item = send_raw(env.links[port], completion_carrier(), header)
    await item.done.wait()
    await settle(env, 40)


@cocotb.test()
async def early_completions_for_queued_requests(dut):
    """Completions for MRds still queued are unexpected, free no tag, and the NP register never waits."""
    env = Env(dut)
    tracker = HostTracker(env)
    port = 0
    link = env.links[port]
    completer = HeldCompleter(link, rcb=64, mps=128)
    link.responder = completer
    link.set_credits(nph=1)
    await env.start(ctrl=ctrl_value(cfg.TRIG_OFF, mrrs=MRRS_128))
    # The reference model knows nothing of the injected completions, so this
    # test checks the host answers itself
    detach_scoreboard(env)
    check = env.checker
    watch = NpWatch(env, port)
    await settle(env, 50)

    # One MRd on TX, the other fifteen queued without NP credit
    link.credit_hold = True
    data = fill_region(env, port, 0, 0x4000, READ_BYTES)
    read = env.host.start_read(env.host_address(port, 0, 0x4000), READ_BYTES, arid=1)
    await wait_for(env, lambda: len(watch.tags) == MRDS and completer.held, 2000, "MRds of the read formed")
    requester = int(completer.held[0].requester_id)

    # Each early completion is unexpected and leaves every tag in flight
    writes = []
    for index, mrd in enumerate((5, 6)):
        await early_ur(env, port, requester, watch.tags[mrd])
        status = await env.read_reg(cfg.port_base(port) + cfg.ERR_STATUS)
        check.equal(status, 1 << cfg.ERR_UNEXP_CPL, f"ERR_STATUS after the completion for queued MRd {mrd}")
        await env.write_reg(cfg.port_base(port) + cfg.ERR_STATUS, status)
        writes.append(env.host.start_write(ecam(1, 15), bytes(4), awid=2 + index, size=2))
    await settle(env, 300)
    check.equal(len(watch.tags), MRDS, "NP requests formed while every tag is in flight")
    check.equal(watch.held_cycles, 0, "cycles the NP register waited on a full NP queue")

    # Credits back, every request sent and answered by the device
    link.credit_hold = False
    completer.answer(completer.held.pop(0))
    completer.hold = False
    await join(env, [read, *writes], 5000, "host requests answered")
    await settle(env, 100)
    check.equal(len(watch.tags), MRDS + 2, "NP requests formed")
    check.equal(watch.held_cycles, 0, "cycles the NP register waited on a full NP queue")

    beats = [request for request in tracker.requests if request.kind == "read"][-1].beats
    check.equal([entry["resp"] for entry in beats], [OKAY] * len(beats), "R responses of the read")
    seen = b"".join(entry["data"].to_bytes(BEAT_BYTES, "little") for entry in beats)
    check.expect(seen == data, "R data of the read")
    for index, task in enumerate(writes):
        check.equal(int(task.result().resp), OKAY, f"configuration write {index} response")
    await env.finish()
