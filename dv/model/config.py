# =============================================================================
# config.py
# Register file reference: map, reset values and mode decode
# =============================================================================

ID_VALUE = 0x534E0100
NUM_PORTS = 2
NUM_WINDOWS = 2
CTO_MIN = 50
CTO_MAX = 50000

# Global registers
ID = 0x000
ECAM = 0x004
DB_BASE_LO = 0x008
DB_BASE_HI = 0x00C
DB_LIMIT_LO = 0x010
DB_LIMIT_HI = 0x014
IRQ_STATUS = 0x018

# Port registers, offsets from 0x100 * (p + 1)
CTRL = 0x00
BUS = 0x04
REQ_ID = 0x08
CTO = 0x0C
CRS_RETRY = 0x10
STATUS = 0x14
LINK_CTRL = 0x18
ERR_STATUS = 0x1C
ERR_MASK = 0x20
LOG_CTRL = 0x24
LOG_HDR0 = 0x28
WIN_CTRL = 0x40
WIN_BASE_LO = 0x44
WIN_BASE_HI = 0x48
WIN_LIMIT_LO = 0x4C
WIN_LIMIT_HI = 0x50
WIN_OFFSET_LO = 0x54
WIN_OFFSET_HI = 0x58
WIN_STRIDE = 0x20

TRIG_ANY_UNCOR = 0
TRIG_FATAL_ONLY = 1
TRIG_OFF = 2

# Error bits and classes
ERR_MALFORMED = 0
ERR_RX_OVERFLOW = 1
ERR_LINK_DOWN = 2
ERR_MSG_FATAL = 3
ERR_TX_STALL = 4
ERR_HOST_STALL = 5
ERR_POISON = 6
ERR_CPL_TIMEOUT = 7
ERR_UNEXP_CPL = 8
ERR_UNSUP_REQ = 9
ERR_CPL_ABORT = 10
ERR_MEM_WRITE = 11
ERR_MSG_NONFATAL = 12
ERR_MSG_COR = 13
FATAL_ERRORS = {0, 1, 2, 3, 4, 5}
NONFATAL_ERRORS = {6, 7, 8, 9, 10, 11, 12}


def port_base(port):
    return 0x100 * (port + 1)


def window_reg(port, window, offset):
    return port_base(port) + offset + WIN_STRIDE * window


class Window:
    def __init__(self):
        self.enable = False
        self.base_lo = 0
        self.base_hi = 0
        self.limit_lo = 0
        self.limit_hi = 0
        self.offset_lo = 0
        self.offset_hi = 0

    @property
    def base(self):
        return (self.base_hi << 32) | self.base_lo

    @property
    def limit_end(self):
        return ((self.limit_hi << 32) | self.limit_lo) + 0x1000

    @property
    def offset(self):
        return (self.offset_hi << 32) | self.offset_lo

    def hit(self, address):
        return self.enable and self.base <= address < self.limit_end


class PortConfig:
    def __init__(self, port):
        self.port = port
        self.ctrl = 0x4
        self.sec_bus = 0
        self.sub_bus = 0
        self.req_id = 0x0008 if port == 0 else 0x0010
        self.cto_us = CTO_MAX
        self.crs_retry = 8
        self.err_mask = 0
        self.windows = [Window() for _ in range(NUM_WINDOWS)]

    @property
    def mps(self):
        return 256 if self.ctrl & 1 else 128

    @property
    def mrrs(self):
        return (128, 256, 512, 512)[(self.ctrl >> 1) & 3]

    @property
    def rcb(self):
        return 128 if (self.ctrl >> 3) & 1 else 64

    @property
    def ro_en(self):
        return bool((self.ctrl >> 4) & 1)

    @property
    def ido_en(self):
        return bool((self.ctrl >> 5) & 1)

    @property
    def crs_vis(self):
        return bool((self.ctrl >> 6) & 1)

    @property
    def trigger(self):
        return min((self.ctrl >> 8) & 3, TRIG_OFF)

    @property
    def resp_ones(self):
        return bool((self.ctrl >> 10) & 1)

    def bus_value(self):
        return self.sec_bus | (self.sub_bus << 8)

    def contains(self, error_bit):
        if self.trigger == TRIG_OFF:
            return False
        if self.trigger == TRIG_FATAL_ONLY:
            return error_bit in FATAL_ERRORS
        return error_bit in FATAL_ERRORS or error_bit in NONFATAL_ERRORS


class GlobalConfig:
    def __init__(self):
        self.ecam = 0
        self.db_base_lo = 0
        self.db_base_hi = 0
        self.db_limit_lo = 0
        self.db_limit_hi = 0

    @property
    def ecam_enable(self):
        return bool(self.ecam >> 31)

    @property
    def ecam_base(self):
        return self.ecam & 0xFFF

    def ecam_hit(self, address):
        return self.ecam_enable and (address >> 28) == self.ecam_base

    @property
    def db_enable(self):
        return bool(self.db_base_lo & 1)

    @property
    def db_base(self):
        return (self.db_base_hi << 32) | (self.db_base_lo & 0xFFFFF000)

    @property
    def db_end(self):
        return ((self.db_limit_hi << 32) | (self.db_limit_lo & 0xFFFFF000)) + 0x1000

    def doorbell(self, address):
        return self.db_enable and self.db_base <= address < self.db_end


def merge(old, new, strobe):
    out = old
    for byte in range(4):
        if (strobe >> byte) & 1:
            mask = 0xFF << (8 * byte)
            out = (out & ~mask) | (new & mask)
    return out


class RegisterModel:
    """Register contents as software sees them, and the modes they select."""

    def __init__(self):
        self.glob = GlobalConfig()
        self.ports = [PortConfig(port) for port in range(NUM_PORTS)]

    def mapped(self, address):
        return self.decode(address) is not None

    def decode(self, address):
        if address & 3:
            return None
        globals_map = {
            ID: ("glob", "id"), ECAM: ("glob", "ecam"), DB_BASE_LO: ("glob", "db_base_lo"),
            DB_BASE_HI: ("glob", "db_base_hi"), DB_LIMIT_LO: ("glob", "db_limit_lo"),
            DB_LIMIT_HI: ("glob", "db_limit_hi"), IRQ_STATUS: ("glob", "irq_status"),
        }
        if address in globals_map:
            return globals_map[address]
        for port in range(NUM_PORTS):
            offset = address - port_base(port)
            if not 0 <= offset < 0x100:
                continue
            names = {
                CTRL: "ctrl", BUS: "bus", REQ_ID: "req_id", CTO: "cto", CRS_RETRY: "crs_retry",
                STATUS: "status", LINK_CTRL: "link_ctrl", ERR_STATUS: "err_status", ERR_MASK: "err_mask",
                LOG_CTRL: "log_ctrl", LOG_HDR0: "log_hdr0", LOG_HDR0 + 4: "log_hdr1", LOG_HDR0 + 8: "log_hdr2",
                LOG_HDR0 + 12: "log_hdr3",
            }
            if offset in names:
                return (port, names[offset])
            for window in range(NUM_WINDOWS):
                relative = offset - WIN_CTRL - WIN_STRIDE * window
                fields = {0x00: "ctrl", 0x04: "base_lo", 0x08: "base_hi", 0x0C: "limit_lo",
                          0x10: "limit_hi", 0x14: "offset_lo", 0x18: "offset_hi"}
                if relative in fields:
                    return (port, f"win{window}_{fields[relative]}")
        return None

    def write(self, address, data, strobe=0xF):
        """Apply a register write; returns False for an unmapped address."""
        target = self.decode(address)
        if target is None:
            return False
        owner, name = target
        if owner == "glob":
            masks = {"ecam": 0x80000FFF, "db_base_lo": 0xFFFFF001, "db_base_hi": 0xFF,
                     "db_limit_lo": 0xFFFFF000, "db_limit_hi": 0xFF}
            if name in masks:
                old = getattr(self.glob, name)
                setattr(self.glob, name, merge(old, data, strobe) & masks[name])
            return True
        port = self.ports[owner]
        if name == "ctrl":
            port.ctrl = merge(port.ctrl, data, strobe) & 0x77F
        elif name == "bus":
            value = merge(port.bus_value(), data, strobe)
            port.sec_bus = value & 0xFF
            port.sub_bus = (value >> 8) & 0xFF
        elif name == "req_id":
            port.req_id = merge(port.req_id, data, strobe) & 0xFFFF
        elif name == "cto":
            value = merge(port.cto_us, data, strobe) & 0xFFFF
            port.cto_us = min(max(value, CTO_MIN), CTO_MAX)
        elif name == "crs_retry":
            port.crs_retry = merge(port.crs_retry, data, strobe) & 0xFF
        elif name == "err_mask":
            port.err_mask = merge(port.err_mask, data, strobe) & 0x3FFF
        elif name.startswith("win"):
            window = port.windows[int(name[3])]
            field = name[5:]
            masks = {"ctrl": 0x1, "base_lo": 0xFFFFF000, "base_hi": 0xFF, "limit_lo": 0xFFFFF000,
                     "limit_hi": 0xFF, "offset_lo": 0xFFFFF000, "offset_hi": 0xFFFFFFFF}
            if field == "ctrl":
                old = int(window.enable)
                window.enable = bool(merge(old, data, strobe) & 1)
            else:
                setattr(window, field, merge(getattr(window, field), data, strobe) & masks[field])
        return True

    def expected_read(self, address):
        """Expected read value of a configuration register, or None for status registers."""
        target = self.decode(address)
        if target is None:
            return None
        owner, name = target
        if owner == "glob":
            if name == "id":
                return ID_VALUE
            if name == "irq_status":
                return None
            return getattr(self.glob, name)
        port = self.ports[owner]
        values = {"ctrl": port.ctrl, "bus": port.bus_value(), "req_id": port.req_id, "cto": port.cto_us,
                  "crs_retry": port.crs_retry, "err_mask": port.err_mask}
        if name in values:
            return values[name]
        if name.startswith("win"):
            window = port.windows[int(name[3])]
            field = name[5:]
            return int(window.enable) if field == "ctrl" else getattr(window, field)
        return None
