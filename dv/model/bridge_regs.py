# =============================================================================
# bridge_regs.py : configuration space model of one virtual bridge
# =============================================================================

import os
import re


def build_options(text=None):
    """HOTPLUG_EN and INTX_EN of the build under test, from the BUILD options (both 1 by default)."""
    text = os.environ.get("BUILD", "") if text is None else text

    def value(name):
        found = re.findall(rf"-G{name}=(\S+)", text)
        return not found or found[-1].strip("'\"") not in ("0", "1'b0", "1'h0", "'0")
    return value("HOTPLUG_EN"), value("INTX_EN")


HOTPLUG_EN, INTX_EN = build_options()

# -----------------------------------------------------------------------------
# Header dword indices
# -----------------------------------------------------------------------------
REG_ID         = 0x00
REG_CMD_STATUS = 0x01
REG_CLASS      = 0x02
REG_HDR_TYPE   = 0x03
REG_BAR0       = 0x04
REG_BAR1       = 0x05
REG_BUS        = 0x06
REG_IO         = 0x07
REG_MEM        = 0x08
REG_PREF       = 0x09
REG_PREF_BASE  = 0x0A
REG_PREF_LIMIT = 0x0B
REG_IO_UPPER   = 0x0C
REG_CAP_PTR    = 0x0D
REG_ROM        = 0x0E
REG_INT_BRCTL  = 0x0F

CMD_IO_EN      = 1 << 0
CMD_MEM_EN     = 1 << 1
CMD_BUS_MASTER = 1 << 2
CMD_PARITY     = 1 << 6
CMD_SERR       = 1 << 8
CMD_INT_DIS    = 1 << 10

STATUS_CAP_LIST = 1 << 20                        # Status bit 4
BC_PARITY       = 1 << 16                        # Bridge Control bit 0
BC_SERR         = 1 << 17                        # Bridge Control bit 1
BC_SEC_RESET    = 1 << 22                        # Bridge Control bit 6

IO_CAP_32BIT   = 0x1
PREF_CAP_64BIT = 0x1
CLASS_BRIDGE   = 0x060400
VENDOR_ID      = 0x0000                          # build parameter defaults
UP_DEVICE_ID   = 0x0001
DN_DEVICE_ID   = 0x0002
INT_PIN_A      = 0x01
STATUS_INT     = 1 << 19                         # Interrupt Status

# -----------------------------------------------------------------------------
# Capabilities
# -----------------------------------------------------------------------------
PM_CAP          = 0x40
EXP_CAP         = 0x50
VSEC_CAP        = 0x100

REG_PM_HEADER   = PM_CAP // 4                    # 0x40
REG_PMCSR       = PM_CAP // 4 + 1                # 0x44
REG_EXP_HEADER  = EXP_CAP // 4                   # 0x50
REG_DEV_CAP     = EXP_CAP // 4 + 1               # 0x54
REG_DEV_CTL     = EXP_CAP // 4 + 2               # 0x58
REG_LINK_CAP    = EXP_CAP // 4 + 3               # 0x5C
REG_LINK_CTL    = EXP_CAP // 4 + 4               # 0x60
REG_SLOT_CAP    = EXP_CAP // 4 + 5               # 0x64
REG_SLOT_CTL    = EXP_CAP // 4 + 6               # 0x68
REG_LINK_CAP2   = EXP_CAP // 4 + 11              # 0x7C
REG_LINK_CTL2   = EXP_CAP // 4 + 12              # 0x80

REG_VSEC_HEADER = VSEC_CAP // 4                  # 0x100
REG_VSEC_ID     = VSEC_CAP // 4 + 1              # 0x104
REG_CNT_MALFORMED   = VSEC_CAP // 4 + 2          # 0x108
REG_CNT_UNSUPPORTED = VSEC_CAP // 4 + 3          # 0x10C
REG_CNT_FLUSH_DROP  = VSEC_CAP // 4 + 4          # 0x110
REG_CNT_FLUSH_UR    = VSEC_CAP // 4 + 5          # 0x114
COUNTER_REGS    = (REG_CNT_MALFORMED, REG_CNT_UNSUPPORTED, REG_CNT_FLUSH_DROP, REG_CNT_FLUSH_UR)

LAST_REG        = 0x3FF                          # dword 0xFFC

TYPE_UPSTREAM   = 0b0101
TYPE_DOWNSTREAM = 0b0110
MPS_512         = 0b010
SPEED_GEN5      = 0b0101
SPEED_GEN4      = 0b0100
LINK_WIDTH      = 4

PMCSR_STATE     = 0x3
PMCSR_NO_SOFT   = 1 << 3
D0, D3HOT       = 0b00, 0b11

DEVCTL_REPORT   = 0x000F                         # Correctable, Non-Fatal, Fatal, UR enables
DEVCTL_RO_EN    = 1 << 4
DEVCTL_MPS      = 0x7 << 5
DEVCTL_EXT_TAG  = 1 << 8
DEVCTL_NO_SNOOP = 1 << 11
DEVCTL_MRRS     = 0x7 << 12
DEVSTA_ERRORS   = 0xF << 16                      # Device Status bits 0 to 3, RW1C

LINKCTL_DISABLE = 1 << 4
LINKCTL_CCC     = 1 << 6
LINKCTL_ES      = 1 << 7
LINKCTL2_RWS    = 0x3F                           # Target Link Speed, Enter Compliance, HASD

# Status and Secondary Status bits set by error reporting (RW1C). Reads leave
# them unpredicted unless a test asks for a strict read, because other tests
# raise them with their traffic.
ERROR_STATUS = {
    REG_CMD_STATUS: (1 << 24) | (1 << 30) | (1 << 31),
    REG_IO:         (1 << 24) | (1 << 30) | (1 << 31),
    REG_DEV_CTL:    DEVSTA_ERRORS,
}

# Bits neither predicted nor checked. The register tables leave none open.
OPEN = {}

# Identifiers come from build parameters, so only a strict read predicts their
# defaults
PARAMETER_BITS = {
    REG_ID: 0xFFFF_FFFF,
}


# Slot Capabilities: button, power controller, MRL sensor and both indicators
# present, hot-plug capable, 25 W, physical slot number k
SLOT_CAP_FIXED  = 0x1F | (1 << 6) | (0x19 << 7)


def slot_capabilities(index):
    return SLOT_CAP_FIXED | (index << 19)


def _byte_mask(first_be):
    mask = 0
    for lane in range(4):
        if first_be & (1 << lane):
            mask |= 0xFF << (8 * lane)
    return mask


# -----------------------------------------------------------------------------
# Bridge
# -----------------------------------------------------------------------------
class BridgeRegs:
    """Registers of bridge `index` (0 upstream, 1 to 4 downstream)."""

    def __init__(self, index=0, hotplug=None, intx=None):
        self.index = index
        self.hotplug = HOTPLUG_EN if hotplug is None else hotplug
        self.intx = INTX_EN if intx is None else intx
        self.link_up = True
        self.regs = {}
        self.slot = None                           # slot registers, attached by the hot-plug model
        self.reset()

    # -------------------------------------------------------------------------
    # Attributes per register
    # -------------------------------------------------------------------------
    @property
    def downstream(self):
        return self.index != 0

    @property
    def own_interrupt(self):
        """Interrupt Pin, Line, Disable and Status exist (downstream, both port services built)."""
        return self.downstream and self.hotplug and self.intx

    @property
    def max_speed(self):
        return SPEED_GEN4 if self.downstream else SPEED_GEN5

    def writable(self, register):
        """Bits a write stores (RW and RWS)."""
        table = {
            REG_CMD_STATUS: CMD_IO_EN | CMD_MEM_EN | CMD_BUS_MASTER | CMD_PARITY | CMD_SERR
                            | (CMD_INT_DIS if self.own_interrupt else 0),
            REG_HDR_TYPE:   0x0000_00FF,
            REG_BUS:        0x00FF_FFFF,
            REG_IO:         0x0000_F0F0,
            REG_MEM:        0xFFF0_FFF0,
            REG_PREF:       0xFFF0_FFF0,
            REG_PREF_BASE:  0xFFFF_FFFF,
            REG_PREF_LIMIT: 0xFFFF_FFFF,
            REG_IO_UPPER:   0xFFFF_FFFF,
            REG_INT_BRCTL:  (0xFF if self.own_interrupt else 0) | BC_PARITY | BC_SERR | BC_SEC_RESET,
            REG_PMCSR:      PMCSR_STATE,
            REG_DEV_CTL:    DEVCTL_REPORT | DEVCTL_RO_EN | DEVCTL_MPS | DEVCTL_EXT_TAG | DEVCTL_NO_SNOOP | DEVCTL_MRRS,
            REG_LINK_CTL:   LINKCTL_CCC | LINKCTL_ES | (LINKCTL_DISABLE if self.downstream else 0),
            REG_LINK_CTL2:  LINKCTL2_RWS,
        }
        return table.get(register, 0)

    def rw1c(self, register):
        return ERROR_STATUS.get(register, 0)

    def open_bits(self, register):
        return OPEN.get(register, 0)

    def reset_values(self):
        port_type = TYPE_DOWNSTREAM if self.downstream else TYPE_UPSTREAM
        slot = int(self.downstream and self.hotplug)
        link_cap = self.max_speed | (LINK_WIDTH << 4) | (self.index << 24)
        if self.downstream:
            link_cap |= 1 << 20
        device_id = DN_DEVICE_ID if self.downstream else UP_DEVICE_ID
        return {
            REG_ID:          (device_id << 16) | VENDOR_ID,
            REG_CMD_STATUS:  STATUS_CAP_LIST,
            REG_CLASS:       CLASS_BRIDGE << 8,
            REG_HDR_TYPE:    0x01 << 16,
            REG_IO:          (IO_CAP_32BIT << 8) | IO_CAP_32BIT,
            REG_PREF:        (PREF_CAP_64BIT << 16) | PREF_CAP_64BIT,
            REG_CAP_PTR:     PM_CAP,
            REG_INT_BRCTL:   (INT_PIN_A << 8) if self.own_interrupt else 0,
            REG_PM_HEADER:   0x0003_0000 | (EXP_CAP << 8) | 0x01,
            REG_PMCSR:       PMCSR_NO_SOFT,
            REG_EXP_HEADER:  (slot << 24) | (port_type << 20) | (2 << 16) | 0x10,
            REG_DEV_CAP:     (1 << 15) | (1 << 5) | MPS_512,
            REG_DEV_CTL:     (0b010 << 12) | DEVCTL_NO_SNOOP | DEVCTL_RO_EN,
            REG_LINK_CAP:    link_cap,
            REG_SLOT_CAP:    slot_capabilities(self.index) if slot else 0,
            REG_LINK_CAP2:   (0b0011111 if not self.downstream else 0b0001111) << 1,
            REG_LINK_CTL2:   self.max_speed,
            REG_VSEC_HEADER: 0x0001_000B,
            REG_VSEC_ID:     0x0180_0001,
        }

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def reset(self):
        """Block reset: every register, sticky ones included."""
        self.regs = self.reset_values()

    def core_reset(self):
        """Upstream link-down reset: sticky fields keep their value."""
        sticky = self.regs.get(REG_LINK_CTL2, 0) & LINKCTL2_RWS
        self.regs = self.reset_values()
        self.regs[REG_LINK_CTL2] = (self.regs[REG_LINK_CTL2] & ~LINKCTL2_RWS) | sticky

    # -------------------------------------------------------------------------
    # Access
    # -------------------------------------------------------------------------
    def _dynamic(self, register):
        """Read-only bits that follow state: Link Status, Slot Control and Status, Interrupt Status."""
        if self.slot is not None and register in (REG_SLOT_CTL, REG_CMD_STATUS):
            return self.slot.dynamic(register)
        if register != REG_LINK_CTL:
            return 0, 0
        mask = (0xF << 16) | (0x3F << 20) | (1 << 29)
        if not self.link_up:
            return 0, mask
        value = (self.max_speed << 16) | (LINK_WIDTH << 20)
        if self.downstream:
            value |= 1 << 29
        return value, mask

    def read(self, register, strict=False):
        """Predicted read value and the mask of bits predicted.

        A strict read also predicts the error status bits as the model holds
        them (clear unless set through set_status).
        """
        if register > LAST_REG:
            return 0, 0
        mask = 0xFFFF_FFFF & ~self.open_bits(register)
        if not strict:
            mask &= ~self.rw1c(register) & ~PARAMETER_BITS.get(register, 0)
        if register in COUNTER_REGS and not strict:
            mask &= 0xFFFF_0000
        dynamic_value, dynamic_mask = self._dynamic(register)
        value = (self.regs.get(register, 0) & ~dynamic_mask) | dynamic_value
        return value & mask, mask

    def write(self, register, value, first_be):
        if register > LAST_REG:
            return
        lanes = _byte_mask(first_be)
        old = self.regs.get(register, 0)
        mask = self.writable(register) & lanes
        new = (old & ~mask) | (value & mask)

        # PowerState takes D0 and D3hot only
        if register == REG_PMCSR and lanes & PMCSR_STATE and (value & PMCSR_STATE) not in (D0, D3HOT):
            new = (new & ~PMCSR_STATE) | (old & PMCSR_STATE)

        # Error status bits clear where ones are written
        new &= ~(value & self.rw1c(register) & lanes)
        self.regs[register] = new
        if self.slot is not None:
            self.slot.written(register, value, first_be)

    def set_status(self, register, bits):
        """Record error status bits raised by an event."""
        self.regs[register] = self.regs.get(register, 0) | (bits & self.rw1c(register))

    def set_counter(self, register, count):
        self.regs[register] = min(count, 0xFFFF)

    # -------------------------------------------------------------------------
    # Fields used by routing
    # -------------------------------------------------------------------------
    @property
    def command(self):
        return self.regs.get(REG_CMD_STATUS, 0) & 0xFFFF

    @property
    def io_en(self):
        return bool(self.command & CMD_IO_EN)

    @property
    def mem_en(self):
        return bool(self.command & CMD_MEM_EN)

    @property
    def bus_master(self):
        return bool(self.command & CMD_BUS_MASTER)

    @property
    def d3hot(self):
        return (self.regs.get(REG_PMCSR, 0) & PMCSR_STATE) == D3HOT

    @property
    def mps_bytes(self):
        """Largest payload the ingress accepts; encodings above 512 bytes check 512."""
        code = (self.regs.get(REG_DEV_CTL, 0) & DEVCTL_MPS) >> 5
        return 128 << min(code, MPS_512)

    @property
    def link_disable(self):
        return self.downstream and bool(self.regs.get(REG_LINK_CTL, 0) & LINKCTL_DISABLE)

    @property
    def sec_reset(self):
        return bool(self.regs.get(REG_INT_BRCTL, 0) & BC_SEC_RESET)

    # Bus numbers
    @property
    def pri_bus(self):
        return self.regs.get(REG_BUS, 0) & 0xFF

    @property
    def sec_bus(self):
        return (self.regs.get(REG_BUS, 0) >> 8) & 0xFF

    @property
    def sub_bus(self):
        return (self.regs.get(REG_BUS, 0) >> 16) & 0xFF

    # Windows, as inclusive byte ranges
    @property
    def io_window(self):
        io = self.regs.get(REG_IO, 0)
        upper = self.regs.get(REG_IO_UPPER, 0)
        base = ((upper & 0xFFFF) << 16) | ((io & 0xF0) << 8)
        limit = ((upper >> 16) << 16) | (((io >> 8) & 0xF0) << 8) | 0xFFF
        return base, limit

    @property
    def mem_window(self):
        mem = self.regs.get(REG_MEM, 0)
        base = (mem & 0xFFF0) << 16
        limit = ((mem >> 16) & 0xFFF0) << 16 | 0xFFFFF
        return base, limit

    @property
    def pref_window(self):
        pref = self.regs.get(REG_PREF, 0)
        base = (self.regs.get(REG_PREF_BASE, 0) << 32) | ((pref & 0xFFF0) << 16)
        limit = (self.regs.get(REG_PREF_LIMIT, 0) << 32) | (((pref >> 16) & 0xFFF0) << 16) | 0xFFFFF
        return base, limit

    def in_memory_windows(self, address):
        for base, limit in (self.mem_window, self.pref_window):
            if base <= limit and base <= address <= limit:
                return True
        return False

    def in_io_window(self, address):
        base, limit = self.io_window
        return base <= limit and base <= address <= limit

    def in_bus_range(self, bus):
        # A secondary bus number of 0 leaves the bridge unnumbered, and it claims
        # no bus. Enumeration numbers one bridge at a time, so its siblings still
        # hold 0 while completions for the root complex (bus 0) pass by.
        return self.sec_bus != 0 and self.sec_bus <= bus <= self.sub_bus
