# =============================================================================
# tracker_model.py
# Reference model and scoreboard of one port's tracker
# =============================================================================

from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Codes
# -----------------------------------------------------------------------------
REL_OK, REL_UR, REL_CA, REL_CRS, REL_POISON, REL_TIMEOUT = range(6)
REL_NAMES = ["OK", "UR", "CA", "CRS", "POISON", "TIMEOUT"]

ERR_MALFORMED = 0
ERR_HOST_STALL = 5
ERR_CPL_TIMEOUT = 7
ERR_UNEXP_CPL = 8

CPL_SC, CPL_UR, CPL_CRS, CPL_CA = 0, 1, 2, 4
FT_CPL, FT_CPLD, FT_CPLDLK = 0x0A, 0x4A, 0x4B

TAG_VALUES = 32
TAGS_IN_FLIGHT = 16
RING_LINES = 256
SEQ_MOD = 256
CRS_VID_DATA = 0xFFFF0001
RELEASE_PATIENCE = 64
# Boundary of a completion that is not the last, whatever the port's RCB
COMPLETER_RCB = 64


def seq_reached(retired, stamp):
    return ((retired - stamp) % SEQ_MOD) < SEQ_MOD // 2


def cpl_header(fmt_type, length, status, byte_count, req_id, tag, lower,
               cpl_id=0x0100, ep=0):
    dw0 = (fmt_type << 24) | (ep << 14) | (length & 0x3FF)
    dw1 = (cpl_id << 16) | (status << 13) | (byte_count & 0xFFF)
    dw2 = (req_id << 16) | ((tag & 0xFF) << 8) | (lower & 0x7F)
    return dw0 | (dw1 << 32) | (dw2 << 64)


def hdr_fields(hdr):
    dw0 = hdr & 0xFFFFFFFF
    dw1 = (hdr >> 32) & 0xFFFFFFFF
    dw2 = (hdr >> 64) & 0xFFFFFFFF
    length = dw0 & 0x3FF
    return {
        "fmt_type": dw0 >> 24,
        "length": length if length else 1024,
        "status": (dw1 >> 13) & 7,
        "byte_count": dw1 & 0xFFF,
        "req_id": dw2 >> 16,
        "tag": (dw2 >> 8) & 0xFF,
        "lower": dw2 & 0x7F,
    }


# -----------------------------------------------------------------------------
# Requests and completions
# -----------------------------------------------------------------------------
@dataclass
class Request:
    entry: int
    addr: int
    size: int
    data: bytes
    cfg: bool = False
    write: bool = False
    vid: bool = False
    line: int = 0
    tag: int = -1
    alloc_cycle: int = -1
    txnp_cycle: int = -1
    live: bool = False
    remain: int = 0
    lower: int = 0
    done_lines: int = 0
    released_lines: int = 0
    contributions: list = field(default_factory=list)
    ticks_left: int = -1
    expire_cycle: int = -1
    finished: bool = False
    freed: bool = False
    ended_by: str = ""
    outcome: list = field(default_factory=list)
    releases: list = field(default_factory=list)
    reads_left: int = 0

    @property
    def span(self):
        if self.cfg:
            return 1
        return ((self.addr & 15) + self.size + 15) // 16

    @property
    def alloc_bytes(self):
        return 4 if self.cfg else self.size

    @property
    def alloc_lower(self):
        return 0 if self.cfg else self.addr & 0x7F


@dataclass
class Contribution:
    first: int
    end: int
    stamp: int
    no_wait: bool
    status: int
    last: bool
    cycle: int
    fenced: bool = True


@dataclass
class Completion:
    hdr: int
    payload: list
    stamp: int = 0
    no_wait: bool = False
    poison: bool = False
    bad: bool = False
    request: object = None


def split_read(req, rcb, mps, rng, status=CPL_SC):
    """Completions of a memory read, each ending on an RCB boundary or at the end."""
    parts = []
    start = req.addr
    end = req.addr + req.size
    while start < end:
        limit = min(end, (start & ~3) + mps)
        cands = [b for b in range((start // rcb + 1) * rcb, limit + 1, rcb) if b < end]
        if end <= limit:
            cands.append(end)
        stop = rng.choice(cands)
        parts.append((start, stop))
        start = stop
    return parts


def read_completion(req, start, stop, req_id, rng):
    first_dw = start >> 2
    last_dw = (stop - 1) >> 2
    length = last_dw - first_dw + 1
    payload = []
    for dw in range(first_dw, last_dw + 1):
        value = 0
        for b in range(4):
            address = dw * 4 + b
            if req.addr <= address < req.addr + req.size:
                byte = req.data[address - req.addr]
            else:
                byte = rng.randrange(256)
            value |= byte << (8 * b)
        payload.append(value)
    hdr = cpl_header(FT_CPLD, length, CPL_SC, req.addr + req.size - start, req_id,
                     req.tag, start & 0x7F)
    return Completion(hdr=hdr, payload=payload, request=req)


def cfg_completion(req, req_id, status=CPL_SC):
    if status == CPL_SC and not req.write:
        value = int.from_bytes(req.data[:4], "little")
        hdr = cpl_header(FT_CPLD, 1, CPL_SC, 4, req_id, req.tag, 0)
        return Completion(hdr=hdr, payload=[value], request=req)
    hdr = cpl_header(FT_CPL, 0, status, 4, req_id, req.tag, 0)
    return Completion(hdr=hdr, payload=[], request=req)


def status_completion(req, req_id, status):
    if req.cfg:
        return cfg_completion(req, req_id, status)
    hdr = cpl_header(FT_CPL, 0, status, req.remain, req_id, req.tag, req.lower)
    return Completion(hdr=hdr, payload=[], request=req)


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class TrackerModel:
    """Tracker behaviour as the interface specification states it, cycle by cycle."""

    def __init__(self, log, req_id, cto, crs_vis):
        self.log = log
        self.req_id = req_id
        self.cto = cto
        self.crs_vis = crs_vis
        self.failures = []
        self.by_tag = {}
        self.by_entry = {}
        self.quarantine = set()
        self.flush_wait = set()
        self.flush_wait_armed = False
        self.expected_err = {}
        self.expected_hdr = {}
        self.retired = {}
        self.no_release_at = set()
        self.completed = []
        self.free_order = list(range(TAG_VALUES))
        self.strict_order = True
        self.counts = {"accepted": 0, "unexpected": 0, "malformed": 0, "timeout": 0,
                       "released": 0, "bad": 0, "host_stall": 0}

    def fail(self, message):
        self.log.error(message)
        self.failures.append(message)
        raise AssertionError(message)

    # -------------------------------------------------------------------------
    # Allocation and transmit
    # -------------------------------------------------------------------------
    def tag_usable(self, tag, cycle):
        if tag in self.by_tag:
            return False
        if tag in self.quarantine:
            return False
        return tag not in self.flush_wait

    def on_alloc(self, cycle, req, tag):
        if not self.tag_usable(tag, cycle):
            self.fail(f"cycle {cycle}: tag {tag} allocated while in use, quarantined or flushed")
        if self.strict_order and self.free_order and tag != self.free_order[0]:
            self.fail(f"cycle {cycle}: tag {tag} allocated, free list order expects "
                      f"{self.free_order[0]}")
        if tag in self.free_order:
            self.free_order.remove(tag)
        if len(self.by_tag) >= TAGS_IN_FLIGHT:
            self.fail(f"cycle {cycle}: more than {TAGS_IN_FLIGHT} tags in flight")
        req.tag = tag
        req.alloc_cycle = cycle
        req.live = True
        req.remain = req.alloc_bytes
        req.lower = req.alloc_lower
        self.by_tag[tag] = req
        self.by_entry[(req.write, req.entry)] = req

    def on_txnp(self, cycle, tag):
        req = self.by_tag.get(tag)
        if req is not None and req.live:
            req.txnp_cycle = cycle
            req.ticks_left = self.cto + 1

    def in_flight(self, cycle, tag):
        """Request a first beat in this cycle answers: sent in an earlier cycle and not ended."""
        req = self.by_tag.get(tag)
        if req is None or not req.live or not 0 <= req.txnp_cycle < cycle:
            return None
        return req

    # -------------------------------------------------------------------------
    # Completion at its last beat
    # -------------------------------------------------------------------------
    def header_ok(self, req, f):
        status = f["status"]
        if status == CPL_SC:
            if req.write:
                return f["fmt_type"] == FT_CPL and f["byte_count"] == 4 and f["lower"] == 0
            if f["fmt_type"] != FT_CPLD:
                return False
            if f["byte_count"] != req.remain or f["lower"] != req.lower:
                return False
            carried = 4 * f["length"] - (f["lower"] & 3)
            if carried >= f["byte_count"]:
                return f["length"] == ((f["lower"] & 3) + f["byte_count"] + 3) // 4
            end = ((f["lower"] & ~3) + 4 * f["length"]) % 128
            return end % COMPLETER_RCB == 0
        if status == CPL_CRS:
            return req.cfg
        return True

    def on_eop(self, cycle, cpl, sop_req):
        f = hdr_fields(cpl.hdr)
        if cpl.bad:
            self.counts["bad"] += 1
            return "bad"
        req = sop_req
        alive = (req is not None and req.live and self.by_tag.get(req.tag) is req
                 and f["req_id"] == self.req_id and f["tag"] < TAG_VALUES
                 and f["fmt_type"] in (FT_CPL, FT_CPLD))
        if not alive:
            self.expect_err(cycle + 1, ERR_UNEXP_CPL, cpl.hdr)
            self.counts["unexpected"] += 1
            return "unexpected"
        if not self.header_ok(req, f):
            self.expect_err(cycle + 1, ERR_MALFORMED, cpl.hdr)
            self.counts["malformed"] += 1
            return "malformed"

        self.counts["accepted"] += 1
        status = f["status"]
        finish = True
        first = req.done_lines
        if cpl.poison:
            rel = REL_POISON
        elif status == CPL_SC:
            rel = REL_OK
            if not req.write:
                carried = 4 * f["length"] - (f["lower"] & 3)
                if carried < f["byte_count"]:
                    finish = False
                    req.remain -= carried
                    req.lower = ((f["lower"] & ~3) + 4 * f["length"]) % 128
                    lines = ((f["lower"] >> 2 & 3) + f["length"]) // 4
                    req.done_lines += lines
        elif status == CPL_CRS:
            rel = REL_OK if (req.vid and self.crs_vis) else REL_CRS
        elif status == CPL_CA:
            rel = REL_CA
        else:
            rel = REL_UR
        if finish:
            req.done_lines = req.span
            req.live = False
            req.finished = True
            req.ticks_left = -1
        req.contributions.append(Contribution(first, req.done_lines, cpl.stamp, cpl.no_wait,
                                              rel, finish, cycle))
        req.outcome.append(REL_NAMES[rel])
        return "accepted"

    def expect_err(self, cycle, bit, hdr=None):
        self.expected_err[cycle] = self.expected_err.get(cycle, 0) | (1 << bit)
        if hdr is not None:
            self.expected_hdr[cycle] = hdr

    # -------------------------------------------------------------------------
    # End of cycle: quarantine, expiry, flush, ticks
    # -------------------------------------------------------------------------
    def end_cycle(self, cycle, tick, flush, link_up, rxc_busy):
        # Link down returns every timed-out value, and an expiry in the same
        # cycle still enters the quarantine
        was_dry = len(self.quarantine) == TAG_VALUES
        if not link_up:
            for tag in sorted(self.quarantine):
                self.quarantine_end(tag)

        for req in list(self.by_tag.values()):
            if req.live and req.expire_cycle == cycle:
                req.live = False
                req.finished = True
                req.ticks_left = -1
                req.contributions.append(Contribution(req.done_lines, req.span, 0, True,
                                                      REL_TIMEOUT, True, cycle, fenced=False))
                req.done_lines = req.span
                req.outcome.append("TIMEOUT")
                self.quarantine.add(req.tag)
                self.expect_err(cycle + 1, ERR_CPL_TIMEOUT)
                self.counts["timeout"] += 1

        # Host stall with the completion timeout of the last value
        if len(self.quarantine) == TAG_VALUES and not was_dry:
            self.expect_err(cycle + 1, ERR_HOST_STALL)
            self.counts["host_stall"] += 1

        if flush:
            for tag, req in list(self.by_tag.items()):
                req.live = False
                req.finished = True
                req.ended_by = "flush"
                req.outcome.append("FLUSH")
                req.contributions = []
                self.flush_wait.add(tag)
                del self.by_tag[tag]
                self.completed.append(req)
            self.no_release_at.add(cycle + 1)
            self.flush_wait_armed = True
            self.strict_order = False
        elif self.flush_wait_armed and not rxc_busy:
            for tag in sorted(self.flush_wait):
                if tag not in self.quarantine:
                    self.free_order.append(tag)
            self.flush_wait.clear()
            self.flush_wait_armed = False

        if tick:
            for req in self.by_tag.values():
                if req.live and req.ticks_left > 0:
                    req.ticks_left -= 1
                    if req.ticks_left == 0:
                        req.expire_cycle = cycle + 1

    def quarantine_end(self, tag):
        self.quarantine.discard(tag)
        self.strict_order = False
        if tag not in self.by_tag and tag not in self.flush_wait:
            self.free_order.append(tag)

    # -------------------------------------------------------------------------
    # Release seen on the interface
    # -------------------------------------------------------------------------
    def on_release(self, cycle, entry, write, status, last, line, lines):
        self.counts["released"] += 1
        if cycle in self.no_release_at:
            self.fail(f"cycle {cycle}: release after flush")
        req = self.by_entry.get((write, entry))
        if req is None or self.by_tag.get(req.tag) is not req:
            self.fail(f"cycle {cycle}: release of entry {entry} with no request in flight")
            return None
        expect_line = (req.line + req.released_lines) % RING_LINES
        if line != expect_line:
            self.fail(f"cycle {cycle}: release line {line}, expected {expect_line}")
        stop = req.released_lines + lines
        taken = [c for c in req.contributions if c.first >= req.released_lines and c.end <= stop]
        if not taken or taken[-1].end != stop:
            self.fail(f"cycle {cycle}: release of lines {req.released_lines}..{stop} of tag "
                      f"{req.tag} does not end on an accepted completion "
                      f"{[(c.first, c.end) for c in req.contributions]}")
            return None
        retired = self.retired.get(cycle - 1, 0)
        for c in taken:
            if c.fenced and not c.no_wait and not seq_reached(retired, c.stamp):
                self.fail(f"cycle {cycle}: release of tag {req.tag} before its fence "
                          f"(stamp {c.stamp}, retired {retired})")
        want_status = REL_OK
        for c in taken:
            if c.status != REL_OK:
                want_status = c.status
        want_last = any(c.last for c in taken)
        if status != want_status:
            self.fail(f"cycle {cycle}: release status {REL_NAMES[status]}, expected "
                      f"{REL_NAMES[want_status]}")
        if last != want_last:
            self.fail(f"cycle {cycle}: release last {last}, expected {want_last}")
        req.contributions = [c for c in req.contributions if c not in taken]
        req.releases.append((cycle, entry, write, status, last, line, lines))
        first = req.released_lines
        req.released_lines = stop
        if want_last:
            req.freed = True
            del self.by_tag[req.tag]
            if self.by_entry.get((write, entry)) is req:
                del self.by_entry[(write, entry)]
            self.completed.append(req)
            if req.tag not in self.quarantine:
                self.free_order.append(req.tag)
        return req, first, stop, status

    def overdue(self, cycle):
        """A request whose pending completions have all met their fences is released soon."""
        retired = self.retired.get(cycle, 0)
        for req in self.by_tag.values():
            ready = bool(req.contributions) and all(
                (not c.fenced) or c.no_wait or seq_reached(retired, c.stamp)
                for c in req.contributions)
            if not ready:
                req.ready_since = None
            elif getattr(req, "ready_since", None) is None:
                req.ready_since = cycle
            elif cycle - req.ready_since > RELEASE_PATIENCE:
                self.fail(f"cycle {cycle}: tag {req.tag} release overdue")
                req.ready_since = cycle
