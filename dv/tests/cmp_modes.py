# =============================================================================
# cmp_modes.py
# Split rules and helpers for the run-time mode tests
# =============================================================================

from cocotb.triggers import RisingEdge

from model import config as cfg
from tb.common import now
from tb.tlp import CplStatus, PcieId, Tlp, is_cpl, is_mrd, is_mwr

# CTRL fields
MPS_256 = 1 << 0
MRRS_SHIFT = 1
RCB_128 = 1 << 3
RO_EN = 1 << 4
IDO_EN = 1 << 5
TRIGGER_SHIFT = 8
RESP_ONES = 1 << 10
MRRS_CODE = {128: 0, 256: 1, 512: 2}

STATE_NORMAL = 1
STATE_CONTAINED = 2
STATUS_IDLE = 1 << 4

ATTR_RO = 0b010
ATTR_IDO = 0b100


def ctrl(mps=128, mrrs=128, rcb=64, ro=False, ido=False, trigger=cfg.TRIG_ANY_UNCOR, resp_ones=False):
    value = MRRS_CODE[mrrs] << MRRS_SHIFT | trigger << TRIGGER_SHIFT
    value |= MPS_256 if mps == 256 else 0
    value |= RCB_128 if rcb == 128 else 0
    value |= RO_EN if ro else 0
    value |= IDO_EN if ido else 0
    value |= RESP_ONES if resp_ones else 0
    return value


# =============================================================================
# Split rules of the specification
# =============================================================================
def memwr_pieces(start, length, mps):
    """MemWr TLPs (address, DWs) of a fully enabled DW-aligned write: one per MPS-aligned block."""
    pieces = []
    current = start
    end = start + length
    while current < end:
        stop = min(end, (current // mps + 1) * mps)
        pieces.append((current, (stop - current) // 4))
        current = stop
    return pieces


def mrd_pieces(start, length, mrrs):
    """MRd TLPs (address, DWs) of a DW-aligned read: split at MRRS-aligned addresses."""
    return memwr_pieces(start, length, mrrs)


def completion_pieces(start, byte_count, mps, rcb):
    """Completions (lower address, byte count, DWs): each ends at the largest RCB boundary not past
    its start plus MPS, or at the end of the request."""
    pieces = []
    current = start
    end = start + byte_count
    while current < end:
        stop = min(end, ((current + mps) // rcb) * rcb)
        dwords = (stop + 3) // 4 - current // 4
        pieces.append((current & 0x7F, end - current, dwords))
        current = stop
    return pieces


# =============================================================================
# Observation helpers
# =============================================================================
def sent_since(link, index, test):
    return [record for record in link.tx_log[index:] if test(record.tlp)]


def memwr_list(link, index):
    return [(int(record.tlp.address), int(record.tlp.length)) for record in sent_since(link, index, is_mwr)]


def mrd_list(link, index):
    return [(int(record.tlp.address), int(record.tlp.length)) for record in sent_since(link, index, is_mrd)]


def completion_list(link, index):
    return [(int(record.tlp.lower_address), int(record.tlp.byte_count), int(record.tlp.length))
            for record in sent_since(link, index, is_cpl)]


async def wait_until(env, condition, timeout, what):
    start = now()
    while not condition():
        if now() - start > timeout:
            env.checker.expect(False, f"{what}: not seen within {timeout} cycles")
            return False
        await RisingEdge(env.dut.clk)
    return True


async def wait_idle(env, port, timeout=2000):
    start = now()
    while True:
        status = await env.read_reg(cfg.port_base(port) + cfg.STATUS)
        if status & STATUS_IDLE:
            return True
        if now() - start > timeout:
            env.checker.expect(False, f"port {port} IDLE bit not set within {timeout} cycles")
            return False


class AttributeCompleter:
    """Answers BAR reads from the endpoint memory in one completion whose attributes are forced."""

    def __init__(self, link, attr):
        self.link = link
        self.attr = attr

    async def __call__(self, tlp):
        if not is_mrd(tlp):
            return False
        endpoint = self.link.endpoint
        bar = endpoint.match_bar(tlp.address)
        if not bar:
            return False
        region, offset = bar
        data = bytes(endpoint.regions[region][offset:offset + 4 * tlp.length])
        completion = Tlp.create_completion_data_for_tlp(tlp, PcieId(endpoint.bus_num, 0, 0))
        completion.byte_count = tlp.get_be_byte_count()
        completion.lower_address = (tlp.address + tlp.get_first_be_offset()) & 0x7F
        completion.attr = self.attr
        completion.status = CplStatus.SC
        completion.set_data(data)
        self.link.send(completion)
        return True
