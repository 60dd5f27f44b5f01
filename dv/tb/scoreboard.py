# =============================================================================
# scoreboard.py
# Ties the monitors to the reference model and compares
# =============================================================================

import logging
from collections import deque

from model.rc_model import (
    DECERR, OKAY, ROUTE_CONTAINED, ROUTE_PORT, SLVERR, first_be_offset, request_byte_count,
)
from model.tlp_expect import CA, CFGRD0, CFGRD1, CFGWR0, CFGWR1, CPL, CPLD, CRS, MRD, MWR, SC, UR, kind_of

from .memory import Memory
from .tlp import MessageTlp, is_cpl, is_mrd, is_mwr

ATTR_RO = 0b010
ATTR_IDO = 0b100

RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR"}


class _Discard:
    """A memory image that forgets what is written to it."""

    def write(self, address, data):
        pass


class DeviceRead:
    def __init__(self, port, tlp, completions, eop_cycle):
        self.port = port
        self.tlp = tlp
        self.completions = completions
        self.eop_cycle = eop_cycle
        self.sent = []
        self.aborted = False


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.checker = env.checker
        self.log = logging.getLogger("cocotb.scoreboard")

        # Host side
        self.aw_pending = deque()
        self.w_bursts = deque()
        self.w_current = []
        self.b_expect = {}
        self.r_expect = {}
        self.host_writes = []
        self.host_reads = []

        # Downstream TLP expectations per port
        self.exp_p = [deque(), deque()]
        self.exp_np_read = [deque(), deque()]
        self.exp_np_write = [deque(), deque()]
        self.exp_cpl = [deque(), deque()]
        self.seen_p = [deque(), deque()]
        self.tags = [{}, {}]
        self.tx_count = [0, 0]

        # Upstream expectations
        self.memory_mirror = Memory()
        self.dev_writes = [deque(), deque()]
        self.dev_write_log = [[], []]
        self.fence_marks = [[], []]
        self.last_msi = [None, None]
        self.unissued_reads = [[], []]
        self.pending_host_writes = [[], []]
        self.seen_mem_writes = [deque(), deque()]
        self.msi_expect = [deque(), deque()]
        self.dev_reads = [[], []]
        self.posted_order = [[], []]

        self.abort_allowed = False

        # Ports under a fault: their outcomes are taken from a set of possible ones
        self.relaxed = [False, False]
        self.maybe_tx = [[], []]
        self.maybe_mem = [[], []]
        self.maybe_msi = [[], []]
        self.maybe_retry = [[], []]
        self.uncertain = [set(), set()]
        self.device_uncertain = [set(), set()]
        self.retry_np = [[], []]
        self.early_p = [[], []]
        self.msi_matched = 0
        self.lenient_answers = 0

        # Measurements
        self.ar_latency = []
        self.rlast_latency = []
        self.rlast_latency_long = []

        env.host.monitor.aw_listeners.append(self._on_aw)
        env.host.monitor.w_listeners.append(self._on_w)
        env.host.monitor.b_listeners.append(self._on_b)
        env.host.monitor.ar_listeners.append(self._on_ar)
        env.host.monitor.r_listeners.append(self._on_r)
        for link in env.links:
            link.tx_listeners.append(lambda record, port=link.port: self._on_tx(port, record))
            link.rx_listeners.append(lambda item, port=link.port: self._on_rx(port, item))
        env.memory.write_listeners.append(self._on_mem_write)
        env.memory.b_listeners.append(self._on_mem_b)
        env.memory.read_listeners.append(self._on_mem_read)
        env.irq.present_listeners.append(self._on_msi_present)

    # -------------------------------------------------------------------------
    # Host writes
    # -------------------------------------------------------------------------
    def _on_aw(self, entry):
        entry["normal"] = list(self.model.port_normal)
        self.aw_pending.append(entry)
        self._pair_writes()

    def _on_w(self, entry):
        self.w_current.append(entry)
        if entry["last"]:
            self.w_bursts.append(self.w_current)
            self.w_current = []
            self._pair_writes()

    def _pair_writes(self):
        while self.aw_pending and self.w_bursts:
            aw = self.aw_pending.popleft()
            beats = self.w_bursts.popleft()
            self.checker.equal(len(beats), aw["len"] + 1, f"host W beats of AW at {aw['addr']:#x}")
            write = self._lenient_model(self.model.host_write, aw.get("normal"), aw["id"], aw["addr"], aw["len"],
                                        aw["size"], aw["burst"], [(beat["data"], beat["strb"]) for beat in beats])
            write.aw_cycle = aw["cycle"]
            write.wlast_cycle = beats[-1]["cycle"]
            write.b_cycle = None
            write.pending_tlps = len(write.tlps)
            write.crs_retries = 0
            write.lenient = self._is_lenient(write)
            self.host_writes.append(write)
            self.b_expect.setdefault(aw["id"], deque()).append(write)
            if write.lenient:
                self._maybe_host_write(write)
            elif write.route == ROUTE_PORT:
                if any(tlp.kind == MWR for tlp in write.tlps):
                    self.pending_host_writes[write.port].append(write)
                for tlp in write.tlps:
                    if tlp.kind == MWR:
                        self.exp_p[write.port].append((tlp, write))
                    else:
                        self.exp_np_write[write.port].append((tlp, write))
                self._match_posted(write.port)

    def _lenient_model(self, function, normal, *arguments):
        """The model's answer for a request, with the port state of its address handshake.

        A write is taken at WLAST, but the port it goes to was up or not when its AW was accepted.
        """
        request = function(*arguments)
        port = request.port
        if port is None or normal is None or normal[port] == self.model.port_normal[port]:
            return request
        saved = self.model.port_normal[port]
        self.model.port_normal[port] = normal[port]
        try:
            return function(*arguments)
        finally:
            self.model.port_normal[port] = saved

    def _is_lenient(self, request):
        """A request to a port under a fault that the test did not yet know to be down may meet the fault.

        One issued once the port is known to be down gets exactly the contained response.
        """
        return request.port is not None and self.relaxed[request.port] and request.route != ROUTE_CONTAINED

    def _on_b(self, entry):
        queue = self.b_expect.get(entry["id"])
        if not self.checker.expect(bool(queue), f"host B for ID {entry['id']} with no write outstanding"):
            return
        write = queue.popleft()
        write.b_cycle = entry["cycle"]
        self.checker.expect(
            entry["cycle"] > write.wlast_cycle, f"{write}: B at {entry['cycle']} not after WLAST {write.wlast_cycle}"
        )
        expected = write.bresp
        if write.lenient:
            allowed = {SLVERR, self.model.contained_write(write.port)}
            if expected is not None:
                allowed.add(expected)
            elif write.route == ROUTE_PORT:
                allowed.add(OKAY)
            self.lenient_answers += 1
            self.checker.expect(entry["resp"] in allowed, f"{write} BRESP {RESP_NAMES[entry['resp']]} on a port "
                                                          f"under a fault, allowed {sorted(allowed)}")
            return
        if expected is None:
            self.checker.expect(False, f"{write}: B before its configuration completion")
            return
        self.checker.equal(RESP_NAMES[entry["resp"]], RESP_NAMES[expected], f"{write} BRESP")

    # -------------------------------------------------------------------------
    # Host reads
    # -------------------------------------------------------------------------
    def _on_ar(self, entry):
        read = self.model.host_read(entry["id"], entry["addr"], entry["len"], entry["size"], entry["burst"])
        read.ar_cycle = entry["cycle"]
        read.beat_index = 0
        read.mrd_done = [False] * len(read.mrds)
        read.last_cpl_cycle = None
        read.last_cpl_beats = 0
        read.crs_retries = 0
        read.final = None
        read.tx_present = None
        read.idle_port = read.route == ROUTE_PORT and self._port_idle(read.port)
        read.lenient = self._is_lenient(read)
        self.host_reads.append(read)
        self.r_expect.setdefault(entry["id"], deque()).append(read)
        if read.lenient:
            if read.route == ROUTE_PORT:
                self.maybe_tx[read.port].extend(read.mrds)
        elif read.route == ROUTE_PORT:
            for index, tlp in enumerate(read.mrds):
                self.exp_np_read[read.port].append((tlp, (read, index)))

    def _port_idle(self, port):
        busy_tags = len(self.tags[port])
        queued = len(self.exp_np_read[port]) + len(self.exp_p[port]) + len(self.exp_np_write[port])
        return busy_tags == 0 and queued == 0 and self.env.links[port].tx_current is None

    def _on_r(self, entry):
        queue = self.r_expect.get(entry["id"])
        if not self.checker.expect(bool(queue), f"host R for ID {entry['id']} with no read outstanding"):
            return
        read = queue[0]
        index = read.beat_index
        if read.lenient:
            self._lenient_beat(read, index, entry)
        else:
            self._exact_beat(read, index, entry, queue)
        read.beat_index += 1
        if entry["last"] or read.beat_index > read.length:
            if queue and queue[0] is read:
                queue.popleft()
            read.done_cycle = entry["cycle"]
            if getattr(read, "expiring", None) and read.port is not None:
                for tag, owner in list(self.tags[read.port].items()):
                    if isinstance(owner["owner"], tuple) and owner["owner"][0] is read:
                        del self.tags[read.port][tag]
            if not read.lenient:
                self._read_latency(read, entry)

    def _exact_beat(self, read, index, entry, queue):
        if read.config is not None and read.route == ROUTE_PORT:
            beats = read.final if read.final is not None else None
            if beats is None:
                self.checker.expect(False, f"{read}: R before its configuration completion")
                queue.popleft()
                return
        else:
            beats = self.model.expected_beats(read)
        lane_set, data, resp = beats[index]
        expiring = getattr(read, "expiring", None)
        if expiring:
            mrd = self.model.read_beat_mrd(read, index)
            if mrd in expiring:
                line = (read.address if index == 0 else (read.address & ~((1 << read.size) - 1))
                        + index * (1 << read.size)) & ~7
                pcie = [(line + lane + read.offset) % (1 << 64) for lane in lane_set]
                if not all(address in expiring[mrd] for address in pcie):
                    data, resp = None, SLVERR
        self.checker.equal(RESP_NAMES[entry["resp"]], RESP_NAMES[resp], f"{read} beat {index} RRESP")
        self.checker.equal(entry["last"], int(index == read.length), f"{read} beat {index} RLAST")
        if data is not None and entry["resp"] == resp:
            seen = entry["data"].to_bytes(8, "little")
            for lane in lane_set:
                if seen[lane] != data[lane]:
                    self.checker.expect(
                        False,
                        f"{read} beat {index} lane {lane}: data {seen[lane]:#04x} instead of {data[lane]:#04x} "
                        f"(beat {seen.hex()} expected {data.hex()})",
                    )
                    break
            else:
                self.checker.count += 1
        if read.route == ROUTE_PORT and read.config is None:
            self._check_read_fence(read, index, entry)

    def _lenient_beat(self, read, index, entry):
        """A beat of a read to a port under a fault: the model's answer, SLVERR or the contained response."""
        self.checker.equal(entry["last"], int(index == read.length), f"{read} beat {index} RLAST")
        self.lenient_answers += 1
        resp = entry["resp"]
        if resp == SLVERR:
            self.checker.count += 1
            return
        if not self.checker.expect(resp == OKAY, f"{read} beat {index}: {RESP_NAMES[resp]} on a port under a fault"):
            return
        lane_set, data, model_resp = self.model.expected_beats(read)[index]
        seen = entry["data"].to_bytes(8, "little")
        if read.config is not None:
            self.checker.count += 1
            return
        if all(seen[lane] == 0xFF for lane in lane_set) and self.model.port(read.port).resp_ones:
            self.checker.count += 1
            return
        if data is None or model_resp != OKAY:
            self.checker.expect(False, f"{read} beat {index}: OKAY where the model gives "
                                       f"{RESP_NAMES[model_resp]} and the port is not answering all-ones")
            return
        offset = getattr(read, "offset", None)
        line = read.address if index == 0 else (read.address & ~((1 << read.size) - 1)) + index * (1 << read.size)
        line &= ~7
        for lane in lane_set:
            if offset is not None and ((line + lane + offset) % (1 << 64)) in self.device_uncertain[read.port]:
                continue
            if seen[lane] != data[lane]:
                self.checker.expect(False, f"{read} beat {index} lane {lane}: data {seen[lane]:#04x} instead of "
                                           f"{data[lane]:#04x} on a port under a fault")
                return
        self.checker.count += 1

    def _read_latency(self, read, entry):
        if read.route != ROUTE_PORT or read.last_cpl_cycle is None or not read.idle_port:
            return
        latency = entry["present"] - read.last_cpl_cycle
        if read.length <= 1 and read.last_cpl_beats <= 1:
            self.rlast_latency.append(latency)
        else:
            self.rlast_latency_long.append((read.length + 1, latency))

    def _check_read_fence(self, read, index, entry):
        mrd = self.model.read_beat_mrd(read, index)
        if mrd is None or not hasattr(read, "cpl_stamps"):
            return
        stamp = read.cpl_stamps.get(mrd)
        if stamp is None:
            return
        write = self._fence_write(read.port, stamp)
        if write is not None:
            self.checker.expect(
                write.b_cycle is not None and write.b_cycle < entry["present"],
                f"{read} beat {index} presented at {entry['present']} before BRESP of earlier device write "
                f"{write} (B at {write.b_cycle})",
            )

    def _fence_write(self, port, stamp, function=None):
        """The last memory write among the first stamp posted TLPs of a port, or of one requester function.

        BRESPs of one port come in AW order and AWs in arrival order (checked at the memory port), so this
        write's BRESP is the last of all those before the stamp.
        """
        if stamp == 0:
            return None
        last, by_function = self.fence_marks[port][stamp - 1]
        return last if function is None else by_function.get(function)

    # -------------------------------------------------------------------------
    # TLPs sent by the block
    # -------------------------------------------------------------------------
    def _on_tx(self, port, record):
        tlp = record.tlp
        kind = kind_of(tlp)
        self.tx_count[port] += 1
        if self.relaxed[port]:
            self._match_maybe_tx(port, tlp)
            return
        if kind == MWR:
            self.seen_p[port].append(record)
            self._match_posted(port)
        elif kind in (MRD, CFGRD0, CFGRD1):
            self._match_np(port, record, self.exp_np_read[port])
        elif kind in (CFGWR0, CFGWR1):
            self._match_np(port, record, self.exp_np_write[port])
        elif kind in (CPL, CPLD):
            self._match_cpl(port, record)
        else:
            self.checker.expect(False, f"port {port}: unexpected TLP kind {kind} sent: {tlp!r}")

    def _match_maybe_tx(self, port, tlp):
        """A TLP sent by a port under a fault must be one that the model allows, each at most once."""
        for index, expected in enumerate(self.maybe_tx[port]):
            if not expected.differences(tlp):
                del self.maybe_tx[port][index]
                self.checker.count += 1
                if expected.kind in (CFGRD0, CFGRD1, CFGWR0, CFGWR1):
                    self.maybe_retry[port].append([expected, self.model.port(port).crs_retry])
                return
        # A configuration request sent again after a CRS completion, which is not tracked under a fault
        for entry in self.maybe_retry[port]:
            if entry[1] > 0 and not entry[0].differences(tlp):
                entry[1] -= 1
                self.checker.count += 1
                return
        if kind_of(tlp) == MWR and self.aw_pending:
            # Sent ahead of its burst's WLAST: matched when the burst is taken
            self.early_p[port].append(tlp)
            address = int(tlp.address)
            self.device_uncertain[port].update(range(address, address + len(tlp.data)))
            return
        near = [f"{expected}: {'; '.join(expected.differences(tlp))}" for expected in self.maybe_tx[port]
                if expected.kind == kind_of(tlp) and expected.tag in (None, int(tlp.tag))][:3]
        self.checker.expect(False, f"port {port} under a fault sent a TLP that no request explains: "
                                   f"{kind_of(tlp)} tag {int(tlp.tag)}; nearest {near}")

    def _match_posted(self, port):
        while self.seen_p[port] and self.exp_p[port]:
            record = self.seen_p[port].popleft()
            expected, write = self.exp_p[port].popleft()
            diffs = expected.differences(record.tlp)
            self.checker.expect(not diffs, f"port {port} MemWr of {write}: {'; '.join(diffs)} ({expected})")
            write.pending_tlps -= 1

    def _match_np(self, port, record, queue):
        tlp = record.tlp
        for index, (expected, owner) in enumerate(self.retry_np[port]):
            if not expected.differences(tlp):
                del self.retry_np[port][index]
                break
        else:
            if not self.checker.expect(bool(queue), f"port {port}: NP TLP not expected: {tlp!r}"):
                return
            expected, owner = queue.popleft()
        diffs = expected.differences(tlp)
        self.checker.expect(not diffs, f"port {port} {expected.kind}: {'; '.join(diffs)} ({expected})")
        tag = int(tlp.tag)
        self.checker.expect(0 <= tag < 32, f"port {port}: tag {tag} out of range")
        self.checker.expect(tag not in self.tags[port], f"port {port}: tag {tag} reused while in flight")
        self.checker.expect(len(self.tags[port]) < 16, f"port {port}: more than 16 requests in flight")
        self.tags[port][tag] = {"owner": owner, "expected": expected, "record": record, "received": 0}
        if isinstance(owner, tuple):
            read, index = owner
            if index == 0 and read.tx_present is None:
                read.tx_present = record.present_cycle
                if read.idle_port:
                    self.ar_latency.append(record.present_cycle - read.ar_cycle)

    def _match_cpl(self, port, record):
        queue = self.exp_cpl[port]
        tlp = record.tlp
        if not self.checker.expect(bool(queue), f"port {port}: completion not expected: {tlp!r}"):
            return
        request = queue[0]
        expected = request.completions[len(request.sent)]
        if int(tlp.status) == CA and expected.status == SC and request.abort_allowed:
            remaining = expected.byte_count
            abort = self.model.abort_completion(port, request.tlp, remaining)
            diffs = abort.differences(tlp)
            request.aborted = True
        else:
            diffs = expected.differences(tlp)
        self.checker.expect(not diffs, f"port {port} completion {len(request.sent)} of device read at "
                                       f"{int(request.tlp.address):#x} attr {int(request.tlp.attr)}: "
                                       f"{'; '.join(diffs)} ({expected})")
        request.sent.append(record)
        if len(request.sent) == 1:
            self._check_completion_fence(port, request, record)
        if request.aborted or len(request.sent) == len(request.completions):
            queue.popleft()

    def _check_completion_fence(self, port, request, record):
        """Host writes answered before the device read arrived must be sent before its completion."""
        ro = bool(int(request.tlp.attr) & 2) and self.model.port(port).ro_en
        if ro:
            return
        pending = self.pending_host_writes[port]
        pending[:] = [write for write in pending if write.pending_tlps > 0]
        for write in pending:
            if write.b_cycle is None:
                continue
            if write.b_cycle < request.eop_cycle:
                self.checker.expect(
                    write.pending_tlps == 0,
                    f"port {port}: completion of device read at {int(request.tlp.address):#x} sent before "
                    f"the MemWr of earlier {write}",
                )

    # -------------------------------------------------------------------------
    # TLPs received by the block
    # -------------------------------------------------------------------------
    def _on_rx(self, port, item):
        tlp = item.tlp
        if item.dropped:
            return
        if self.relaxed[port]:
            self._maybe_rx(port, item)
            return
        if isinstance(tlp, MessageTlp):
            self.posted_order[port].append(("msg", item))
            return
        if is_cpl(tlp):
            self._rx_completion(port, item)
        elif is_mwr(tlp):
            if item.header != bytes(tlp.pack_header()) or getattr(item, "malformed", False):
                return
            write = self.model.device_write(port, tlp, self.memory_mirror)
            write.rx_cycle = item.eop_cycle
            write.b_cycle = None
            write.item = item
            if write.kind in ("poison", "unsupported"):
                return
            self._log_posted(port, write)
            if write.kind == "mem":
                self.dev_writes[port].append(write)
            elif write.kind == "msi":
                write.present = None
                self.msi_expect[port].append(write)
        elif is_mrd(tlp):
            completions = self.model.device_read_completions(port, tlp, self.memory_mirror)
            request = DeviceRead(port, tlp, completions, item.eop_cycle)
            request.stamp = len(self.dev_write_log[port])
            request.ido_function = None
            if self.model.port(port).ido_en and int(tlp.attr) & ATTR_IDO:
                request.ido_function = int(tlp.requester_id) & 7
            request.abort_allowed = self.abort_allowed
            request.lines = set()
            start = int(tlp.address)
            if completions and completions[0].status == SC and not (int(tlp.length) == 1 and int(tlp.first_be) == 0):
                request.lines = set(range(start & ~31, start + 4 * int(tlp.length), 32))
            tlp.board_request = request
            self.dev_reads[port].append(request)
            self.unissued_reads[port].append(request)
            self.exp_cpl[port].append(request)

    def _log_posted(self, port, write):
        log = self.dev_write_log[port]
        write.index = len(log)
        write.previous_msi = self.last_msi[port]
        log.append(write)
        last, by_function = self.fence_marks[port][-1] if self.fence_marks[port] else (None, {})
        if write.kind == "mem":
            last = write
            by_function = dict(by_function)
            by_function[int(write.tlp.requester_id) & 7] = write
        elif write.kind == "msi":
            self.last_msi[port] = write
        self.fence_marks[port].append((last, by_function))

    def _rx_completion(self, port, item):
        tlp = item.tlp
        entry = self.tags[port].get(int(tlp.tag))
        if entry is None or getattr(item, "unexpected", False) or getattr(item, "malformed", False):
            return
        owner = entry["owner"]
        status = int(tlp.status)
        if isinstance(owner, tuple):
            read, index = owner
            if not hasattr(read, "cpl_stamps"):
                read.cpl_stamps = {}
            config = self.model.port(port)
            ro = bool(int(tlp.attr) & ATTR_RO) and config.ro_en
            ido = bool(int(tlp.attr) & ATTR_IDO) and config.ido_en
            if not ro and not ido and index not in read.cpl_stamps:
                read.cpl_stamps[index] = len(self.dev_write_log[port])
            if read.config is not None:
                self._config_read_completion(port, read, tlp, status)
                return
            if tlp.ep or status != SC:
                read.failed.add(index)
                self.tags[port].pop(int(tlp.tag), None)
                return
            payload_bytes = 4 * int(tlp.length) - (int(tlp.lower_address) & 3)
            if entry.get("expiring"):
                start, stop = read.mrd_ranges[index]
                first = (stop - int(tlp.byte_count)) if int(tlp.byte_count) <= stop - start else start
                read.expiring[index].update(range(first, min(stop, first + payload_bytes)))
                return
            if int(tlp.byte_count) <= payload_bytes:
                self.tags[port].pop(int(tlp.tag), None)
                read.mrd_done[index] = True
                read.last_cpl_cycle = item.eop_cycle
                read.last_cpl_beats = (len(tlp.data) + 15) // 16
        else:
            write = owner
            if status == CRS and write.crs_retries < self.model.port(port).crs_retry:
                write.crs_retries += 1
                self.retry_np[port].append((entry["expected"], write))
            else:
                write.bresp = self.model.cfg_write_response(UR if status == CRS else status)
            self.tags[port].pop(int(tlp.tag), None)

    def _config_read_completion(self, port, read, tlp, status):
        self.tags[port].pop(int(tlp.tag), None)
        if status == CRS and not self.model.crs_visible(read) and read.crs_retries < self.model.port(port).crs_retry:
            read.crs_retries += 1
            self.retry_np[port].append((read.mrds[0], (read, 0)))
            return
        dword = int.from_bytes(bytes(tlp.data[:4]), "little") if tlp.data else 0
        if tlp.ep:
            status = CA
        read.final = self.model.cfg_read_beats(read, status, dword, crs_final=True)

    # -------------------------------------------------------------------------
    # Memory port and interrupts
    # -------------------------------------------------------------------------
    def _on_mem_write(self, record):
        port = record.awid
        if not self.checker.expect(port in (0, 1), f"memory AWID {port} is not a port number"):
            return
        if self.relaxed[port]:
            self._match_maybe_mem(port, record)
            return
        queue = self.dev_writes[port]
        if not self.checker.expect(bool(queue), f"memory write {record} with no device write expected"):
            return
        write = queue.popleft()
        write.memory = record
        record.device_write = write
        self.checker.equal(record.address, write.awaddr, f"{write} AWADDR")
        self.checker.equal(record.length, write.awlen, f"{write} AWLEN")
        self.checker.equal(record.size, 5, f"{write} AWSIZE")
        if len(record.beats) == len(write.strobes):
            for index, ((data, strobe), (exp_strobe, exp_data)) in enumerate(
                zip(record.beats, zip(write.strobes, write.data))
            ):
                self.checker.equal(strobe, exp_strobe, f"{write} beat {index} WSTRB")
                mask = 0
                for lane in range(32):
                    if (exp_strobe >> lane) & 1:
                        mask |= 0xFF << (8 * lane)
                if (data & mask) != (exp_data & mask):
                    self.checker.expect(False, f"{write} beat {index} WDATA differs")

    def _match_maybe_mem(self, port, record):
        """A memory write of a port under a fault: one of its possible writes, in order, with its data."""
        queue = self.maybe_mem[port]
        for index, write in enumerate(queue):
            if write.awaddr != record.address or write.awlen != record.length:
                continue
            if len(record.beats) != len(write.strobes):
                continue
            # Beats presented after the containment carry no strobe
            kept = 0
            while kept < len(record.beats) and record.beats[kept][1] == write.strobes[kept]:
                kept += 1
            if any(strobe for _, strobe in record.beats[kept:]):
                continue
            if not self._same_data(record, write):
                continue
            del queue[:index + 1]
            for address, byte in record.byte_writes():
                self.memory_mirror.write(address, bytes([byte]))
            self.checker.count += 1
            return
        empty = all(strobe == 0 for _, strobe in record.beats)
        self.checker.expect(empty, f"memory write {record} of port {port} under a fault that no device write explains")

    @staticmethod
    def _same_data(record, write):
        for (data, strobe), exp_data in zip(record.beats, write.data):
            mask = 0
            for lane in range(32):
                if (strobe >> lane) & 1:
                    mask |= 0xFF << (8 * lane)
            if (data & mask) != (exp_data & mask):
                return False
        return True

    def _on_mem_b(self, record):
        write = getattr(record, "device_write", None)
        if write is not None:
            write.b_cycle = record.b_cycle

    def _on_mem_read(self, record):
        """Each memory read belongs to the oldest device read that still needs its first line."""
        port = 0 if record.arid < 16 else 1
        if self.relaxed[port]:
            return
        present = getattr(record, "present", record.ar_cycle)
        pending = self.unissued_reads[port]
        for request in pending:
            if record.address not in request.lines:
                continue
            request.lines -= set(range(record.address, record.address + 32 * (record.length + 1), 32))
            if not request.lines:
                pending.remove(request)
            if getattr(request, "issued", False):
                return
            request.issued = True
            write = self._fence_write(port, request.stamp, request.ido_function)
            if write is not None:
                self.checker.expect(
                    write.b_cycle is not None and write.b_cycle < present,
                    f"device read at {int(request.tlp.address):#x} issued at {present} before BRESP of earlier "
                    f"{write} (B at {write.b_cycle})",
                )
            return
        self.checker.expect(False, f"memory read {record} of port {port} that no device read explains")

    def _on_msi_present(self, cycle, key):
        port = key[0]
        if port in (0, 1) and self.relaxed[port]:
            for index, write in enumerate(self.maybe_msi[port]):
                if write.msi == key:
                    del self.maybe_msi[port][:index + 1]
                    self.msi_matched += 1
                    self.checker.count += 1
                    return
            self.checker.expect(False, f"MSI {key} of port {port} under a fault that no device write explains")
            return
        queue = self.msi_expect[port] if port in (0, 1) else None
        if not self.checker.expect(bool(queue), f"MSI {key} with no MSI expected"):
            return
        write = queue.popleft()
        self.msi_matched += 1
        self.checker.equal(key, write.msi, "MSI fields")
        write.present = cycle
        earlier = self._fence_write(port, write.index)
        if earlier is not None:
            self.checker.expect(
                earlier.b_cycle is not None and earlier.b_cycle < cycle,
                f"MSI {key} presented at {cycle} before BRESP of earlier {earlier} (B at {earlier.b_cycle})",
            )
        if write.previous_msi is not None:
            self.checker.expect(write.previous_msi.present is not None, f"MSI {key} passed an earlier MSI")

    # -------------------------------------------------------------------------
    # Ports under a fault
    # -------------------------------------------------------------------------
    def _maybe_host_write(self, write):
        if write.route != ROUTE_PORT:
            return
        port = write.port
        for tlp in write.tlps:
            if tlp.kind == MWR:
                self._device_bytes_uncertain(port, tlp)
                early = next((index for index, seen in enumerate(self.early_p[port]) if not tlp.differences(seen)),
                             None)
                if early is not None:
                    del self.early_p[port][early]
                    self.checker.count += 1
                    continue
            self.maybe_tx[port].append(tlp)

    def _device_bytes_uncertain(self, port, tlp):
        for index in range(len(tlp.data)):
            if tlp.data_mask is None or tlp.data_mask[index]:
                self.device_uncertain[port].add(tlp.address + index)

    def _maybe_rx(self, port, item):
        tlp = item.tlp
        if isinstance(tlp, MessageTlp) or is_cpl(tlp):
            return
        if is_mwr(tlp):
            if item.header != bytes(tlp.pack_header()) or getattr(item, "malformed", False):
                return
            write = self.model.device_write(port, tlp, _Discard())
            if write.kind == "mem":
                self._add_maybe_write(port, write)
            elif write.kind == "msi":
                self.maybe_msi[port].append(write)
        elif is_mrd(tlp):
            if getattr(item, "malformed", False):
                return
            for cpl in self.model.device_read_completions(port, tlp, self.memory_mirror):
                self._mask_uncertain(port, cpl, tlp)
                self.maybe_tx[port].append(cpl)

    def _add_maybe_write(self, port, write):
        self.maybe_mem[port].append(write)
        for beat, strobe in enumerate(write.strobes):
            for lane in range(32):
                if (strobe >> lane) & 1:
                    self.uncertain[port].add(write.awaddr + 32 * beat + lane)

    def _mask_uncertain(self, port, cpl, tlp):
        """Completion data is not compared where a write under a fault may or may not have landed."""
        if cpl.data is None or not self.uncertain[port]:
            return
        start = int(tlp.address)
        if any(start + index in self.uncertain[port] for index in range(4 * int(tlp.length))):
            cpl.data_mask = [False] * len(cpl.data)

    def fail_request(self, port, tag):
        """A request whose completion will never come: its host answer is the completion timeout's."""
        entry = self.tags[port].get(tag)
        if entry is None:
            return False
        owner = entry["owner"]
        if isinstance(owner, tuple):
            read, index = owner
            if read.config is not None:
                read.final = [(read.beats[0][0], None, SLVERR)]
                self.tags[port].pop(tag)
            else:
                # Lines released before the expiry keep their data
                if not hasattr(read, "expiring"):
                    read.expiring = {}
                read.expiring[index] = set()
                entry["expiring"] = True
        else:
            owner.bresp = SLVERR
            self.tags[port].pop(tag)
        return True

    def relax(self, port):
        """From now on every outcome of port may also be the one a fault gives."""
        if self.relaxed[port]:
            return
        self.relaxed[port] = True
        for queue in list(self.b_expect.values()) + list(self.r_expect.values()):
            for request in queue:
                if request.port == port and request.route != ROUTE_CONTAINED:
                    request.lenient = True
        for expected, _ in self.exp_p[port]:
            self.maybe_tx[port].append(expected)
            self._device_bytes_uncertain(port, expected)
        # MemWr TLPs sent ahead of their burst's WLAST
        for record in self.seen_p[port]:
            address = int(record.tlp.address)
            self.device_uncertain[port].update(range(address, address + len(record.tlp.data)))
        for queue in (self.exp_np_read[port], self.exp_np_write[port], self.retry_np[port]):
            self.maybe_tx[port].extend(expected for expected, _ in queue)
        for request in self.exp_cpl[port]:
            self.maybe_tx[port].extend(request.completions[len(request.sent):])
        for write in self.dev_writes[port]:
            self._add_maybe_write(port, write)

        # A configuration request in flight can still draw a CRS completion and be sent again
        for entry in self.tags[port].values():
            if entry["expected"].kind in (CFGRD0, CFGRD1, CFGWR0, CFGWR1):
                self.maybe_retry[port].append([entry["expected"], self.model.port(port).crs_retry])

        self.maybe_msi[port].extend(self.msi_expect[port])
        for queue in (self.exp_p[port], self.exp_np_read[port], self.exp_np_write[port], self.exp_cpl[port],
                      self.seen_p[port], self.dev_writes[port], self.msi_expect[port]):
            queue.clear()
        self.retry_np[port] = []
        self.tags[port] = {}

    def unrelax(self, port, endpoint_regions):
        """Back to exact checks once the port is quiet: bytes a fault left open are taken from the far ends.

        endpoint_regions: list of (pcie base, bytearray) of the device memory behind the port.
        """
        seen = self.env.memory.memory
        for address in self.uncertain[port]:
            self.memory_mirror.write(address, seen.read(address, 1))
        memory = self.model.device_memory[port]
        for address in self.device_uncertain[port]:
            for base, region in endpoint_regions:
                if base <= address < base + len(region):
                    memory.bytes[address] = region[address - base]
                    break
        self.checker.expect(not self.early_p[port], f"port {port} sent MemWr TLPs that no host write explains: "
                                                   f"{self.early_p[port][:3]}")
        self.early_p[port] = []
        self.uncertain[port] = set()
        self.device_uncertain[port] = set()
        self.maybe_tx[port] = []
        self.maybe_mem[port] = []
        self.maybe_msi[port] = []
        self.maybe_retry[port] = []
        self.dev_write_log[port] = []
        self.fence_marks[port] = []
        self.last_msi[port] = None
        self.unissued_reads[port] = []
        self.pending_host_writes[port] = []
        self.relaxed[port] = False

    def reset_all(self):
        """rst_n abandons every outstanding transaction on both sides."""
        for port in range(2):
            self.relax(port)
        self.b_expect = {}
        self.r_expect = {}
        # Bursts cut by the reset never pair, so the TLPs they sent are left unexplained
        self.early_p = [[], []]
        self.aw_pending.clear()
        self.w_bursts.clear()
        self.w_current = []
        self.msi_matched = len(self.env.irq.messages)

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    def final(self):
        check = self.checker
        for port in range(2):
            check.expect(not self.exp_p[port], f"port {port}: MemWr never sent: {list(self.exp_p[port])[:3]}")
            check.expect(not self.seen_p[port], f"port {port}: MemWr sent but not expected: "
                                                f"{[r.tlp for r in list(self.seen_p[port])[:3]]}")
            check.expect(not self.exp_np_read[port], f"port {port}: reads never sent: "
                                                     f"{list(self.exp_np_read[port])[:3]}")
            check.expect(not self.exp_np_write[port], f"port {port}: CfgWr never sent")
            check.expect(not self.exp_cpl[port], f"port {port}: device reads not completed: "
                                                 f"{[int(r.tlp.address) for r in self.exp_cpl[port]][:3]}")
            check.expect(not self.dev_writes[port], f"port {port}: device writes never reached memory: "
                                                    f"{list(self.dev_writes[port])[:3]}")
            check.expect(not self.msi_expect[port], f"port {port}: MSI never raised")
        for awid, queue in self.b_expect.items():
            check.expect(not queue, f"host writes with ID {awid} never answered: {list(queue)[:3]}")
        for arid, queue in self.r_expect.items():
            check.expect(not queue, f"host reads with ID {arid} never answered: {list(queue)[:3]}")
        check.equal(len(self.env.irq.messages), self.msi_matched, "MSI count")
        self.check_memory()

    def check_memory(self):
        expected = self.memory_mirror
        for number, page in expected.pages.items():
            seen = self.env.memory.memory.read(number * 4096, 4096)
            if seen != bytes(page):
                offset = next(index for index in range(4096) if seen[index] != page[index])
                self.checker.expect(
                    False, f"memory at {number * 4096 + offset:#x}: {seen[offset]:#04x} instead of {page[offset]:#04x}"
                )
            else:
                self.checker.count += 1
