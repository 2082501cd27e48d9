# =============================================================================
# bridge_regs.py : Type 1 header registers of one virtual bridge
# =============================================================================

# -----------------------------------------------------------------------------
# Header dword indices
# -----------------------------------------------------------------------------
REG_ID         = 0x00
REG_CMD_STATUS = 0x01
REG_CLASS      = 0x02
REG_HDR_TYPE   = 0x03
REG_BUS        = 0x06
REG_IO         = 0x07
REG_MEM        = 0x08
REG_PREF       = 0x09
REG_PREF_BASE  = 0x0A
REG_PREF_LIMIT = 0x0B
REG_IO_UPPER   = 0x0C
REG_INT_BRCTL  = 0x0F

CMD_IO_EN      = 1 << 0
CMD_MEM_EN     = 1 << 1
CMD_BUS_MASTER = 1 << 2
CMD_PARITY     = 1 << 6
CMD_SERR       = 1 << 8

IO_CAP_32BIT   = 0x1
PREF_CAP_64BIT = 0x1
CLASS_BRIDGE   = 0x060400

# Writable bits and known read bits per dword. A register absent here reads
# with no bit predicted, because its reset value and capability bits are
# implementation choices.
WRITABLE = {
    REG_CMD_STATUS: CMD_IO_EN | CMD_MEM_EN | CMD_BUS_MASTER | CMD_PARITY | CMD_SERR,
    REG_BUS:        0x00FFFFFF,
    REG_IO:         0x0000F0F0,
    REG_MEM:        0xFFF0FFF0,
    REG_PREF:       0xFFF0FFF0,
    REG_PREF_BASE:  0xFFFFFFFF,
    REG_PREF_LIMIT: 0xFFFFFFFF,
    REG_IO_UPPER:   0xFFFFFFFF,
}

KNOWN = {
    REG_CMD_STATUS: 0x000003FF,
    REG_CLASS:      0xFFFFFF00,
    REG_HDR_TYPE:   0xFFFFFF00,
    REG_BUS:        0xFFFFFFFF,
    REG_IO:         0x0000FFFF,
    REG_MEM:        0xFFFFFFFF,
    REG_PREF:       0xFFFFFFFF,
    REG_PREF_BASE:  0xFFFFFFFF,
    REG_PREF_LIMIT: 0xFFFFFFFF,
    REG_IO_UPPER:   0xFFFFFFFF,
}

RESET = {
    REG_CLASS:    CLASS_BRIDGE << 8,
    REG_HDR_TYPE: 0x01 << 16,
    REG_IO:       (IO_CAP_32BIT << 8) | IO_CAP_32BIT,
    REG_PREF:     (PREF_CAP_64BIT << 16) | PREF_CAP_64BIT,
}


# -----------------------------------------------------------------------------
# Bridge
# -----------------------------------------------------------------------------
class BridgeRegs:
    def __init__(self):
        self.regs = {}
        self.reset()

    def reset(self):
        self.regs = dict(RESET)

    def read(self, register):
        """Predicted read value and the mask of bits predicted."""
        mask = KNOWN.get(register, 0)
        return self.regs.get(register, 0) & mask, mask

    def write(self, register, value, first_be):
        if register not in WRITABLE:
            return
        byte_mask = 0
        for i in range(4):
            if first_be & (1 << i):
                byte_mask |= 0xFF << (8 * i)
        mask = WRITABLE[register] & byte_mask
        old = self.regs.get(register, 0)
        self.regs[register] = (old & ~mask) | (value & mask)

    # Command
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
        return self.sec_bus <= bus <= self.sub_bus
