from dataclasses import dataclass

from .classify import CLASSES, classify
from .routing import EEP

# window select of a passed packet beside its class number 0 to 3
WINDOW_PORT = "port"
WINDOW_NONE = "none"


@dataclass
class GuardConfig:
    enabled: bool = False
    fail_open: bool = False
    depth: int = 4
    interval: int = 0
    max_len: int = 0
    overrun: int = 0
    per_protocol: bool = False
    la_two: bool = False

    @classmethod
    def from_registers(cls, ctrl, bucket, max_len, overrun):
        return cls(
            enabled=bool(ctrl & 1),
            fail_open=bool(ctrl >> 1 & 1),
            depth=bucket & 0xFF,
            interval=bucket >> 16 & 0xFFFF,
            max_len=max_len & 0xFFFF,
            overrun=overrun & 0xFFFF,
            per_protocol=bool(ctrl >> 4 & 1),
            la_two=bool(ctrl >> 5 & 1),
        )


@dataclass(frozen=True)
class Snapshot:
    """State kept at the leading character of a per-protocol packet."""

    rules: bool
    synced: bool
    fail_open: bool
    allowed: bool
    classes: int


class Guard:
    """Guard of one link port.

    Slot rules need the published row and synced state of the cycle in which
    the leading character is accepted or the packet is granted. The bucket
    refill phase is taken from the cycle in which the guard was turned on."""

    def __init__(self, port, config=None, enabled_cycle=0):
        self.port = port
        self.config = config or GuardConfig()
        self.tokens = self.config.depth
        self.refill_from = enabled_cycle

    def turn_on(self, cycle, config):
        self.config = config
        self.tokens = config.depth
        self.refill_from = cycle

    def _refill(self, cycle):
        interval = self.config.interval
        if interval == 0:
            return
        gained = (cycle - self.refill_from) // interval
        if gained:
            self.tokens = min(self.config.depth, self.tokens + gained)
            self.refill_from += gained * interval

    def _take_token(self, cycle):
        """False when the bucket is active and empty."""
        self._refill(cycle)
        if self.config.interval:
            if self.tokens == 0:
                return False
            self.tokens -= 1
        return True

    def allows(self, row):
        return bool(row >> (self.port - 1) & 1)

    def verdict(self, cycle, scheduled, synced, row):
        """Verdict on a leading character accepted in `cycle` in the released
        mode: pass, slot, unsync or token."""
        if not self.config.enabled:
            return "pass"
        if scheduled:
            if not synced and not self.config.fail_open:
                return "unsync"
            if synced and not self.allows(row):
                return "slot"
        return "pass" if self._take_token(cycle) else "token"

    def window_open(self, scheduled, synced, row):
        """Start window of a grant, from the mode, the published sync state
        and the published row of the cycle in which the grant takes effect."""
        if not self.config.enabled or not scheduled:
            return True
        if not synced:
            return self.config.fail_open
        return self.allows(row)

    def cut_length(self, chars):
        """Data characters and end marker of a packet after the length rule."""
        limit = self.config.max_len
        if self.config.enabled and limit and len(chars) > limit:
            return list(chars[:limit]), EEP, True
        return list(chars), None, False

    # per-protocol mode
    def snapshot(self, scheduled, synced, row, classes):
        """State of the cycle of a per-protocol leading character. `classes`
        is the port's four class bits of the published current row."""
        return Snapshot(
            rules=self.config.enabled and scheduled,
            synced=synced,
            fail_open=self.config.fail_open,
            allowed=self.allows(row),
            classes=classes & 0xF,
        )

    def result(self, cycle, snapshot, classification):
        """Result of a per-protocol packet whose class is known in `cycle`:
        unsync, unclassified, class, token or pass. Only a packet that passed
        every other rule is charged a token."""
        if snapshot.rules and not snapshot.synced and not snapshot.fail_open:
            return "unsync"
        if snapshot.rules and snapshot.synced:
            if not classification.classified:
                return "unclassified"
            if not (snapshot.allowed and snapshot.classes >> classification.cls & 1):
                return "class"
        if self.config.enabled and not self._take_token(cycle):
            return "token"
        return "pass"

    def judge(self, cycle, snapshot, chars, guard_map):
        """Classification and result of a per-protocol packet from its
        characters as accepted, with the port's LA_TWO of its lead."""
        classification = classify(chars, self.config.la_two, guard_map)
        if classification is None:
            raise ValueError("the header of the packet is not complete")
        return classification, self.result(cycle, snapshot, classification)

    @staticmethod
    def select(classification):
        """Window select of a passed per-protocol packet."""
        return classification.cls if classification.classified else WINDOW_NONE

    def window_open_for(self, select, scheduled, synced, row, classes):
        """Start window of a grant, and the overrun window of a flowing
        packet, for a window select."""
        if select == WINDOW_PORT:
            return self.window_open(scheduled, synced, row)
        if not self.config.enabled or not scheduled:
            return True
        if select == WINDOW_NONE:
            return False
        if select not in range(CLASSES):
            raise ValueError(f"window select {select}")
        if not synced:
            return self.config.fail_open
        return self.allows(row) and bool(classes >> select & 1)


GUARD_COUNTERS = {
    "slot": "GUARD_SLOT",
    "unsync": "GUARD_UNSYNC",
    "token": "GUARD_TOKEN",
    "length": "GUARD_LENGTH",
    "overrun": "GUARD_OVERRUN",
    "class": "GUARD_CLASS",
    "unclassified": "GUARD_UNCLASSIFIED",
}

# discards that also count in the per-protocol counters of the link
PROTOCOL_COUNTERS = {"class": "CLASS", "unclassified": "UNCLASSIFIED"}
DISCARDS = ("slot", "unsync", "token", "class", "unclassified")
CUTS = ("length", "overrun")


def guard_counts(outcomes):
    """Expected guard counters from (port, outcome) pairs: global counters
    by name, and per port GUARD, CLASS and UNCLASSIFIED."""
    totals = {}
    ports = {}
    for port, outcome in outcomes:
        if outcome not in GUARD_COUNTERS:
            continue
        name = GUARD_COUNTERS[outcome]
        totals[name] = totals.get(name, 0) + 1
        counts = ports.setdefault(port, {"GUARD": 0, "CLASS": 0, "UNCLASSIFIED": 0})
        counts["GUARD"] += 1
        if outcome in PROTOCOL_COUNTERS:
            counts[PROTOCOL_COUNTERS[outcome]] += 1
    return totals, ports
