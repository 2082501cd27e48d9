# =============================================================================
# queue_model.py : reference model of the ordering lists and stamps
# =============================================================================

from collections import deque

STAMP_W   = 11
STAMP_MOD = 1 << STAMP_W
CLS_P     = 0
CLS_NP    = 1
CLS_CPL   = 2
NUM_CLS   = 3
SRC_LOCAL = 5

DESC = [("cell0", 10), ("cell1", 10), ("dwords", 8), ("tx_data", 6), ("ro", 1),
        ("stamp_src", 3), ("stamp", 11), ("ret_src", 3), ("ret_cls", 2), ("ret_data", 6)]
DESC_BITS = sum(width for _, width in DESC)


class CheckError(AssertionError):
    pass


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} exceeds {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def reached(p_enq, p_deq, stamp):
    """No posted TLP enqueued ahead of the stamp is still listed.

    The stamp is at least as far behind P_enq as P_deq is, modulo the width.
    """
    return (p_enq - stamp) % STAMP_MOD >= (p_enq - p_deq) % STAMP_MOD


class QueueModel:
    """Lists per egress port and class, posted counts per egress port and source.

    Enqueues take effect one after another, and each takes P_enq of its port
    and source as its stamp before a posted TLP is counted. Dequeues of a cycle
    take effect before its enqueues.
    """

    def __init__(self, ports):
        self.ports   = ports
        self.sources = ports + 1
        self.lists   = [[deque() for _ in range(NUM_CLS)] for _ in range(ports)]
        self.p_enq   = [[0] * self.sources for _ in range(ports)]
        self.p_deq   = [[0] * self.sources for _ in range(ports)]
        self.p_deq_total = [[0] * self.sources for _ in range(ports)]
        self.enqueued = 0
        self.dequeued = 0

    def source_index(self, stamp_src):
        return self.ports if stamp_src == SRC_LOCAL else stamp_src

    def cycle(self, enqueues, dequeues):
        """Apply one cycle: enqueues as (port, cls, desc), dequeues as (port, cls)."""
        taken = []
        for port, cls in dequeues:
            lst = self.lists[port][cls]
            if not lst:
                raise CheckError(f"dequeue of empty list {port}/{cls}")
            desc = lst.popleft()
            taken.append((port, cls, desc))
            self.dequeued += 1
        for port, cls, desc in enqueues:
            entry = dict(desc)
            src = self.source_index(desc["stamp_src"])
            entry["stamp"] = self.p_enq[port][src]
            if cls == CLS_P:
                self.p_enq[port][src] = (self.p_enq[port][src] + 1) % STAMP_MOD
            self.lists[port][cls].append(entry)
            self.enqueued += 1
        for port, cls, desc in taken:
            if cls == CLS_P:
                src = self.source_index(desc["stamp_src"])
                self.p_deq[port][src] = (self.p_deq[port][src] + 1) % STAMP_MOD
                self.p_deq_total[port][src] += 1
        return taken

    def head(self, port, cls):
        lst = self.lists[port][cls]
        return lst[0] if lst else None

    def eligible(self, port, cls):
        desc = self.head(port, cls)
        if desc is None:
            return False
        if cls == CLS_P:
            return True
        if cls == CLS_CPL and desc["ro"]:
            return True
        src = self.source_index(desc["stamp_src"])
        return reached(self.p_enq[port][src], self.p_deq[port][src], desc["stamp"])

    def depth(self, port, cls):
        return len(self.lists[port][cls])
