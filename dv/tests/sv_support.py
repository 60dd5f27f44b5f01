# =============================================================================
# sv_support.py
# Scripted link state, messages and held host reads
# =============================================================================

from model import config as cfg
from tb.tlp import ROUTE_LOCAL, ROUTE_TO_RC, MessageTlp

from .cont_support import HeldCompleter, detach_scoreboard, settle
from .err_support import STATE_CONTAINED, clear_errors, ctrl_value, port_state, release, wait_for

# Message routing values other than Local
ROUTE_BY_ID = 0b010
ROUTE_BROADCAST = 0b011


# =============================================================================
# Messages
# =============================================================================
def message(env, port, code, routing=ROUTE_LOCAL):
    tlp = MessageTlp(code, routing, env.device_id(port))
    return tlp, bytes(tlp.pack_header())


async def send_and_settle(env, port, tlp, cycles=150):
    link = env.links[port]
    link.send(tlp)
    await wait_for(env, link.idle, 2000, f"port {port}: message taken")
    await settle(env, cycles)


# =============================================================================
# Link state driven by the test
# =============================================================================
class LinkScript:
    """Overrides the link model's dl_up while mode is "up" or "down"; None gives it back."""

    def __init__(self, link):
        self.link = link
        self.mode = None
        self.original = link._link_step
        link._link_step = self._step

    def _step(self, cycle, in_reset):
        link = self.link
        if self.mode is None or in_reset:
            self.original(cycle, in_reset)
            return
        link.train_count = 0
        want = self.mode == "up"
        if want == link.up:
            return
        link.up = want
        link.dl_up.value = int(want)
        if want:
            link.epoch += 1
            link._link_reset()
            link.up_cycles.append(cycle)
        else:
            link.down_cycles.append(cycle)
            link._drop_rx()


class ReleaseBench:
    """Port 0 contains on any uncorrectable error, port 1 never; completions answered at once."""

    def __init__(self, env):
        self.env = env
        detach_scoreboard(env)
        self.script = LinkScript(env.links[0])
        self.completers = []
        for link in env.links:
            completer = HeldCompleter(link, rcb=64, mps=128)
            completer.hold = False
            link.responder = completer
            self.completers.append(completer)

    async def start(self):
        env = self.env
        await env.reset()
        await env.program(ctrl=(ctrl_value(cfg.TRIG_ANY_UNCOR), ctrl_value(cfg.TRIG_OFF)))
        await env.wait_normal()

    def link_disable(self):
        return int(self.env.dut.pcie0_link_disable.value)

    def dl_up(self):
        return int(self.env.dut.pcie0_dl_up.value)

    async def come_up(self, what):
        """Bounce dl_up with link_disable low and wait for NORMAL."""
        env = self.env
        if self.dl_up():
            self.script.mode = "down"
            await settle(env, 20)

        # The release is spent when link_disable fell with dl_up high, and the
        # bounce raises link_disable again on a port still contained
        if self.link_disable() and (await port_state(env, 0)) == STATE_CONTAINED:
            await release(env, 0)
        self.script.mode = None
        await env.wait_normal(ports=(0,), timeout=3000)
        env.checker.expect(True, f"{what}: port 0 back to NORMAL")
        await clear_errors(env, 0)

    async def release(self):
        await release(self.env, 0)

# Routing of error messages that is logged rather than malformed
ERROR_ROUTE = ROUTE_TO_RC
