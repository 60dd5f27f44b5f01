# =============================================================================
# tlp.py
# TLP helpers, messages and beat conversion
# =============================================================================

import struct

from cocotbext.pcie.core.tlp import Tlp, TlpFmt, TlpType, CplStatus
from cocotbext.pcie.core.utils import PcieId
from cocotbext.pcie.core.dllp import FcType

HDR_MASK = (1 << 128) - 1

# Message codes
MSG_ASSERT_INTA = 0x20
MSG_DEASSERT_INTA = 0x24
MSG_ERR_COR = 0x30
MSG_ERR_NONFATAL = 0x31
MSG_ERR_FATAL = 0x33

# Message routing subfield of the type
ROUTE_TO_RC = 0b000
ROUTE_LOCAL = 0b100


class MessageTlp(Tlp):
    """Message request, which the library Tlp class cannot pack."""

    def __init__(self, code=0, routing=ROUTE_TO_RC, requester_id=0, data=None):
        super().__init__()
        self.message_code = code
        self.fmt = TlpFmt.FOUR_DW_DATA if data else TlpFmt.FOUR_DW
        self.type = 0x10 | routing
        self.requester_id = PcieId.from_int(requester_id) if isinstance(requester_id, int) else requester_id
        self.upper_dw = 0
        self.lower_dw = 0
        if data:
            self.set_data(data)

    @property
    def fmt_type(self):
        return TlpType((self.fmt, self.type))

    @fmt_type.setter
    def fmt_type(self, val):
        self.fmt, self.type = val.value

    def pack_header(self):
        dw0 = self.length & 0x3FF
        dw0 |= (int(self.attr) & 0x3) << 12
        dw0 |= bool(self.ep) << 14
        dw0 |= bool(self.td) << 15
        dw0 |= (int(self.attr) & 0x4) << 16
        dw0 |= (self.tc & 0x7) << 20
        dw0 |= (self.type & 0x1F) << 24
        dw0 |= (self.fmt & 0x7) << 29
        dw1 = (self.message_code & 0xFF) | ((self.tag & 0xFF) << 8) | (int(self.requester_id) << 16)
        return bytearray(struct.pack(">LLLL", dw0, dw1, self.upper_dw, self.lower_dw))

    def __repr__(self):
        return f"MessageTlp(code={self.message_code:#x}, type={self.type:#x}, rid={self.requester_id!r})"


def header_bytes(tlp):
    return bytes(tlp.pack_header())


def header_to_sideband(header):
    value = 0
    for index in range(len(header) // 4):
        value |= int.from_bytes(header[4 * index:4 * index + 4], "big") << (32 * index)
    return value


def sideband_to_header(value, dwords):
    return b"".join(((value >> (32 * index)) & 0xFFFFFFFF).to_bytes(4, "big") for index in range(dwords))


def sideband_dwords(value):
    return 4 if (value >> 29) & 1 else 3


def tlp_from_parts(hdr_value, payload):
    header = sideband_to_header(hdr_value, sideband_dwords(hdr_value))
    return Tlp.unpack(bytearray(header + payload))


def to_beats(header, payload):
    """Beats as (sop, eop, hdr, data, keep) with payload from lane 0."""
    hdr = header_to_sideband(header)
    if not payload:
        return [(1, 1, hdr, 0, 0)]
    beats = []
    for offset in range(0, len(payload), 16):
        chunk = payload[offset:offset + 16]
        dwords = (len(chunk) + 3) // 4
        beats.append(
            (
                int(offset == 0),
                int(offset + 16 >= len(payload)),
                hdr if offset == 0 else 0,
                int.from_bytes(chunk, "little"),
                (1 << dwords) - 1,
            )
        )
    return beats


def fc_class(tlp):
    if isinstance(tlp, MessageTlp):
        return FcType.P
    return tlp.get_fc_type()


def data_credits(tlp):
    return (len(tlp.data) // 4 + 3) // 4


def wire_bytes(header_len, payload_len):
    return header_len + payload_len + 8


def is_cpl(tlp):
    return tlp.fmt_type in (TlpType.CPL, TlpType.CPL_DATA, TlpType.CPL_LOCKED, TlpType.CPL_LOCKED_DATA)


def is_mwr(tlp):
    return tlp.fmt_type in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64)


def is_mrd(tlp):
    return tlp.fmt_type in (TlpType.MEM_READ, TlpType.MEM_READ_64)


def is_cfg(tlp):
    return tlp.fmt_type in (TlpType.CFG_READ_0, TlpType.CFG_WRITE_0, TlpType.CFG_READ_1, TlpType.CFG_WRITE_1)


def make_mwr(address, data, requester_id, first_be=None, last_be=None, tag=0, attr=0, ep=False, force_64=False):
    """MemWr with whole DW payload and explicit or derived byte enables."""
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64 if (address >> 32) or force_64 else TlpType.MEM_WRITE
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = tag
    tlp.attr = attr
    tlp.ep = ep
    tlp.address = address & ~3
    tlp.data = bytearray(data)
    tlp.length = len(data) // 4
    tlp.first_be = 0xF if first_be is None else first_be
    tlp.last_be = (0xF if tlp.length > 1 else 0) if last_be is None else last_be
    return tlp


def make_mwr_bytes(address, data, requester_id, **kwargs):
    """MemWr of a byte range, DW padded, byte enables from the range."""
    tlp = Tlp()
    tlp.set_addr_be_data(address, data)
    tlp.fmt_type = TlpType.MEM_WRITE_64 if (address >> 32) or kwargs.get("force_64") else TlpType.MEM_WRITE
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = kwargs.get("tag", 0)
    tlp.attr = kwargs.get("attr", 0)
    tlp.ep = kwargs.get("ep", False)
    return tlp


def make_mrd(address, length, requester_id, tag, attr=0, force_64=False):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64 if (address >> 32) or force_64 else TlpType.MEM_READ
    tlp.set_addr_be(address, length)
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = tag
    tlp.attr = attr
    return tlp


__all__ = [
    "Tlp", "TlpType", "TlpFmt", "CplStatus", "PcieId", "FcType", "MessageTlp",
]
