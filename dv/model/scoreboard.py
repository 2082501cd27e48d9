# =============================================================================
# scoreboard.py : per-egress content and ordering checks
# =============================================================================

from .tlp_fields import CLS_P, CLS_NP, CLS_CPL, summary


class ScoreboardError(AssertionError):
    pass


GENERATED = ("ur", "config")


def passing_forbidden(earlier, later):
    """True when the later TLP of one source may not pass the earlier one."""
    if earlier.cls == CLS_CPL and later.cls == CLS_CPL:
        # Completions of different requests may pass each other, and only
        # forwarded completions keep their arrival order
        return earlier.kind not in GENERATED and later.kind not in GENERATED
    if earlier.cls == CLS_P:
        return not (later.cls == CLS_CPL and later.ro)
    if earlier.cls == CLS_NP:
        return later.cls == CLS_NP
    return later.cls == CLS_CPL


class Scoreboard:
    def __init__(self, model, log=None):
        self.model = model
        self.log = log
        self.seen = [0] * len(model.pending)
        self.errors = []
        self.passes = {}

    def _fail(self, text):
        self.errors.append(text)
        if self.log is not None:
            self.log.error(text)
        raise ScoreboardError(text)

    # -------------------------------------------------------------------------
    # Transmit
    # -------------------------------------------------------------------------
    def tx(self, port, tlp):
        """Match one TLP transmitted on a port against the model."""
        tlp = bytes(tlp)
        services = getattr(self.model, "services", None)
        if services is not None and services.claim(port, tlp):
            self.seen[port] += 1
            return None
        pending = self.model.pending[port]
        candidates = [expect for expect in pending if expect.matches(tlp)]

        if not candidates:
            again = [expect for expect in self.model.departed[port] if expect.matches(tlp)]
            if again:
                self._fail(f"port {port}: duplicate TLP {summary(tlp)}, already seen as {again[0].describe()}")
            listing = "\n  ".join(expect.describe() for expect in pending[:8]) or "none"
            self._fail(f"port {port}: unexpected TLP {summary(tlp)}\n"
                       f"  bytes {tlp.hex()}\n  pending on this port:\n  {listing}")

        # Identical TLPs are interchangeable, so take the first one in order
        chosen = None
        for expect in candidates:
            if not self._blockers(pending, expect):
                chosen = expect
                break
        if chosen is None:
            expect = candidates[0]
            blockers = "\n  ".join(other.describe() for other in self._blockers(pending, expect))
            self._fail(f"port {port}: ordering violated by {expect.describe()}\n"
                       f"  it passed earlier TLPs of the same source:\n  {blockers}")

        self._count_passes(pending, chosen)
        self.model.depart(chosen)
        self.seen[port] += 1
        if self.log is not None:
            self.log.debug(f"scoreboard port {port}: matched {chosen.describe()}")
        return chosen

    def _count_passes(self, pending, chosen):
        """Count the earlier TLPs of the same source that this one overtook, by class pair."""
        for other in pending:
            if other.source == chosen.source and other.seq < chosen.seq:
                key = (other.cls, chosen.cls)
                self.passes[key] = self.passes.get(key, 0) + 1

    def pass_counts(self):
        return dict(self.passes)

    @staticmethod
    def _blockers(pending, expect):
        return [other for other in pending
                if other.source == expect.source and other.seq < expect.seq and passing_forbidden(other, expect)]

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    def check_done(self):
        """Every expected TLP seen and every non-posted request served once."""
        lost = [expect for queue in self.model.pending for expect in queue]
        if lost:
            listing = "\n  ".join(expect.describe() for expect in lost[:16])
            more = f"\n  and {len(lost) - 16} more" if len(lost) > 16 else ""
            self._fail(f"{len(lost)} expected TLPs never transmitted:\n  {listing}{more}")
        if self.model.nonposted:
            listing = "\n  ".join(expect.describe() for expect in list(self.model.nonposted.values())[:16])
            self._fail(f"non-posted requests not forwarded or answered:\n  {listing}")

    def report(self):
        return ", ".join(f"port {port}: {count}" for port, count in enumerate(self.seen))
