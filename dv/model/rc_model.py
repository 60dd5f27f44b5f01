# =============================================================================
# rc_model.py
# Transaction-level reference model of the root complex
# =============================================================================

from .config import RegisterModel
from .tlp_expect import (
    CA, CFGRD0, CFGRD1, CFGWR0, CFGWR1, CPL, CPLD, CRS, MRD, MWR, SC, UR, ExpTlp,
)

OKAY, SLVERR, DECERR = 0, 2, 3
INCR = 1
HOST_BYTES = 8
MEM_BYTES = 32
ADDR_40 = 1 << 40

# Request Type fields
TYPE_MEM = 0x00
TYPE_MEM_LOCKED = 0x01
TYPE_FETCH_ADD = 0x0C
TYPE_SWAP = 0x0D
TYPE_CAS = 0x0E

# Host request routes
ROUTE_PORT = "port"
ROUTE_DECERR = "decerr"
ROUTE_SLVERR = "slverr"
ROUTE_UNROUTED = "unrouted"
ROUTE_CONTAINED = "contained"


def beat_address(address, size, index):
    step = 1 << size
    return address if index == 0 else (address & ~(step - 1)) + index * step


def beat_lanes(address, size, index):
    """Byte lanes of the host bus that beat index of a burst carries."""
    start = beat_address(address, size, index)
    end = (start & ~((1 << size) - 1)) + (1 << size)
    return [lane for lane in range(HOST_BYTES) if start % HOST_BYTES <= lane < start % HOST_BYTES + (end - start)]


def axi_bursts(address, length_bytes, size, max_len=256):
    """Bursts as the host master forms them: split at 4 KB and 256 beats."""
    step = 1 << size
    cycles = (length_bytes + (address % step) + step - 1) // step
    bursts = []
    current = address
    index = 0
    offset = 0
    while index < cycles:
        count = min(cycles - index, max_len)
        count = (min(count * step, 0x1000 - (current & 0xFFF)) + step - 1) // step
        first = current
        end = (first & ~(step - 1)) + count * step
        take = min(end - first, length_bytes - offset)
        bursts.append((first, count - 1, offset, take))
        offset += take
        current = end
        index += count
    return bursts


def dw_enables(byte_map):
    """DW address to 4-bit enables from a byte address map."""
    enables = {}
    for address in byte_map:
        enables[address >> 2] = enables.get(address >> 2, 0) | (1 << (address & 3))
    return enables


def split_memwr(byte_map, mps):
    """MemWr TLP DW runs of the write rule in section 4.2 (keys are PCIe addresses)."""
    enables = dw_enables(byte_map)
    dws = sorted(enables)
    tlps = []
    index = 0
    while index < len(dws):
        run = [dws[index]]
        index += 1
        while index < len(dws):
            nxt = dws[index]
            if nxt != run[-1] + 1:
                break
            candidate = run + [nxt]
            if any(enables[dw] != 0xF for dw in candidate[1:-1]):
                break
            qword_pair = len(candidate) == 2 and (candidate[0] * 4) % 8 == 0
            contiguous = enables[candidate[0]] in (0xF, 0xE, 0xC, 0x8) and enables[candidate[-1]] in (0xF, 0x7, 0x3, 0x1)
            if not (qword_pair or contiguous):
                break
            if (candidate[0] * 4) // mps != (nxt * 4) // mps:
                break
            run = candidate
            index += 1
        tlps.append(run)
    return tlps, enables


def mrd_split(start, end, mrrs):
    """Byte ranges of MRds for [start, end), split at MRRS-aligned addresses."""
    pieces = []
    current = start
    while current < end:
        boundary = (current // mrrs + 1) * mrrs
        stop = min(end, boundary)
        pieces.append((current, stop))
        current = stop
    return pieces


def range_enables(start, end):
    first_dw = start >> 2
    last_dw = (end - 1) >> 2
    length = last_dw - first_dw + 1
    first_be = (0xF << (start & 3)) & 0xF
    last_be = 0xF >> (3 - ((end - 1) & 3))
    if length == 1:
        return first_dw * 4, 1, first_be & last_be, 0
    return first_dw * 4, length, first_be, last_be


class HostWrite:
    def __init__(self, awid, address, length, size, burst, beats):
        self.awid = awid
        self.address = address
        self.length = length
        self.size = size
        self.burst = burst
        self.beats = beats
        self.route = None
        self.port = None
        self.tlps = []
        self.bresp = None
        self.config = None

    def __repr__(self):
        return f"HostWrite(id={self.awid}, addr={self.address:#x}, len={self.length}, route={self.route})"


class HostRead:
    def __init__(self, arid, address, length, size, burst):
        self.arid = arid
        self.address = address
        self.length = length
        self.size = size
        self.burst = burst
        self.route = None
        self.port = None
        self.mrds = []
        self.mrd_ranges = []
        self.failed = set()
        self.beats = []
        self.config = None

    def __repr__(self):
        return f"HostRead(id={self.arid}, addr={self.address:#x}, len={self.length}, route={self.route})"


class DeviceWrite:
    def __init__(self, port, kind):
        self.port = port
        self.kind = kind
        self.address = None
        self.awaddr = None
        self.awlen = None
        self.strobes = []
        self.data = []
        self.msi = None
        self.tlp = None
        self.rx_cycle = None
        self.memory = None

    def __repr__(self):
        return f"DeviceWrite(port={self.port}, {self.kind}, addr={self.address})"


class RcModel:
    def __init__(self):
        self.regs = RegisterModel()
        self.device_memory = [DeviceMemory(), DeviceMemory()]
        self.port_normal = [False, False]

    @property
    def glob(self):
        return self.regs.glob

    def port(self, number):
        return self.regs.ports[number]

    # -------------------------------------------------------------------------
    # Host port decode (section 4.1)
    # -------------------------------------------------------------------------
    def decode(self, address, burst):
        if burst != INCR:
            return ROUTE_SLVERR, None, None
        if self.glob.ecam_hit(address):
            return "ecam", None, None
        for number in range(2):
            for window in self.port(number).windows:
                if window.hit(address):
                    return ROUTE_PORT, number, window
        return ROUTE_DECERR, None, None

    def ecam_route(self, address):
        bus = (address >> 20) & 0xFF
        device = (address >> 15) & 0x1F
        for number in range(2):
            config = self.port(number)
            if config.sec_bus != 0 and bus == config.sec_bus:
                return (number, 0) if device == 0 else (None, None)
        for number in range(2):
            config = self.port(number)
            if config.sec_bus < bus <= config.sub_bus:
                return number, 1
        return None, None

    def contained_read(self, number):
        return (OKAY, True) if self.port(number).resp_ones else (SLVERR, False)

    def contained_write(self, number):
        return OKAY if self.port(number).resp_ones else SLVERR

    # -------------------------------------------------------------------------
    # Host writes (sections 4.2 and 4.4)
    # -------------------------------------------------------------------------
    def host_write(self, awid, address, length, size, burst, beats):
        """beats: list of (data int, strobe int) as seen on W."""
        write = HostWrite(awid, address, length, size, burst, beats)
        route, number, window = self.decode(address, burst)
        if route == "ecam":
            self._ecam_write(write)
            return write
        write.route = route
        if route == ROUTE_SLVERR:
            write.bresp = SLVERR
            return write
        if route == ROUTE_DECERR:
            write.bresp = DECERR
            return write
        write.port = number
        if not self.port_normal[number]:
            write.route = ROUTE_CONTAINED
            write.bresp = self.contained_write(number)
            return write
        config = self.port(number)
        byte_map = {}
        for index, (data, strobe) in enumerate(beats):
            line = beat_address(address, size, index) & ~(HOST_BYTES - 1)
            for lane in range(HOST_BYTES):
                if (strobe >> lane) & 1:
                    pcie = (line + lane + window.offset) % (1 << 64)
                    byte_map[pcie] = (data >> (8 * lane)) & 0xFF
        runs, enables = split_memwr(byte_map, config.mps)
        for run in runs:
            payload = bytearray()
            mask = []
            for dw in run:
                for byte in range(4):
                    pcie = dw * 4 + byte
                    payload.append(byte_map.get(pcie, 0))
                    mask.append(pcie in byte_map)
            start = run[0] * 4
            write.tlps.append(
                ExpTlp(
                    MWR, four_dw=start >= (1 << 32), requester_id=config.req_id, tag=0, address=start,
                    length=len(run), first_be=enables[run[0]], last_be=enables[run[-1]] if len(run) > 1 else 0,
                    data=bytes(payload), data_mask=mask,
                )
            )
        self.device_memory[number].apply(byte_map)
        write.bresp = OKAY
        return write

    def _ecam_write(self, write):
        if write.length != 0 or write.size > 2:
            write.route = ROUTE_SLVERR
            write.bresp = SLVERR
            return
        number, config_type = self.ecam_route(write.address)
        if number is None:
            write.route = ROUTE_UNROUTED
            write.bresp = OKAY
            return
        write.port = number
        if not self.port_normal[number]:
            write.route = ROUTE_CONTAINED
            write.bresp = self.contained_write(number)
            return
        write.route = ROUTE_PORT
        config = self.port(number)
        data, strobe = write.beats[0]
        lane = write.address & 4
        enables = (strobe >> lane) & 0xF
        if enables == 0:
            write.bresp = OKAY
            return
        dword = (data >> (8 * lane)) & 0xFFFFFFFF
        write.config = {"address": write.address, "enables": enables, "data": dword}
        write.tlps.append(
            ExpTlp(
                CFGWR0 if config_type == 0 else CFGWR1, requester_id=config.req_id,
                completer_id=(write.address >> 12) & 0xFFFF, address=write.address & 0xFFC, length=1,
                first_be=enables, last_be=0, data=dword.to_bytes(4, "little"),
                data_mask=[bool((enables >> byte) & 1) for byte in range(4)],
            )
        )
        write.bresp = None

    def cfg_write_response(self, status):
        return SLVERR if status == CA else OKAY

    # -------------------------------------------------------------------------
    # Host reads (sections 4.3 and 4.4)
    # -------------------------------------------------------------------------
    def host_read(self, arid, address, length, size, burst):
        read = HostRead(arid, address, length, size, burst)
        lanes = [beat_lanes(address, size, index) for index in range(length + 1)]
        route, number, window = self.decode(address, burst)
        if route == "ecam":
            self._ecam_read(read, lanes)
            return read
        read.route = route
        if route in (ROUTE_SLVERR, ROUTE_DECERR):
            resp = SLVERR if route == ROUTE_SLVERR else DECERR
            read.beats = [(lane_set, None, resp) for lane_set in lanes]
            return read
        read.port = number
        if not self.port_normal[number]:
            read.route = ROUTE_CONTAINED
            resp, ones = self.contained_read(number)
            read.beats = [(lane_set, b"\xFF" * HOST_BYTES if ones else None, resp) for lane_set in lanes]
            return read
        config = self.port(number)
        step = 1 << size
        end = (address & ~(step - 1)) + (length + 1) * step
        pcie_start = (address + window.offset) % (1 << 64)
        pcie_end = pcie_start + (end - address)
        for start, stop in mrd_split(pcie_start, pcie_end, config.mrrs):
            dw_address, dwords, first_be, last_be = range_enables(start, stop)
            read.mrds.append(
                ExpTlp(
                    MRD, four_dw=dw_address >= (1 << 32), requester_id=config.req_id, address=dw_address,
                    length=dwords, first_be=first_be, last_be=last_be,
                )
            )
            read.mrd_ranges.append((start, stop))
        memory = self.device_memory[number]
        for index, lane_set in enumerate(lanes):
            line = beat_address(address, size, index) & ~(HOST_BYTES - 1)
            data = bytearray(HOST_BYTES)
            for lane in lane_set:
                data[lane] = memory.read_byte((line + lane + window.offset) % (1 << 64))
            read.beats.append((lane_set, bytes(data), OKAY))
        read.offset = window.offset
        return read

    def read_beat_mrd(self, read, index):
        """Index of the MRd that carries beat index of a read."""
        line = beat_address(read.address, read.size, index)
        pcie = (line + read.offset) % (1 << 64)
        for number, (start, stop) in enumerate(read.mrd_ranges):
            if start <= pcie < stop:
                return number
        return None

    def expected_beats(self, read):
        """Beats with the response of failed MRds applied."""
        if read.route != ROUTE_PORT or read.config is not None:
            return read.beats
        beats = []
        for index, (lane_set, data, resp) in enumerate(read.beats):
            if self.read_beat_mrd(read, index) in read.failed:
                beats.append((lane_set, None, SLVERR))
            else:
                beats.append((lane_set, data, resp))
        return beats

    def _ecam_read(self, read, lanes):
        if read.length != 0 or read.size > 2:
            read.route = ROUTE_SLVERR
            read.beats = [(lane_set, None, SLVERR) for lane_set in lanes]
            return
        number, config_type = self.ecam_route(read.address)
        if number is None:
            read.route = ROUTE_UNROUTED
            read.beats = [(lanes[0], b"\xFF" * HOST_BYTES, OKAY)]
            return
        read.port = number
        if not self.port_normal[number]:
            read.route = ROUTE_CONTAINED
            resp, ones = self.contained_read(number)
            read.beats = [(lanes[0], b"\xFF" * HOST_BYTES if ones else None, resp)]
            return
        read.route = ROUTE_PORT
        config = self.port(number)
        enables = 0
        for lane in lanes[0]:
            if (lane >> 2) == ((read.address >> 2) & 1):
                enables |= 1 << (lane & 3)
        read.config = {"address": read.address, "enables": enables}
        read.mrds.append(
            ExpTlp(
                CFGRD0 if config_type == 0 else CFGRD1, requester_id=config.req_id,
                completer_id=(read.address >> 12) & 0xFFFF, address=read.address & 0xFFC, length=1,
                first_be=enables, last_be=0,
            )
        )
        read.beats = [(lanes[0], None, OKAY)]

    def cfg_read_beats(self, read, status, dword, crs_final=False):
        """R beat of a configuration read from its final completion."""
        lane_set = read.beats[0][0]
        config = self.port(read.port)
        register = (read.address >> 2) & 0x3FF
        if status == CRS and crs_final:
            covers_vendor = register == 0 and (read.config["enables"] & 0x3) == 0x3
            if config.crs_vis and covers_vendor:
                dword = 0xFFFF0001
                status = SC
            else:
                status = UR
        if status == SC:
            lane = read.address & 4
            data = bytearray(b"\xFF" * HOST_BYTES)
            data[lane:lane + 4] = dword.to_bytes(4, "little")
            return [(lane_set, bytes(data), OKAY)]
        if status == UR:
            return [(lane_set, b"\xFF" * HOST_BYTES, OKAY)]
        return [(lane_set, None, SLVERR)]

    def crs_visible(self, read):
        config = self.port(read.port)
        register = (read.address >> 2) & 0x3FF
        return config.crs_vis and register == 0 and (read.config["enables"] & 0x3) == 0x3

    # -------------------------------------------------------------------------
    # Device writes and interrupts (section 6)
    # -------------------------------------------------------------------------
    def device_write(self, number, tlp, memory):
        """Expected effect of a well-formed MemWr received on port number."""
        address = int(tlp.address)
        write = DeviceWrite(number, "mem")
        write.tlp = tlp
        write.address = address
        if tlp.ep:
            write.kind = "poison"
            return write
        if address >= ADDR_40:
            write.kind = "unsupported"
            return write
        payload = bytes(tlp.data)
        length = int(tlp.length)
        if length == 1 and self.glob.doorbell(address):
            write.kind = "msi"
            write.msi = (number, int(tlp.requester_id), (address - self.glob.db_base) & 0xFFFFFFFF,
                         int.from_bytes(payload[:4], "little"))
            return write
        enables = []
        for dw in range(length):
            if length == 1:
                be = int(tlp.first_be)
            elif dw == 0:
                be = int(tlp.first_be)
            elif dw == length - 1:
                be = int(tlp.last_be)
            else:
                be = 0xF
            enables += [bool((be >> byte) & 1) for byte in range(4)]
        write.awaddr = address & ~(MEM_BYTES - 1)
        span = (address % MEM_BYTES) + 4 * length
        write.awlen = (span + MEM_BYTES - 1) // MEM_BYTES - 1
        strobes = [0] * (write.awlen + 1)
        data = [0] * (write.awlen + 1)
        for index, enabled in enumerate(enables):
            offset = (address % MEM_BYTES) + index
            beat, lane = divmod(offset, MEM_BYTES)
            if enabled:
                strobes[beat] |= 1 << lane
                data[beat] |= payload[index] << (8 * lane)
                memory.write(address + index, payload[index:index + 1])
        write.strobes = strobes
        write.data = data
        return write

    # -------------------------------------------------------------------------
    # Device reads (section 7)
    # -------------------------------------------------------------------------
    def device_read_completions(self, number, tlp, memory):
        """Expected completions of a well-formed device MRd, in order."""
        config = self.port(number)
        address = int(tlp.address)
        length = int(tlp.length)
        first_be = int(tlp.first_be)
        last_be = int(tlp.last_be)
        common = self._cpl_common(number, tlp)
        byte_count = request_byte_count(length, first_be, last_be)
        if address >= ADDR_40 or self.glob.doorbell(address):
            return [ExpTlp(CPL, status=UR, byte_count=byte_count % 4096, lower_address=0, **common)]
        if length == 1 and first_be == 0:
            return [ExpTlp(CPLD, status=SC, byte_count=1, lower_address=address & 0x7F, length=1, **common)]
        start = address + first_be_offset(first_be)
        end = start + byte_count
        completions = []
        current = start
        while current < end:
            limit = current + config.mps
            stop = min(end, (limit // config.rcb) * config.rcb)
            dw_start = current & ~3
            dw_end = (stop + 3) & ~3
            payload = memory.read(dw_start, dw_end - dw_start)
            mask = [current <= dw_start + index < stop for index in range(dw_end - dw_start)]
            completions.append(
                ExpTlp(CPLD, status=SC, byte_count=(end - current) % 4096, lower_address=current & 0x7F,
                       length=(dw_end - dw_start) // 4, data=payload, data_mask=mask, **common)
            )
            current = stop
        return completions

    def abort_completion(self, number, tlp, remaining):
        """The CA completion that ends a request after an RRESP error, from the first byte not yet sent."""
        address = int(tlp.address)
        first_be, last_be = int(tlp.first_be), int(tlp.last_be)
        end = address + first_be_offset(first_be) + request_byte_count(int(tlp.length), first_be, last_be)
        return ExpTlp(CPL, status=CA, byte_count=remaining % 4096, lower_address=(end - remaining) & 0x7F,
                      **self._cpl_common(number, tlp))

    def _cpl_common(self, number, tlp):
        return dict(requester_id=int(tlp.requester_id), tag=int(tlp.tag), completer_id=self.port(number).req_id,
                    tc=int(tlp.tc), attr=int(tlp.attr))

    def unsupported_completion(self, number, tlp):
        """The UR completion of a device request that the block does not serve."""
        return ExpTlp(CPL, status=UR, byte_count=unsupported_byte_count(tlp), lower_address=0,
                      **self._cpl_common(number, tlp))


def unsupported_byte_count(tlp):
    """Byte count of a UR completion: the remaining request, an AtomicOp's operand size, or 4 otherwise."""
    kind = int(tlp.type)
    length = int(tlp.length) or 1024
    if kind in (TYPE_MEM, TYPE_MEM_LOCKED):
        return request_byte_count(length, int(tlp.first_be), int(tlp.last_be)) % 4096
    if kind in (TYPE_FETCH_ADD, TYPE_SWAP):
        return 4 * length
    if kind == TYPE_CAS:
        return 2 * length
    return 4


def first_be_offset(first_be):
    for offset in range(4):
        if (first_be >> offset) & 1:
            return offset
    return 0


def request_byte_count(length, first_be, last_be):
    if length == 1:
        if first_be == 0:
            return 1
        high = max(bit for bit in range(4) if (first_be >> bit) & 1)
        return high - first_be_offset(first_be) + 1
    high = max(bit for bit in range(4) if (last_be >> bit) & 1) if last_be else 3
    return 4 * length - first_be_offset(first_be) - (3 - high)


class DeviceMemory:
    """Mirror of the memory behind a device BAR, keyed by PCIe address."""

    def __init__(self):
        self.bytes = {}

    def apply(self, byte_map):
        self.bytes.update(byte_map)

    def write(self, address, data):
        for index, byte in enumerate(data):
            self.bytes[address + index] = byte

    def read_byte(self, address):
        return self.bytes.get(address, 0)
