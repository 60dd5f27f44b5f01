# =============================================================================
# device.py
# Device-side completer with chosen split and fault injection
# =============================================================================

from .tlp import CplStatus, PcieId, Tlp, TlpType, is_mrd


class SplitCompleter:
    """Answers memory reads that hit the endpoint BARs, split at RCB boundaries.

    Each completion ends on an RCB boundary chosen at random between one RCB
    and the largest the MPS allows, so split completions of every length are
    exercised. A fault hook can poison, fail or swallow a chosen request.
    """

    def __init__(self, link, rng, rcb=64, mps=128, random_split=True):
        self.link = link
        self.rng = rng
        self.rcb = rcb
        self.mps = mps
        self.random_split = random_split
        self.fault = None
        self.answered = 0

    async def __call__(self, tlp):
        if not is_mrd(tlp):
            return False
        endpoint = self.link.endpoint
        bar = endpoint.match_bar(tlp.address)
        if not bar:
            return False
        region, offset = bar
        fault = self.fault(tlp) if self.fault else None
        if fault == "hang":
            return True
        completer_id = PcieId(endpoint.bus_num, 0, 0)
        if fault in ("ur", "ca"):
            status = CplStatus.UR if fault == "ur" else CplStatus.CA
            cpl = Tlp.create_completion_for_tlp(tlp, completer_id, False, status)
            cpl.byte_count = tlp.get_be_byte_count()
            cpl.lower_address = 0
            self.link.send(cpl)
            return True
        data = bytes(endpoint.regions[region][offset:offset + 4 * tlp.length])
        start = tlp.address + tlp.get_first_be_offset()
        byte_count = tlp.get_be_byte_count() if tlp.first_be else 1
        end = start + byte_count
        current = start
        first = True
        while current < end:
            limit = min(end, (current & ~3) + self.mps)
            boundaries = [edge for edge in range((current // self.rcb + 1) * self.rcb, limit + 1, self.rcb)]
            if end <= limit and (not boundaries or not self.random_split or self.rng.random() < 0.5):
                stop = end
            elif boundaries:
                stop = self.rng.choice(boundaries) if self.random_split else boundaries[-1]
            else:
                stop = end
            dw_start = current & ~3
            dw_end = (stop + 3) & ~3
            cpl = Tlp.create_completion_data_for_tlp(tlp, completer_id)
            cpl.byte_count = end - current
            cpl.lower_address = current & 0x7F
            cpl.set_data(data[dw_start - tlp.address:dw_end - tlp.address])
            if fault == "poison" and first:
                cpl.ep = True
            self.link.send(cpl)
            first = False
            current = stop
        self.answered += 1
        return True
