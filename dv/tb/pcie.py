# =============================================================================
# pcie.py : cocotbext-pcie adapters and switch configuration
# =============================================================================

import itertools
import struct

import cocotb
from cocotbext.pcie.core import Device, RootComplex
from cocotbext.pcie.core.dllp import Dllp, DllpType, FcType
from cocotbext.pcie.core.endpoint import MemoryEndpoint
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from .link import HDR_MOD, DATA_MOD

# -----------------------------------------------------------------------------
# Address map and bus numbers
# -----------------------------------------------------------------------------
UP_BUS       = 1
INTERNAL_BUS = 2
LAST_BUS     = 8
MEM_BASE     = 0xC000_0000
MEM_STRIDE   = 0x0100_0000
PREF_BASE    = 0x8000_0000_0000_0000
PREF_STRIDE  = 0x1_0000_0000
BAR_SIZE     = 0x10_0000
DLLP_DELAY   = 100                               # cycles each way

INIT_FC1 = {0: DllpType.INIT_FC1_P, 1: DllpType.INIT_FC1_NP, 2: DllpType.INIT_FC1_CPL}
INIT_FC2 = {0: DllpType.INIT_FC2_P, 1: DllpType.INIT_FC2_NP, 2: DllpType.INIT_FC2_CPL}
UPDATE_FC = {0: DllpType.UPDATE_FC_P, 1: DllpType.UPDATE_FC_NP, 2: DllpType.UPDATE_FC_CPL}
DLLP_CLASS = {**{v: k for k, v in INIT_FC1.items()}, **{v: k for k, v in INIT_FC2.items()}}
UPDATE_CLASS = {v: k for k, v in UPDATE_FC.items()}


def secondary_bus(port: int) -> int:
    return INTERNAL_BUS + port


def mem_window(port: int) -> tuple[int, int]:
    base = MEM_BASE + (port - 1) * MEM_STRIDE
    return base, base + MEM_STRIDE - 1


def pref_window(port: int) -> tuple[int, int]:
    base = PREF_BASE + (port - 1) * PREF_STRIDE
    return base, base + PREF_STRIDE - 1


# -----------------------------------------------------------------------------
# Link adapter between a core port and a cocotbext-pcie port
# -----------------------------------------------------------------------------
class CoreLink:
    """Far end of a cocotbext-pcie SimPort, speaking DLLPs and TLPs to the core port."""

    def __init__(self, env, port: int, speed: int, width: int = 4):
        self.env = env
        self.port = port
        self.agent = env.ports[port]
        self.max_link_speed = speed
        self.max_link_width = width
        self.port_delay = 5e-9
        self.other = None
        self.partner_fc = {}
        self.core_ext = [[0, 0] for _ in range(3)]
        self.tx_seq = 0
        self.undecodable = []
        self.messages = []
        self.local_credit = [0, 0]
        self.last_update = None
        self.agent.link.partner = self
        self.agent.link.update_delay = DLLP_DELAY

    def connect(self, sim_port):
        sim_port._connect_int(self)
        self.other = sim_port

    # From the cocotbext-pcie port
    async def ext_recv(self, pkt):
        if isinstance(pkt, Dllp):
            self._dllp(pkt)
            return
        data = bytes(pkt.pack())
        self.env.send(self.port, data)
        cocotb.start_soon(self.other.ext_recv(Dllp.create_ack(pkt.seq)))

    def _dllp(self, dllp):
        if dllp.type in DLLP_CLASS:
            self.partner_fc.setdefault(DLLP_CLASS[dllp.type], (dllp.hdr_fc, dllp.data_fc))
        elif dllp.type in UPDATE_CLASS and self.agent.link.up:
            cls = UPDATE_CLASS[dllp.type]
            hdr, data = dllp.hdr_fc, dllp.data_fc
            if cls == 0:
                self.last_update = (hdr, data)
                hdr = (hdr + self.local_credit[0]) % HDR_MOD
                data = (data + self.local_credit[1]) % DATA_MOD if data else 0
            self.agent.link.schedule_pfc(self.env.cycle + DLLP_DELAY, cls, hdr, data)

    # From the link model
    def init_values(self):
        if len(self.partner_fc) < 3:
            return None
        return dict(self.partner_fc)

    def core_init(self, limits):
        self.core_ext = [list(pair) for pair in limits]
        for table in (INIT_FC1, INIT_FC2):
            for cls, kind in table.items():
                self._send_fc(kind, *self.core_ext[cls])

    def core_update(self, cls: int, hdr: int, data: int):
        ext = self.core_ext[cls]
        ext[0] += (hdr - ext[0]) % HDR_MOD
        ext[1] += (data - ext[1]) % DATA_MOD
        self._send_fc(UPDATE_FC[cls], *ext)

    def _send_fc(self, kind, hdr: int, data: int):
        dllp = Dllp()
        dllp.type = kind
        dllp.hdr_fc = hdr % 4096
        dllp.data_fc = data % 65536
        self.other.handle_dllp(dllp)

    def tx_tlp(self, data: bytes):
        if (data[0] & 0x18) == 0x10:
            self._message(data)
            return
        try:
            tlp = Tlp.unpack(data)
        except Exception:
            self.undecodable.append(data)
            return
        tlp.seq = self.tx_seq
        self.tx_seq = (self.tx_seq + 1) & 0xFFF
        cocotb.start_soon(self.other.ext_recv(tlp))

    def _message(self, data: bytes):
        """Take a message, which cocotbext-pcie cannot unpack, and return its posted credits at once."""
        self.messages.append(data)
        length = ((data[2] & 0x3) << 8) | data[3]
        with_data = bool(data[0] & 0x40)
        self.local_credit[0] += 1
        self.local_credit[1] += (length + 3) // 4 if with_data else 0
        base = self.last_update or self.partner_fc.get(0)
        if base is not None and base[0] and self.agent.link.up:
            hdr = (base[0] + self.local_credit[0]) % HDR_MOD
            data_fc = (base[1] + self.local_credit[1]) % DATA_MOD if base[1] else 0
            self.agent.link.schedule_pfc(self.env.cycle + DLLP_DELAY, 0, hdr, data_fc)

    def link_down(self):
        """Restart the cocotbext-pcie port's data link layer from InitFC."""
        port = self.other
        self.partner_fc = {}
        self.tx_seq = 0
        self.local_credit = [0, 0]
        self.last_update = None
        if port is None:
            return
        for state in port.fc_state:
            state.reset()
        port.fc_state[0].active = True
        port.fc_initialized = False
        port.fc_init_vc = 0
        port.fc_init_type = FcType.P
        port.next_transmit_seq = 0
        port.ackd_seq = 0xFFF
        port.next_recv_seq = 0
        while not port.retry_buffer.empty():
            port.retry_buffer.get_nowait()
        port.send_fc.set()


# -----------------------------------------------------------------------------
# Root complex and endpoints
# -----------------------------------------------------------------------------
class Platform:
    def __init__(self, env, endpoints=(1, 2, 3, 4), enumerate=False):
        self.env = env
        self.rc = RootComplex()
        self.rc.max_payload_size = 2
        self.rc.max_read_request_size = 2
        self.root_port = self.rc.make_port()
        self.links = {0: CoreLink(env, 0, speed=5)}
        self.root_port.connect(self.links[0])

        self.endpoints = {}
        self.devices = {}
        for port in endpoints:
            endpoint = MemoryEndpoint()
            endpoint.vendor_id = 0x1AF4
            endpoint.device_id = 0x1000 + port
            endpoint.pcie_cap.max_payload_size_supported = 2
            endpoint.add_mem_region(BAR_SIZE)
            endpoint.add_prefetchable_mem_region(BAR_SIZE)
            device = Device(endpoint)
            self.links[port] = CoreLink(env, port, speed=4)
            device.connect(self.links[port])
            self.endpoints[port] = endpoint
            self.devices[port] = device

        # Root complex windows as enumeration would leave them. The host bridge
        # starts with empty windows and drops every other address silently.
        if enumerate:
            return
        for bridge in (self.rc.upstream_bridge, self.root_port):
            bridge.mem_base, _ = mem_window(1)
            _, bridge.mem_limit = mem_window(4)
            bridge.prefetchable_mem_base, _ = pref_window(1)
            _, bridge.prefetchable_mem_limit = pref_window(4)
            bridge.io_base = 0xFFFF_F000
            bridge.io_limit = 0
            bridge.memory_space_enable = True
            bridge.bus_master_enable = True
        self.root_port.pri_bus_num = 0
        self.root_port.sec_bus_num = UP_BUS
        self.root_port.sub_bus_num = LAST_BUS

    async def config_write(self, pcie_id: PcieId, offset: int, value: int):
        await self.rc.config_write_dword(pcie_id, offset, value)

    async def config_read(self, pcie_id: PcieId, offset: int) -> int:
        return await self.rc.config_read_dword(pcie_id, offset)


# -----------------------------------------------------------------------------
# Configuration through raw TLPs on port 0
# -----------------------------------------------------------------------------
class RawConfig:
    """Configuration requests injected on port 0 with the core's completions collected raw."""

    def __init__(self, env):
        self.env = env
        self.tags = itertools.count(0x80)

    def _request(self, pcie_id: PcieId, offset: int, value: int | None) -> Tlp:
        tlp = Tlp()
        type0 = pcie_id.bus == UP_BUS and pcie_id.device == 0
        if value is None:
            tlp.fmt_type = TlpType.CFG_READ_0 if type0 else TlpType.CFG_READ_1
        else:
            tlp.fmt_type = TlpType.CFG_WRITE_0 if type0 else TlpType.CFG_WRITE_1
        tlp.requester_id = PcieId(0, 0, 0)
        tlp.completer_id = pcie_id
        tlp.tag = next(self.tags) & 0xFF
        if value is None:
            tlp.set_addr_be(offset, 4)
        else:
            tlp.set_addr_be_data(offset, struct.pack("<L", value))
        return tlp

    async def _transact(self, tlp: Tlp) -> bytes:
        start = len(self.env.received(0))
        self.env.send(0, bytes(tlp.pack()))

        def completion(data: bytes) -> bool:
            return (data[0] & 0x1F) == 0b01010 and data[10] == tlp.tag

        sink = self.env.ports[0].sink
        await self.env.wait_until(
            lambda: any(completion(item.data) for item in sink.received[start:]), 5000,
            f"configuration completion tag {tlp.tag:#x}")
        return next(item.data for item in sink.received[start:] if completion(item.data))

    async def config_write(self, pcie_id: PcieId, offset: int, value: int):
        await self._transact(self._request(pcie_id, offset, value))

    async def config_read(self, pcie_id: PcieId, offset: int) -> int:
        cpl = await self._transact(self._request(pcie_id, offset, None))
        if len(cpl) < 16:
            return 0xFFFF_FFFF
        return struct.unpack_from("<L", cpl, 12)[0]


# -----------------------------------------------------------------------------
# Switch configuration
# -----------------------------------------------------------------------------
CMD_IO       = 1 << 0
CMD_MEMORY   = 1 << 1
CMD_MASTER   = 1 << 2
IO_CLOSED    = 0x0000_00F0                       # base 0xF000 above limit 0x0FFF
DEV_CONTROL  = 0x58
DEV_CTL_512  = 0x2850                            # MPS 512, MRRS 512, Relaxed Ordering and No Snoop on


def window_dword(base: int, limit: int) -> int:
    return ((base >> 16) & 0xFFF0) | (((limit >> 16) & 0xFFF0) << 16)


async def configure_bridge(cfg, pcie_id, primary, secondary, subordinate, mem, pref,
                           command=CMD_MEMORY | CMD_MASTER):
    await cfg.config_write(pcie_id, 0x18, primary | secondary << 8 | subordinate << 16)
    await cfg.config_write(pcie_id, 0x1C, IO_CLOSED)
    await cfg.config_write(pcie_id, 0x30, 0)
    await cfg.config_write(pcie_id, 0x20, window_dword(*mem))
    await cfg.config_write(pcie_id, 0x24, window_dword(pref[0] & 0xFFFF_FFFF, pref[1] & 0xFFFF_FFFF))
    await cfg.config_write(pcie_id, 0x28, pref[0] >> 32)
    await cfg.config_write(pcie_id, 0x2C, pref[1] >> 32)
    await cfg.config_write(pcie_id, DEV_CONTROL, DEV_CTL_512)
    await cfg.config_write(pcie_id, 0x04, command)


async def configure_switch(cfg, ports=(1, 2, 3, 4), endpoints=()):
    """Bus numbers, windows and Command enables for the standard address map."""
    await configure_bridge(cfg, PcieId(UP_BUS, 0, 0), UP_BUS, INTERNAL_BUS, LAST_BUS,
                           (mem_window(1)[0], mem_window(4)[1]), (pref_window(1)[0], pref_window(4)[1]))
    for port in ports:
        bus = secondary_bus(port)
        await configure_bridge(cfg, PcieId(INTERNAL_BUS, port - 1, 0), INTERNAL_BUS, bus, bus,
                               mem_window(port), pref_window(port))
    for port in endpoints:
        pcie_id = PcieId(secondary_bus(port), 0, 0)
        await cfg.config_write(pcie_id, 0x10, mem_window(port)[0])
        await cfg.config_write(pcie_id, 0x14, pref_window(port)[0] & 0xFFFF_FFFF)
        await cfg.config_write(pcie_id, 0x18, pref_window(port)[0] >> 32)
        await cfg.config_write(pcie_id, 0x04, CMD_MEMORY | CMD_MASTER)


# -----------------------------------------------------------------------------
# Raw TLP builders
# -----------------------------------------------------------------------------
def mem_write(address: int, payload: bytes, requester: PcieId = PcieId(0, 0, 0), tag: int = 0) -> bytes:
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64 if address > 0xFFFF_FFFF else TlpType.MEM_WRITE
    tlp.requester_id = requester
    tlp.tag = tag
    tlp.set_addr_be_data(address, payload)
    return bytes(tlp.pack())


def mem_read(address: int, length: int, requester: PcieId = PcieId(0, 0, 0), tag: int = 0) -> bytes:
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64 if address > 0xFFFF_FFFF else TlpType.MEM_READ
    tlp.requester_id = requester
    tlp.tag = tag
    tlp.set_addr_be(address, length)
    return bytes(tlp.pack())
