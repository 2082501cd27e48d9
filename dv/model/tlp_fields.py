# =============================================================================
# tlp_fields.py : raw TLP header decoding
# =============================================================================

from dataclasses import dataclass


# -----------------------------------------------------------------------------
# Encodings
# -----------------------------------------------------------------------------
CLS_P   = 0
CLS_NP  = 1
CLS_CPL = 2
CLS_NAMES = ("P", "NP", "CPL")

FMT_3DW      = 0b000
FMT_4DW      = 0b001
FMT_3DW_DATA = 0b010
FMT_4DW_DATA = 0b011
FMT_PREFIX   = 0b100

MSG_RT_RC    = 0b000
MSG_RT_ADDR  = 0b001
MSG_RT_ID    = 0b010
MSG_RT_BCAST = 0b011
MSG_RT_LOCAL = 0b100
MSG_RT_GATH  = 0b101

MSG_PM_PME        = 0x18
MSG_VENDOR_TYPE0  = 0x7E
MSG_VENDOR_TYPE1  = 0x7F

CPL_SC = 0b000
CPL_UR = 0b001

HDR_MOD  = 1 << 8
DATA_MOD = 1 << 12


# -----------------------------------------------------------------------------
# Decoded header
# -----------------------------------------------------------------------------
@dataclass
class Header:
    raw:          bytes
    fmt:          int = 0
    type:         int = 0
    kind:         str = "reserved"
    cls:          int = None
    tc:           int = 0
    attr:         int = 0
    td:           bool = False
    ep:           bool = False
    length_field: int = 0
    length:       int = 0
    has_data:     bool = False
    hdr_dw:       int = 3
    requester_id: int = 0
    tag:          int = 0
    first_be:     int = 0
    last_be:      int = 0
    address:      int = 0
    bus:          int = 0
    device:       int = 0
    function:     int = 0
    register:     int = 0
    completer_id: int = 0
    status:       int = 0
    msg_route:    int = 0
    msg_code:     int = 0
    prefix_dw:    int = 0

    @property
    def ro(self):
        return bool(self.attr & 0b010)

    @property
    def data_credits(self):
        return (self.length + 3) // 4 if self.has_data else 0

    @property
    def expected_dw(self):
        return self.hdr_dw + (self.length if self.has_data else 0) + (1 if self.td else 0)

    @property
    def payload(self):
        start = self.hdr_dw * 4
        return self.raw[start:start + 4 * self.length] if self.has_data else b""


def _be32(data, offset):
    return int.from_bytes(data[offset:offset + 4], "big")


def classify(fmt, typ):
    """Kind and class of a Fmt/Type pair, or ('reserved', None)."""
    no_data = fmt in (FMT_3DW, FMT_4DW)
    with_data = fmt in (FMT_3DW_DATA, FMT_4DW_DATA)
    three_dw = fmt in (FMT_3DW, FMT_3DW_DATA)
    four_dw = fmt in (FMT_4DW, FMT_4DW_DATA)

    if fmt == FMT_PREFIX:
        return "prefix", None
    if fmt > FMT_PREFIX:
        return "reserved", None
    if typ == 0b00000:
        return ("mem", CLS_NP) if no_data else ("mem", CLS_P)
    if typ == 0b00001 and no_data:
        return "memlk", CLS_NP
    if typ == 0b00010 and three_dw:
        return "io", CLS_NP
    if typ == 0b00100 and three_dw:
        return "cfg0", CLS_NP
    if typ == 0b00101 and three_dw:
        return "cfg1", CLS_NP
    if (typ >> 3) == 0b10 and four_dw and (typ & 0b111) <= MSG_RT_GATH:
        return "msg", CLS_P
    if typ in (0b01010, 0b01011) and three_dw:
        return "cpl", CLS_CPL
    if typ in (0b01100, 0b01101, 0b01110) and with_data:
        return "atomic", CLS_NP
    return "reserved", None


def prefix_dwords(raw):
    """Number of TLP prefix dwords (Fmt 100b) in front of the header."""
    count = 0
    while len(raw) >= 4 * (count + 1) and raw[4 * count] >> 5 == FMT_PREFIX:
        count += 1
    return count


def decode(raw):
    """Decode the header fields of a TLP given as stream bytes."""
    raw = bytes(raw)
    hdr = Header(raw=raw)
    if len(raw) < 4:
        return hdr

    # A prefixed TLP is malformed, and it carries the class and data credits
    # of the header behind its prefixes. Without a header it has no class.
    prefixes = prefix_dwords(raw)
    if prefixes:
        inner = decode(raw[4 * prefixes:])
        hdr.kind = "prefix"
        hdr.fmt = FMT_PREFIX
        hdr.prefix_dw = prefixes
        if len(raw) > 4 * prefixes and inner.kind != "reserved":
            hdr.cls = inner.cls
            hdr.length_field = inner.length_field
            hdr.length = inner.length
            hdr.has_data = inner.has_data
        return hdr

    # Dword 0
    dw0 = _be32(raw, 0)
    hdr.fmt = (dw0 >> 29) & 0x7
    hdr.type = (dw0 >> 24) & 0x1F
    hdr.tc = (dw0 >> 20) & 0x7
    hdr.attr = ((dw0 >> 12) & 0x3) | (((dw0 >> 18) & 0x1) << 2)
    hdr.td = bool(dw0 & (1 << 15))
    hdr.ep = bool(dw0 & (1 << 14))
    hdr.length_field = dw0 & 0x3FF
    hdr.length = hdr.length_field or 1024
    hdr.has_data = hdr.fmt in (FMT_3DW_DATA, FMT_4DW_DATA)
    hdr.hdr_dw = 4 if hdr.fmt in (FMT_4DW, FMT_4DW_DATA) else 3
    tag_hi = (((dw0 >> 23) & 0x1) << 9) | (((dw0 >> 19) & 0x1) << 8)
    hdr.kind, hdr.cls = classify(hdr.fmt, hdr.type)
    if hdr.kind == "msg":
        hdr.msg_route = hdr.type & 0b111
    if len(raw) < 4 * hdr.hdr_dw or hdr.kind in ("prefix", "reserved"):
        return hdr

    # Dwords 1 to 3
    dw1 = _be32(raw, 4)
    dw2 = _be32(raw, 8)
    if hdr.kind == "cpl":
        hdr.completer_id = dw1 >> 16
        hdr.status = (dw1 >> 13) & 0x7
        hdr.requester_id = dw2 >> 16
        hdr.tag = tag_hi | ((dw2 >> 8) & 0xFF)
        hdr.bus = (dw2 >> 24) & 0xFF
        return hdr

    hdr.requester_id = dw1 >> 16
    hdr.tag = tag_hi | ((dw1 >> 8) & 0xFF)
    hdr.first_be = dw1 & 0xF
    hdr.last_be = (dw1 >> 4) & 0xF
    if hdr.kind == "msg":
        hdr.msg_code = dw1 & 0xFF
        hdr.bus = (dw2 >> 24) & 0xFF
        hdr.address = (dw2 << 32) | _be32(raw, 12)
    elif hdr.kind in ("cfg0", "cfg1"):
        hdr.bus = (dw2 >> 24) & 0xFF
        hdr.device = (dw2 >> 19) & 0x1F
        hdr.function = (dw2 >> 16) & 0x7
        hdr.register = (dw2 >> 2) & 0x3FF
    elif hdr.hdr_dw == 4:
        hdr.address = ((dw2 << 32) | _be32(raw, 12)) & ~0x3
    else:
        hdr.address = dw2 & ~0x3
    return hdr


def summary(raw):
    """One-line description of a TLP for failure messages."""
    hdr = decode(raw)
    if hdr.kind == "prefix":
        inner = summary(raw[4 * hdr.prefix_dw:]) if len(raw) > 4 * hdr.prefix_dw else "no header"
        return f"{hdr.prefix_dw} prefix dwords, {len(raw) // 4}dw in all, then {inner}"
    text = f"{hdr.kind}[fmt={hdr.fmt:03b} type={hdr.type:05b}] len={hdr.length_field} {len(raw) // 4}dw"
    if hdr.kind in ("mem", "memlk", "io", "atomic"):
        text += f" addr={hdr.address:#x} be={hdr.first_be:x}/{hdr.last_be:x}"
    elif hdr.kind in ("cfg0", "cfg1"):
        text += f" bdf={hdr.bus:02x}:{hdr.device:02x}.{hdr.function} reg={hdr.register:#x}"
    elif hdr.kind == "cpl":
        text += f" status={hdr.status} cpl_id={hdr.completer_id:#06x}"
    elif hdr.kind == "msg":
        text += f" route={hdr.msg_route:03b} code={hdr.msg_code:#04x}"
    if hdr.kind not in ("reserved", "prefix"):
        text += f" rid={hdr.requester_id:#06x} tag={hdr.tag:#x} tc={hdr.tc} attr={hdr.attr:03b}"
    if hdr.td:
        text += " td"
    if hdr.ep:
        text += " ep"
    return text
