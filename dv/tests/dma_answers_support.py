# =============================================================================
# dma_answers_support.py
# Beat-level RRESP faults and slow BRESPs on the memory port
# =============================================================================

from tb.memory import BUS_BYTES, OKAY, SLVERR, ReadRecord
from tb.tlp import CplStatus, is_cpl


# =============================================================================
# Memory reads
# =============================================================================
class BeatErrorRead(ReadRecord):
    """A memory read whose RRESP is SLVERR on one beat and OKAY on every other.

    The memory slave drives RRESP from resp when it presents the beat at
    index, so the response follows the beat being presented.
    """

    error_beat = None

    @property
    def resp(self):
        return SLVERR if self.index == self.error_beat else OKAY

    @resp.setter
    def resp(self, value):
        pass


class FailingLine:
    """Fails the first memory read of a port that covers one 32-byte line, on that line's beat only.

    Reads of the port issued after the failing read has ended are answered
    after a latency drawn from quick, so that the data of a slot given again
    arrives while the completions planned before the failure are still sent.
    """

    def __init__(self, env, port, line, quick=None):
        self.rng = env.rng
        self.port = port
        self.line = line & ~(BUS_BYTES - 1)
        self.quick = quick
        self.record = None
        env.memory.rresp_hook = self
        env.memory.read_listeners.append(self._on_read)

    def _on_read(self, record):
        failed = self.record
        if (self.quick is not None and failed is not None and failed.last_cycle is not None
                and record.arid // 16 == self.port):
            record.due = record.ar_cycle + self.rng.randint(*self.quick)

    def __call__(self, record):
        end = record.address + BUS_BYTES * (record.length + 1)
        if self.record is None and record.arid // 16 == self.port and record.address <= self.line < end:
            record.__class__ = BeatErrorRead
            record.error_beat = (self.line - record.address) // BUS_BYTES
            self.record = record
        return OKAY


def port_reads(env, port):
    return [record for record in env.memory.read_log if record.arid // 16 == port]


def reads_in(records, start, end):
    """Memory reads whose burst starts inside [start, end)."""
    return [record for record in records if start <= record.address < end]


# =============================================================================
# TLPs sent by the block
# =============================================================================
def completions_by_tag(link, start):
    found = {}
    for record in link.tx_log[start:]:
        if is_cpl(record.tlp):
            found.setdefault(int(record.tlp.tag), []).append(record.tlp)
    return found


def completion_tag_runs(link, start):
    """Tags of the completions sent, one entry per run of completions with the same tag."""
    runs = []
    for record in link.tx_log[start:]:
        if is_cpl(record.tlp) and (not runs or runs[-1] != int(record.tlp.tag)):
            runs.append(int(record.tlp.tag))
    return runs


def request_ended(sent, expected):
    return len(sent) >= len(expected) or any(int(cpl.status) != int(CplStatus.SC) for cpl in sent)


# =============================================================================
# Memory writes
# =============================================================================
class SlowBresp:
    """Memory writes of a port at chosen lines get a chosen BRESP a chosen number of cycles after WLAST."""

    def __init__(self, env, port, delay=(400, 500), resp=SLVERR):
        self.env = env
        self.port = port
        self.delay = delay
        self.resp = resp
        self.lines = set()
        self.records = {}
        env.memory.bresp_hook = self._resp
        env.memory.write_listeners.append(self._on_write)

    def add(self, address):
        self.lines.add(address & ~(BUS_BYTES - 1))

    def _mine(self, record):
        return record.awid == self.port and record.address in self.lines and record.address not in self.records

    def _resp(self, record):
        return self.resp if self._mine(record) else OKAY

    def _on_write(self, record):
        if not self._mine(record):
            return
        self.records[record.address] = record
        record.due = max(record.wlast_cycle + self.env.rng.randint(*self.delay), record.due)

    def record(self, address):
        return self.records.get(address & ~(BUS_BYTES - 1))

    def answered(self, addresses):
        return all(self.record(address) is not None and self.record(address).b_cycle is not None
                   for address in addresses)


def write_records(env, port, addresses):
    lines = {address & ~(BUS_BYTES - 1) for address in addresses}
    return [record for record in env.memory.writes if record.awid == port and record.address in lines]
