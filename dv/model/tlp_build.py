# =============================================================================
# tlp_build.py : TLP builders and raw header edits for tests
# =============================================================================

import struct

from cocotbext.pcie.core.tlp import Tlp, TlpType, TlpAttr, CplStatus
from cocotbext.pcie.core.utils import PcieId

# -----------------------------------------------------------------------------
# Test topology
# -----------------------------------------------------------------------------
RC_ID        = PcieId(0, 0, 0)
UP_BUS       = 1
INTERNAL_BUS = 2
SUB_BUS      = 10

# Downstream bridge k: secondary bus, subordinate bus, memory window,
# prefetchable window, I/O window
DOWNSTREAM = {
    1: dict(sec=3, sub=4, mem=(0x8000_0000, 0x80FF_FFFF), pref=(0x4_0000_0000, 0x4_0FFF_FFFF), io=(0x1000, 0x1FFF)),
    2: dict(sec=5, sub=6, mem=(0x8100_0000, 0x81FF_FFFF), pref=(0xF000_0000, 0x1_0FFF_FFFF), io=(0x2000, 0x2FFF)),
    3: dict(sec=7, sub=8, mem=(0x8200_0000, 0x82FF_FFFF), pref=(0x4_1000_0000, 0x4_1FFF_FFFF), io=(0x3000, 0x3FFF)),
    4: dict(sec=9, sub=10, mem=(0x8300_0000, 0x83FF_FFFF), pref=(0x4_2000_0000, 0x4_2FFF_FFFF), io=(0x4000, 0x4FFF)),
}
UPSTREAM_WINDOWS = dict(mem=(0x8000_0000, 0x87FF_FFFF), pref=(0xE000_0000, 0x4_3FFF_FFFF), io=(0x1000, 0x7FFF))

CMD_ALL = 0x0007


# -----------------------------------------------------------------------------
# Requests and completions
# -----------------------------------------------------------------------------
def mem_write(address, data, requester=RC_ID, tag=0, attr=0, tc=0, ep=False):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64 if address >> 32 else TlpType.MEM_WRITE
    tlp.requester_id = requester
    tlp.tag = tag
    tlp.attr = TlpAttr(attr)
    tlp.tc = tc
    tlp.ep = ep
    tlp.set_addr_be_data(address, data)
    return bytes(tlp.pack())


def mem_read(address, length, requester=RC_ID, tag=0, attr=0, tc=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
    tlp.requester_id = requester
    tlp.tag = tag
    tlp.attr = TlpAttr(attr)
    tlp.tc = tc
    tlp.set_addr_be(address, length)
    return bytes(tlp.pack())


def io_read(address, requester=RC_ID, tag=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.IO_READ
    tlp.requester_id = requester
    tlp.tag = tag
    tlp.set_addr_be(address, 4)
    return bytes(tlp.pack())


def io_write(address, value, requester=RC_ID, tag=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.IO_WRITE
    tlp.requester_id = requester
    tlp.tag = tag
    tlp.set_addr_be_data(address, struct.pack("<L", value))
    return bytes(tlp.pack())


def cfg_read(bus, device, function, register, type1=True, requester=RC_ID, tag=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CFG_READ_1 if type1 else TlpType.CFG_READ_0
    tlp.requester_id = requester
    tlp.tag = tag
    tlp.completer_id = PcieId(bus, device, function)
    tlp.address = register << 2
    tlp.length = 1
    tlp.first_be = 0xF
    return bytes(tlp.pack())


def cfg_write(bus, device, function, register, value, type1=True, requester=RC_ID, tag=0, first_be=0xF):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CFG_WRITE_1 if type1 else TlpType.CFG_WRITE_0
    tlp.requester_id = requester
    tlp.tag = tag
    tlp.completer_id = PcieId(bus, device, function)
    tlp.address = register << 2
    tlp.first_be = first_be
    tlp.set_data(struct.pack("<L", value))
    return bytes(tlp.pack())


def completion(requester, completer, tag, data=b"", byte_count=None, lower_address=0, status=CplStatus.SC, attr=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA if data else TlpType.CPL
    tlp.requester_id = requester
    tlp.completer_id = completer
    tlp.tag = tag
    tlp.status = status
    tlp.attr = TlpAttr(attr)
    tlp.lower_address = lower_address
    if data:
        tlp.set_data(data)
    tlp.byte_count = len(data) if byte_count is None else byte_count
    return bytes(tlp.pack())


def message(route, code, requester, target=0, data=b""):
    """Message TLP, which cocotbext-pcie cannot pack; target is an address or an ID."""
    fmt = 0b011 if data else 0b001
    dw0 = (fmt << 29) | ((0b10000 | route) << 24) | (len(data) // 4)
    dw1 = (int(requester) << 16) | code
    return struct.pack(">LLQ", dw0, dw1, target) + bytes(data)


def ur_completion(request, completer):
    """UR completion for a request given as bytes, built by cocotbext-pcie."""
    req = Tlp.unpack(bytes(request))
    return bytes(Tlp.create_ur_completion_for_tlp(req, completer).pack())


# -----------------------------------------------------------------------------
# Raw header edits
# -----------------------------------------------------------------------------
def set_fmt_type(tlp, fmt, typ):
    raw = bytearray(tlp)
    raw[0] = ((fmt & 0x7) << 5) | (typ & 0x1F)
    return bytes(raw)


def set_length(tlp, length):
    raw = bytearray(tlp)
    raw[2] = (raw[2] & 0xFC) | ((length >> 8) & 0x3)
    raw[3] = length & 0xFF
    return bytes(raw)


def set_tc(tlp, tc):
    raw = bytearray(tlp)
    raw[1] = (raw[1] & 0x8F) | ((tc & 0x7) << 4)
    return bytes(raw)


def set_byte_enables(tlp, first_be, last_be):
    raw = bytearray(tlp)
    raw[7] = ((last_be & 0xF) << 4) | (first_be & 0xF)
    return bytes(raw)


def set_digest(tlp, digest=0x1234_5678):
    raw = bytearray(tlp)
    raw[2] |= 0x80
    return bytes(raw) + struct.pack(">L", digest)


def retag(tlp, tag):
    raw = bytearray(tlp)
    raw[6] = tag & 0xFF
    return bytes(raw)


def with_prefix(tlp, prefix=0x9E00_0000):
    return struct.pack(">L", prefix) + bytes(tlp)


# -----------------------------------------------------------------------------
# Configuration of the test topology
# -----------------------------------------------------------------------------
def window_registers(windows):
    """Memory, prefetchable and I/O register values for a window set."""
    mem_base, mem_limit = windows["mem"]
    pref_base, pref_limit = windows["pref"]
    io_base, io_limit = windows["io"]
    return {
        0x07: (((io_limit >> 8) & 0xF0) << 8) | ((io_base >> 8) & 0xF0) | 0x0101,
        0x08: (((mem_limit >> 16) & 0xFFF0) << 16) | ((mem_base >> 16) & 0xFFF0),
        0x09: (((pref_limit >> 16) & 0xFFF0) << 16) | ((pref_base >> 16) & 0xFFF0) | 0x0001_0001,
        0x0A: pref_base >> 32,
        0x0B: pref_limit >> 32,
        0x0C: ((io_limit >> 16) << 16) | (io_base >> 16),
    }


def closed_windows():
    return dict(mem=(0xFFF0_0000, 0), pref=(0xFFFF_FFFF_FFF0_0000, 0), io=(0xF000, 0))


# Device Control: Max_Payload_Size and Max_Read_Request_Size 512 bytes,
# Relaxed Ordering and No Snoop enabled
DEV_CONTROL_REG = 0x16
DEV_CONTROL_512 = 0x0000_2850


def setup_writes(command=CMD_ALL, downstream_command=None, skip=()):
    """Configuration writes that program the test topology, in order.

    skip lists (bridge, register) pairs left at their reset value.
    """
    writes = []
    writes.append(cfg_write(UP_BUS, 0, 0, 0x06, (SUB_BUS << 16) | (INTERNAL_BUS << 8) | UP_BUS, type1=False))
    for register, value in window_registers(UPSTREAM_WINDOWS).items():
        writes.append(cfg_write(UP_BUS, 0, 0, register, value, type1=False))
    writes.append(cfg_write(UP_BUS, 0, 0, DEV_CONTROL_REG, DEV_CONTROL_512, type1=False))
    writes.append(cfg_write(UP_BUS, 0, 0, 0x01, command, type1=False))
    for port, bridge in DOWNSTREAM.items():
        device = port - 1
        bus_value = (bridge["sub"] << 16) | (bridge["sec"] << 8) | INTERNAL_BUS
        writes.append(cfg_write(INTERNAL_BUS, device, 0, 0x06, bus_value))
        for register, value in window_registers(bridge).items():
            if (port, register) not in skip:
                writes.append(cfg_write(INTERNAL_BUS, device, 0, register, value))
        writes.append(cfg_write(INTERNAL_BUS, device, 0, DEV_CONTROL_REG, DEV_CONTROL_512))
        cmd = command if downstream_command is None else downstream_command
        writes.append(cfg_write(INTERNAL_BUS, device, 0, 0x01, cmd))
    return [retag(write, 0x40 + index) for index, write in enumerate(writes)]


def endpoint_id(port, function=0):
    return PcieId(DOWNSTREAM[port]["sec"], 0, function)
