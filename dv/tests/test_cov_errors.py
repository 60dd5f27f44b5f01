# =============================================================================
# test_cov_errors.py
# Every error class under every containment trigger mode
# =============================================================================

import cocotb

from model import config as cfg
from tb.env import SYSTEM_MEMORY, Env
from tb.tlp import make_mrd, make_mwr

from .cont_support import HeldCompleter, detach_scoreboard, settle
from .err_support import (
    CPL_SC, SLVERR, STATE_CONTAINED, STATE_NORMAL, completion_carrier, completion_header, ctrl_value,
    memwr_item, port_state, send_raw,
)
from .sv_support import ERROR_ROUTE, message

SEEDS = {
    "errors_trigger_any_uncor": [1],
    "errors_trigger_fatal_only": [1],
    "errors_trigger_off": [1],
}

CTO_US = 50
CTO_CYCLES = CTO_US * 80
AREA = SYSTEM_MEMORY + 0x180000
PORT = 0

FATAL = range(cfg.ERR_MALFORMED, cfg.ERR_HOST_STALL + 1)
NON_FATAL = range(cfg.ERR_POISON, cfg.ERR_MSG_NONFATAL + 1)
ERROR_CLASSES = cfg.ERR_MSG_COR + 1


def contains(trigger, code):
    if trigger == cfg.TRIG_ANY_UNCOR:
        return code in FATAL or code in NON_FATAL
    if trigger == cfg.TRIG_FATAL_ONLY:
        return code in FATAL
    return False


# =============================================================================
# Error injection on port 0
# =============================================================================
class Injector:
    def __init__(self, env):
        self.env = env
        self.link = env.links[PORT]
        self.completer = HeldCompleter(self.link, rcb=64, mps=128)
        self.link.responder = self.completer
        self.credit_init = dict(self.link.credit_init)
        self.credit_delay = self.link.credit_delay

    def restore(self):
        env = self.env
        link = self.link
        link.ignore_credits = False
        link.tx_pacer.busy = 0.0
        link.credit_delay = self.credit_delay
        link.set_credits(**self.credit_init)
        env.memory.aw_pacer.busy = 0.0
        env.memory.w_pacer.busy = 0.0
        env.memory.bresp_hook = None
        env.memory.rresp_hook = None
        self.completer.hold = True
        self.completer.held.clear()

    def before_start(self, code):
        """Link settings that must be in place when the port comes up."""
        if code == cfg.ERR_HOST_STALL:
            # Posted credits come back slowly, so W waits on the P queue while
            # every queue head still moves within the timeout
            self.link.set_credits(ph=1, pd=8)
            self.link.credit_delay = (CTO_CYCLES * 3 // 8, CTO_CYCLES * 3 // 8)

    def host_address(self, offset):
        return self.env.host_address(PORT, 0, offset)

    def inject(self, code):
        env = self.env
        link = self.link
        rid = env.device_id(PORT)
        if code == cfg.ERR_MALFORMED:
            memwr_item(link, AREA, bytes(12), rid, length=4)
        elif code == cfg.ERR_RX_OVERFLOW:
            env.memory.aw_pacer.busy = 1.0
            link.ignore_credits = True
            for index in range(24):
                link.send(make_mwr(AREA + 0x40 * index, bytes(4), rid))
        elif code == cfg.ERR_LINK_DOWN:
            link.forced_down = 200
        elif code in (cfg.ERR_MSG_FATAL, cfg.ERR_MSG_NONFATAL, cfg.ERR_MSG_COR):
            message_code = {cfg.ERR_MSG_FATAL: 0x33, cfg.ERR_MSG_NONFATAL: 0x31, cfg.ERR_MSG_COR: 0x30}[code]
            tlp, _ = message(env, PORT, message_code, ERROR_ROUTE)
            link.send(tlp)
        elif code == cfg.ERR_TX_STALL:
            # The first TLP waits in the output register, the second at the queue head
            link.tx_pacer.busy = 1.0
            for index in range(3):
                env.host.start_write(self.host_address(0x2000 + 0x100 * index), bytes(range(16)), awid=5)
        elif code == cfg.ERR_HOST_STALL:
            env.host.start_write(self.host_address(0x8000), bytes(2048), awid=6)
        elif code == cfg.ERR_POISON:
            link.send(make_mwr(AREA, bytes(16), rid, ep=True))
        elif code == cfg.ERR_CPL_TIMEOUT:
            env.host.start_read(self.host_address(0x1000), 32, arid=7)
        elif code == cfg.ERR_UNEXP_CPL:
            header = completion_header(1, rid, CPL_SC, 4, 0x0000, 9, 0)
            send_raw(link, completion_carrier(), header, bytes(4))
        elif code == cfg.ERR_UNSUP_REQ:
            link.send(make_mwr(1 << 41, bytes(16), rid))
        elif code == cfg.ERR_CPL_ABORT:
            env.memory.rresp_hook = lambda record: SLVERR
            link.send(make_mrd(AREA, 64, rid, 3))
        elif code == cfg.ERR_MEM_WRITE:
            env.memory.bresp_hook = lambda record: SLVERR
            link.send(make_mwr(AREA + 0x800, bytes(64), rid))
        else:
            raise ValueError(f"no injection for error {code}")


# =============================================================================
# One trigger mode against every error class
# =============================================================================
async def error_matrix(dut, trigger):
    env = Env(dut)
    detach_scoreboard(env)
    injector = Injector(env)
    check = env.checker
    ctrl = (ctrl_value(trigger), ctrl_value(cfg.TRIG_OFF))
    for code in range(ERROR_CLASSES):
        what = f"trigger {trigger}, error {code}"
        injector.restore()
        injector.before_start(code)
        await env.start(ctrl=ctrl, cto=CTO_US)
        injector.inject(code)

        status = {"value": 0}

        async def raised():
            status["value"] = await env.read_reg(cfg.port_base(PORT) + cfg.ERR_STATUS)
            return status["value"] & (1 << code)

        found = False
        for _ in range(4 * CTO_CYCLES // 100):
            if await raised():
                found = True
                break
            await env.cycles(100)
        check.expect(found, f"{what}: ERR_STATUS bit {code} set (ERR_STATUS {status['value']:#x})")
        await settle(env, 100)
        state = await port_state(env, PORT)
        if contains(trigger, code):
            check.equal(state, STATE_CONTAINED, f"{what}: port contained")
            check.equal(int(dut.pcie0_link_disable.value), 1, f"{what}: link_disable held")
        elif code == cfg.ERR_LINK_DOWN:
            check.expect(state != STATE_CONTAINED, f"{what}: port not contained after a surprise link down")
        else:
            check.equal(state, STATE_NORMAL, f"{what}: port stays up")
        other = await env.read_reg(cfg.port_base(1) + cfg.ERR_STATUS)
        check.equal(other, 0, f"{what}: port 1 ERR_STATUS")
    injector.restore()
    env.checker.final(minimum_checks=3 * ERROR_CLASSES)


@cocotb.test()
async def errors_trigger_any_uncor(dut):
    """Each error class of port 0 with trigger ANY_UNCOR: all but ERR_COR contain the port."""
    await error_matrix(dut, cfg.TRIG_ANY_UNCOR)


@cocotb.test()
async def errors_trigger_fatal_only(dut):
    """Each error class of port 0 with trigger FATAL_ONLY: only the fatal classes contain the port."""
    await error_matrix(dut, cfg.TRIG_FATAL_ONLY)


@cocotb.test()
async def errors_trigger_off(dut):
    """Each error class of port 0 with trigger OFF: no class contains the port."""
    await error_matrix(dut, cfg.TRIG_OFF)
