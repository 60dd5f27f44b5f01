# =============================================================================
# tlp_expect.py
# Expected TLP record and field comparison
# =============================================================================

MWR = "MWr"
MRD = "MRd"
CFGRD0 = "CfgRd0"
CFGWR0 = "CfgWr0"
CFGRD1 = "CfgRd1"
CFGWR1 = "CfgWr1"
CPL = "Cpl"
CPLD = "CplD"

SC, UR, CRS, CA = 0, 1, 2, 4

# Fmt and type of each kind, 3DW form
FMT_TYPE = {
    MWR: (2, 0x00), MRD: (0, 0x00), CFGRD0: (0, 0x04), CFGWR0: (2, 0x04),
    CFGRD1: (0, 0x05), CFGWR1: (2, 0x05), CPL: (0, 0x0A), CPLD: (2, 0x0A),
}


def kind_of(tlp):
    fmt, typ = int(tlp.fmt), int(tlp.type)
    for kind, (kfmt, ktype) in FMT_TYPE.items():
        if typ == ktype and (fmt & 2) == (kfmt & 2):
            return kind
    return f"fmt{fmt}type{typ:#x}"


def is_4dw(tlp):
    return bool(int(tlp.fmt) & 1)


class ExpTlp:
    """An expected TLP: None in a field means the specification leaves it free."""

    def __init__(self, kind, **fields):
        self.kind = kind
        self.four_dw = fields.pop("four_dw", False)
        self.requester_id = fields.pop("requester_id", None)
        self.tag = fields.pop("tag", None)
        self.address = fields.pop("address", None)
        self.length = fields.pop("length", None)
        self.first_be = fields.pop("first_be", None)
        self.last_be = fields.pop("last_be", None)
        self.completer_id = fields.pop("completer_id", None)
        self.status = fields.pop("status", None)
        self.byte_count = fields.pop("byte_count", None)
        self.lower_address = fields.pop("lower_address", None)
        self.tc = fields.pop("tc", 0)
        self.attr = fields.pop("attr", 0)
        self.data = fields.pop("data", None)
        self.data_mask = fields.pop("data_mask", None)
        self.info = fields.pop("info", None)
        assert not fields, f"unknown fields {fields}"

    def differences(self, tlp):
        diffs = []
        seen_kind = kind_of(tlp)
        if seen_kind != self.kind:
            return [f"kind {seen_kind} instead of {self.kind}"]

        def check(name, expected, seen):
            if expected is not None and expected != seen:
                diffs.append(f"{name} {seen!r} instead of {expected!r}")

        check("4DW header", self.four_dw, is_4dw(tlp))
        check("requester ID", self.requester_id, int(tlp.requester_id))
        check("tag", self.tag, int(tlp.tag))
        check("TC", self.tc, int(tlp.tc))
        check("attr", self.attr, int(tlp.attr))
        check("TD", False, bool(tlp.td))
        check("EP", False, bool(tlp.ep))
        if self.kind in (CPL, CPLD):
            check("completer ID", self.completer_id, int(tlp.completer_id))
            check("status", self.status, int(tlp.status))
            check("byte count", self.byte_count, int(tlp.byte_count) % 4096)
            check("lower address", self.lower_address, int(tlp.lower_address))
            if self.kind == CPLD:
                check("length", self.length, int(tlp.length))
        else:
            check("address", self.address, int(tlp.address))
            check("length", self.length, int(tlp.length))
            check("first BE", self.first_be, int(tlp.first_be))
            check("last BE", self.last_be, int(tlp.last_be))
            if self.kind in (CFGRD0, CFGWR0, CFGRD1, CFGWR1):
                check("completer ID", self.completer_id, int(tlp.completer_id))
        if self.data is not None:
            seen = bytes(tlp.data)
            if len(seen) != len(self.data):
                diffs.append(f"payload {len(seen)} B instead of {len(self.data)} B")
            else:
                for index, byte in enumerate(self.data):
                    if (self.data_mask is None or self.data_mask[index]) and seen[index] != byte:
                        diffs.append(f"payload byte {index} {seen[index]:#04x} instead of {byte:#04x}")
                        break
        return diffs

    def __repr__(self):
        fields = []
        for name in ("requester_id", "tag", "address", "length", "first_be", "last_be", "completer_id",
                     "status", "byte_count", "lower_address"):
            value = getattr(self, name)
            if value is not None:
                fields.append(f"{name}={value:#x}")
        return f"Exp{self.kind}({', '.join(fields)})"
