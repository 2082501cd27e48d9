# =============================================================================
# err_report_model.py : cycle model of the error reporting unit
# =============================================================================

PORTS    = 5
CNT_MAX  = 0xFFFF
COR, NONFATAL, FATAL = 0, 1, 2
MSG_CODE = {COR: 0x30, NONFATAL: 0x31, FATAL: 0x33}

# ing_evt_t and the other packed types, fields from the most significant
EVENTS   = ["malformed", "overflow", "ur_np", "ur_posted", "cpl_drop", "poisoned", "poisoned_cpl",
            "sys_err_rx"]
EVT      = [(name, 1) for name in EVENTS]
ERR_CFG  = [("bdf", 16), ("serr_en", 1), ("parity_resp", 1), ("bc_serr_en", 1), ("bc_parity_resp", 1),
            ("cor_rep_en", 1), ("nonfatal_rep_en", 1), ("fatal_rep_en", 1), ("ur_rep_en", 1),
            ("link_disable", 1)]
ERR_SET  = [("status", 16), ("sec_status", 16), ("dev_status", 4)]
ERR_CNT  = [("malformed", 16), ("unsupported", 16), ("flush_drop", 16), ("flush_ur", 16)]
MSG_GEN  = [("port", 3), ("routing", 3), ("code", 8), ("req_id", 16), ("with_data", 1), ("data", 32)]

# Register bits
DEV_COR, DEV_NONFATAL, DEV_FATAL, DEV_UR = 0, 1, 2, 3
MASTER_PE, SIGNALED_SERR, RECEIVED_SERR, DETECTED_PE = 8, 14, 14, 15


def bridge_id(bridge: int, up_bus: int, internal_bus: int) -> int:
    return (up_bus << 8) if bridge == 0 else (internal_bus << 8) | ((bridge - 1) << 3)


def messages_sent(event: str, cfg: dict) -> set:
    """Severities whose message the event asks for under the bridge's enables."""
    sent = set()
    if event in ("malformed", "overflow") and (cfg["fatal_rep_en"] or cfg["serr_en"]):
        sent.add(FATAL)
    if event == "ur_posted" and cfg["ur_rep_en"] and (cfg["nonfatal_rep_en"] or cfg["serr_en"]):
        sent.add(NONFATAL)
    if event == "ur_np" and cfg["ur_rep_en"] and cfg["cor_rep_en"]:
        sent.add(COR)
    if event == "cpl_drop" and cfg["cor_rep_en"]:
        sent.add(COR)
    return sent


def status_set(bridge: int, event: str | None, cfg: dict) -> dict:
    """Register bits one event sets, as the error table of the specification gives them."""
    out = dict(status=0, sec_status=0, dev_status=0)
    if event is None:
        return out
    dev = {"malformed": [DEV_FATAL], "overflow": [DEV_FATAL], "ur_posted": [DEV_UR, DEV_NONFATAL],
           "ur_np": [DEV_UR, DEV_COR], "cpl_drop": [DEV_COR]}.get(event, [])
    for bit in dev:
        out["dev_status"] |= 1 << bit
    side = "status" if bridge == 0 else "sec_status"
    parity = cfg["parity_resp"] if bridge == 0 else cfg["bc_parity_resp"]
    if event in ("poisoned", "poisoned_cpl"):
        out[side] |= 1 << DETECTED_PE
    if event == "poisoned_cpl" and parity:
        out[side] |= 1 << MASTER_PE
    if event == "sys_err_rx" and bridge != 0:
        out["sec_status"] |= 1 << RECEIVED_SERR
    if cfg["serr_en"] and messages_sent(event, cfg) & {NONFATAL, FATAL}:
        out["status"] |= 1 << SIGNALED_SERR
    return out


class ReportModel:
    """State after each clock edge; outputs of a cycle from that state and the cycle's inputs."""

    def __init__(self):
        self.counts = [dict(malformed=0, unsupported=0, flush_drop=0, flush_ur=0) for _ in range(PORTS)]
        self.core_reset()
        self.messages = []

    def core_reset(self):
        self.pending = [[False] * 3 for _ in range(PORTS)]
        self.offer = None                          # (bridge, severity, req_id)
        self.last = 0

    def sticky_reset(self):
        for counts in self.counts:
            for name in counts:
                counts[name] = 0

    def msg_out(self):
        if self.offer is None:
            return 0, None
        bridge, severity, req_id = self.offer
        return 1, dict(port=0, routing=0, code=MSG_CODE[severity], req_id=req_id, with_data=0, data=0)

    def clock(self, events: list, drops: list, flush_urs: list, cfgs: list, ready: bool):
        """Advance one cycle; events[b] is an event name or None."""
        fire = self.offer is not None and ready
        picked = None
        if self.offer is None:
            later = [b for b in range(PORTS) if any(self.pending[b]) and b > self.last]
            first = [b for b in range(PORTS) if any(self.pending[b])]
            order = later or first
            if order:
                bridge = order[0]
                severity = max(s for s in range(3) if self.pending[bridge][s])
                picked = (bridge, severity, cfgs[bridge]["bdf"])
        if fire:
            self.messages.append(self.offer)
            bridge, severity, _ = self.offer
            self.pending[bridge][severity] = False
            self.offer = None
        if picked is not None:
            self.offer = picked
            self.last = picked[0]

        for b in range(PORTS):
            event = events[b]
            if event is not None:
                for severity in messages_sent(event, cfgs[b]):
                    self.pending[b][severity] = True
                if event in ("malformed", "overflow"):
                    self.bump(b, "malformed")
                elif event in ("ur_np", "ur_posted", "cpl_drop"):
                    self.bump(b, "unsupported")
            if b != 0 and drops[b]:
                self.bump(b, "flush_drop")
            if b != 0 and flush_urs[b]:
                self.bump(b, "flush_ur")

    def bump(self, bridge: int, name: str):
        self.counts[bridge][name] = min(CNT_MAX, self.counts[bridge][name] + 1)
