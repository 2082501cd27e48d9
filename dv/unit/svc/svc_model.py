# =============================================================================
# svc_model.py : cycle model of the port services unit
# =============================================================================

PORTS = 5
DOWN  = range(1, PORTS)
WIRES = 4

# svc_evt_t, slot_wr_t and msg_gen_t, fields from the most significant
SVC_EVT  = [("kind", 3), ("intx", 2), ("power", 10), ("copies", 4)]
SLOT_WR  = [("ctl_wr", 4), ("cap_wr", 4), ("be", 4), ("data", 32)]
MSG_GEN  = [("port", 3), ("routing", 3), ("code", 8), ("req_id", 16), ("with_data", 1), ("data", 32)]
EVT_BITS = sum(width for _, width in SVC_EVT)

NONE, ASSERT, DEASSERT, PME_ACK, TURN_OFF, SLOT_POWER = range(6)

RT_LOCAL, RT_GATHER = 0b100, 0b101
CODE_ASSERT, CODE_DEASSERT, CODE_PME_ACK, CODE_SSPL = 0x20, 0x24, 0x1B, 0x50
SSPL_DATA = 0x19                       # value 19h in byte 0, scale 00b in byte 1

# Slot Control and Slot Status (68h)
ABP_EN, PFD_EN, MRLSC_EN, PDC_EN, CC_EN, HPI_EN = range(6)
AIC, PIC, PCC, DLLSC_EN, ASPL_DIS = 6, 8, 10, 12, 13
ABP, PFD, MRLSC, PDC, CC, MRLS, PDS, DLLSC = 16, 17, 18, 19, 20, 21, 22, 24
CTL_RW    = 0x37FF
STATUS_W1C = (1 << ABP) | (1 << PFD) | (1 << MRLSC) | (1 << PDC) | (1 << CC) | (1 << DLLSC)
CTL_RESET = 0x01C0
ENABLE_OF = {ABP: ABP_EN, PFD: PFD_EN, MRLSC: MRLSC_EN, PDC: PDC_EN, CC: CC_EN, DLLSC: DLLSC_EN}

# Slot inputs in synchronizer order
SLOT_INPUTS = ["attn", "fault", "mrl", "present"]

# Message request sources in round-robin order: INTx, PME_TO_Ack, then ports 1 to 4
REQ_INTX, REQ_PME = 0, 1
NUM_REQ = 2 + len(DOWN)


def bit(value: int, index: int) -> int:
    return (value >> index) & 1


def bridge_id(bridge: int, up_bus: int, internal_bus: int) -> int:
    return (up_bus << 8) if bridge == 0 else (internal_bus << 8) | ((bridge - 1) << 3)


def upstream_wire(port: int, wire: int) -> int:
    return (wire + port - 1) % WIRES


class SvcModel:
    def __init__(self, hotplug: bool, intx: bool):
        self.hotplug = hotplug
        self.intx = intx
        self.messages = []
        self.reset()

    def reset(self):
        self.stage1 = {k: {name: 0 for name in SLOT_INPUTS} for k in DOWN}
        self.synced = {k: {name: 0 for name in SLOT_INPUTS} for k in DOWN}
        self.prev = {k: {name: 0 for name in SLOT_INPUTS} for k in DOWN}
        self.link_prev = {k: 0 for k in DOWN}
        self.clocks = 0                 # edges since reset, for the settling of the pins
        self.ctl = {k: CTL_RESET for k in DOWN}
        self.status = {k: 0 for k in DOWN}
        self.sspl_owed = {k: 0 for k in DOWN}
        self.sspl_queued = {k: 0 for k in DOWN}
        self.wires = {k: [0] * WIRES for k in DOWN}
        self.sent = [0] * WIRES
        self.awaited = {k: 0 for k in DOWN}
        self.ack_owed = 0
        self.captured = 0
        self.msg = None                 # (kind, sel, req_id) while offered
        self.last = 0

    # -------------------------------------------------------------------------
    # Outputs, all from state
    # -------------------------------------------------------------------------
    def slot_ctl(self, k: int) -> int:
        if not self.hotplug:
            return 0
        return (self.status[k] | self.ctl[k] | (self.synced[k]["mrl"] << MRLS)
                | (self.synced[k]["present"] << PDS))

    def pending(self, k: int) -> int:
        if not (self.hotplug and self.intx):
            return 0
        if not bit(self.ctl[k], HPI_EN):
            return 0
        return int(any(bit(self.status[k], s) and bit(self.ctl[k], e) for s, e in ENABLE_OF.items()))

    def power_on(self, k: int) -> int:
        return int(not self.hotplug or not bit(self.ctl[k], PCC))

    def attn_ind(self, k: int) -> int:
        return (self.ctl[k] >> AIC) & 3 if self.hotplug else 0b11

    def power_ind(self, k: int) -> int:
        return (self.ctl[k] >> PIC) & 3 if self.hotplug else 0b01

    def msg_out(self) -> tuple[int, dict | None]:
        if self.msg is None:
            return 0, None
        kind, sel, req_id = self.msg
        out = dict(port=0, routing=RT_LOCAL, code=0, req_id=req_id, with_data=0, data=0)
        if kind == "assert":
            out["code"] = CODE_ASSERT + sel
        elif kind == "deassert":
            out["code"] = CODE_DEASSERT + sel
        elif kind == "pme_ack":
            out["code"] = CODE_PME_ACK
            out["routing"] = RT_GATHER
        else:
            out.update(port=sel, code=CODE_SSPL, with_data=1, data=SSPL_DATA)
        return 1, out

    # -------------------------------------------------------------------------
    # INTx aggregate, with each bridge's own interrupt on its INTA
    # -------------------------------------------------------------------------
    def aggregate(self, int_disable: dict) -> list[int]:
        agg = [0] * WIRES
        if not self.intx:
            return agg
        for k in DOWN:
            for w in range(WIRES):
                level = self.wires[k][w]
                if w == 0 and self.pending(k) and not int_disable[k]:
                    level = 1
                agg[upstream_wire(k, w)] |= level
        return agg

    # -------------------------------------------------------------------------
    # One clock edge
    # -------------------------------------------------------------------------
    def clock(self, events: list[dict], link_up: list[int], slot_in: dict, slot_wr: dict,
              int_disable: dict, bridge_ids: list[int], ready: int, local_ret: dict | None = None):
        fire = self.msg is not None and ready
        fired = self.msg if fire else None
        agg = self.aggregate(int_disable)

        # Requests and the choice
        reqs = [0] * NUM_REQ
        if self.intx:
            reqs[REQ_INTX] = int(agg != self.sent)
        reqs[REQ_PME] = int(self.ack_owed and not any(self.awaited.values()))
        for k in DOWN:
            reqs[REQ_PME + k] = self.sspl_owed[k] if self.hotplug else 0
        grant = None
        if self.msg is None and any(reqs):
            for step in range(1, NUM_REQ + 1):
                index = (self.last + step) % NUM_REQ
                if reqs[index]:
                    grant = index
                    break

        new_msg = self.msg
        if fire:
            kind, sel, _ = self.msg
            self.messages.append(self.msg_out()[1])
            if kind == "assert":
                self.sent[sel] = 1
            elif kind == "deassert":
                self.sent[sel] = 0
            new_msg = None
        if grant is not None:
            self.last = grant
            if grant == REQ_INTX:
                wire = min(w for w in range(WIRES) if agg[w] != self.sent[w])
                new_msg = ("assert" if agg[wire] else "deassert", wire, bridge_ids[0])
            elif grant == REQ_PME:
                new_msg = ("pme_ack", 0, bridge_ids[0])
            else:
                port = grant - REQ_PME
                new_msg = ("sspl", port, bridge_ids[port])

        # PME_TO_Ack gathering and captured power
        turn_off = events[0]["kind"] == TURN_OFF
        for k in DOWN:
            ack = events[k]["kind"] == PME_ACK
            copy = turn_off and bit(events[0]["copies"], k - 1)
            self.awaited[k] = int(bool(link_up[k]) and ((self.awaited[k] and not ack) or copy))
        if turn_off:
            self.ack_owed = 1
        elif grant == REQ_PME:
            self.ack_owed = 0
        if events[0]["kind"] == SLOT_POWER:
            self.captured = events[0]["power"]

        # Virtual wires
        if self.intx:
            for k in DOWN:
                kind = events[k]["kind"]
                wire = events[k]["intx"]
                if not link_up[k]:
                    self.wires[k] = [0] * WIRES
                elif kind == ASSERT:
                    self.wires[k][wire] = 1
                elif kind == DEASSERT:
                    self.wires[k][wire] = 0

        # Slots
        if self.hotplug:
            self.clock_slots(link_up, slot_in, slot_wr, grant)

            # One slot power message of a port in the store at most
            for k in DOWN:
                if fired is not None and fired[0] == "sspl" and fired[1] == k:
                    self.sspl_queued[k] = 1
                elif local_ret and local_ret.get(k):
                    self.sspl_queued[k] = 0

        self.msg = new_msg

    def clock_slots(self, link_up, slot_in, slot_wr, grant):
        byte_mask = sum(0xFF << (8 * b) for b in range(4) if bit(slot_wr["be"], b))

        # A 64h write merges with the port's message while it is on offer
        def offered(k: int) -> bool:
            return self.msg is not None and self.msg[0] == "sspl" and self.msg[1] == k
        for k in DOWN:
            synced, prev = self.synced[k], self.prev[k]
            ctl_wr = bit(slot_wr["ctl_wr"], k - 1)
            link_rise = link_up[k] and not self.link_prev[k] and self.clocks >= 3

            # Pin edges count once the synchronizer and the previous sample
            # both hold a sample taken after the reset
            events = 0
            settled = self.clocks >= 3
            if settled and synced["attn"] and not prev["attn"]:
                events |= 1 << ABP
            if settled and synced["fault"] and not prev["fault"]:
                events |= 1 << PFD
            if settled and synced["mrl"] != prev["mrl"]:
                events |= 1 << MRLSC
            if settled and synced["present"] != prev["present"]:
                events |= 1 << PDC
            if ctl_wr and slot_wr["be"] & 0b11:
                events |= 1 << CC
            if settled and link_up[k] != self.link_prev[k]:
                events |= 1 << DLLSC
            clear = (slot_wr["data"] & byte_mask & STATUS_W1C) if ctl_wr else 0
            self.status[k] = ((self.status[k] & ~clear) | events) & STATUS_W1C

            # Slot power owed, read before the write below changes Slot Control
            if not link_up[k]:
                self.sspl_owed[k] = 0
            elif (link_rise and not bit(self.ctl[k], ASPL_DIS) and not self.sspl_queued[k]) \
                    or (bit(slot_wr["cap_wr"], k - 1) and not self.sspl_queued[k] and not offered(k)):
                self.sspl_owed[k] = 1
            elif grant == REQ_PME + k:
                self.sspl_owed[k] = 0

            if ctl_wr:
                mask = CTL_RW & byte_mask
                self.ctl[k] = (self.ctl[k] & ~mask) | (slot_wr["data"] & mask)

            self.prev[k] = dict(synced)
            self.synced[k] = dict(self.stage1[k])
            self.stage1[k] = {name: slot_in[name][k] for name in SLOT_INPUTS}
            self.link_prev[k] = link_up[k]
        self.clocks += 1
