"""Cycle reference of the sync frame receiver, written from the interface
specification (Backbone time: Sync frames, Due cycle, Marks, Mode changes and
After a reset). Cycles are absolute bench cycles, so the reference knows
nothing of the unit's counter width."""

from dataclasses import dataclass, replace

VALID = 1 << 0
REJECTED = 1 << 1
LATE = 1 << 2
DUPLICATE = 1 << 3
OVERLAP = 1 << 4
MODE_DROP = 1 << 5

TPID = 0x8100
VERSION = 0x01
MIN_BYTES = 60
MAX_BYTES = 64
MAX_SPAN = 4096
DUE_DELAY = 8
BEAT_BYTES = 8


@dataclass(frozen=True)
class Config:
    backbone: bool = True
    mac_local: int = 0x02_00_5E_10_00_01
    vlan_en: bool = False
    vlan_vid: int = 0
    sync_ethertype: int = 0x88B6
    sync_group: int = 0x03_00_00_00_00_00
    sync_domain: int = 0
    permanence: int = 0x27100000
    clock_rate: int = 0x6CCCCD

    def but(self, **changes):
        return replace(self, **changes)


def due_offset(permanence, correction, rate):
    """Cycles from the first beat to the due, or None when the frame is late
    by its correction."""
    if correction >= permanence:
        return None
    return ((permanence - correction) * rate + (1 << 39)) >> 40


def sync_header(data, sync_ethertype):
    """(H, tagged) of a sync frame, None for any other frame."""
    if len(data) < 14:
        return None
    outer = int.from_bytes(data[12:14], "big")
    if outer == sync_ethertype:
        return 14, False
    if outer == TPID and len(data) >= 18 and int.from_bytes(data[16:18], "big") == sync_ethertype:
        return 18, True
    return None


def reject_reasons(data, bad, span, cfg):
    """Every rule a sync frame breaks, empty for a valid one."""
    header, tagged = sync_header(data, cfg.sync_ethertype)
    reasons = set()
    destination = int.from_bytes(data[0:6], "big")
    if destination not in (cfg.mac_local, cfg.sync_group):
        reasons.add("destination")
    if cfg.vlan_en:
        if not tagged or int.from_bytes(data[14:16], "big") & 0xFFF != cfg.vlan_vid:
            reasons.add("tag")
    elif tagged:
        reasons.add("tag")
    if bad:
        reasons.add("bad")
    if not MIN_BYTES <= len(data) <= MAX_BYTES:
        reasons.add("length")
    if span >= MAX_SPAN:
        reasons.add("span")
    if len(data) <= header + 1 or data[header] != VERSION:
        reasons.add("version")
    if len(data) <= header + 1 or data[header + 1] != cfg.sync_domain:
        reasons.add("domain")
    return reasons


@dataclass
class Verdict:
    known: int
    valid: bool
    reasons: set
    number: int = 0
    flags: int = 0
    correction: int = 0
    due: int | None = None
    late: bool = False


def judge_frame(data, bad, first, last, cfg):
    """Verdict of a frame whose first and last beats were taken in cycles
    `first` and `last`, or None when it is no sync frame."""
    found = sync_header(data, cfg.sync_ethertype)
    if found is None:
        return None
    header, _ = found
    known = last + DUE_DELAY
    reasons = reject_reasons(data, bad, last - first, cfg)
    if reasons:
        return Verdict(known, False, reasons)
    number = int.from_bytes(data[header + 4 : header + 8], "big")
    correction = int.from_bytes(data[header + 8 : header + 12], "big")
    offset = due_offset(cfg.permanence, correction, cfg.clock_rate)
    due = None if offset is None else first + offset
    late = due is None or due <= known
    return Verdict(known, True, set(), number, data[header + 2] & 0x3, correction, due, late)


class SyncReference:
    def __init__(self):
        self.reset()

    def reset(self):
        self.frame = None
        self.first = None
        self.known = {}
        self.waiting = None
        self.verdicts = []

    def busy(self):
        return self.frame is not None or bool(self.known) or self.waiting is not None

    def next_event(self):
        """First cycle in which an output can move without a new beat."""
        cycles = list(self.known)
        if self.waiting is not None:
            cycles.append(self.waiting.due)
        return min(cycles) if cycles else None

    def step(self, cycle, beat, cfg):
        """Outputs (evt, mark) of `cycle`, in which `beat` (data, keep, last,
        bad) is taken, or None. mark is (number, flags) or None."""
        evt = 0
        mark = None
        if self.waiting is not None:
            if not cfg.backbone:
                evt |= MODE_DROP
                self.waiting = None
            elif self.waiting.due == cycle:
                mark = (self.waiting.number, self.waiting.flags)

        verdict = self.known.pop(cycle, None)
        if verdict is not None:
            evt |= VALID if verdict.valid else REJECTED
            if verdict.valid and cfg.backbone:
                if verdict.late:
                    evt |= LATE
                elif self.waiting is not None:
                    evt |= DUPLICATE if self.waiting.number == verdict.number else OVERLAP
                else:
                    self.waiting = verdict
        if mark is not None:
            self.waiting = None

        if beat is not None:
            data, keep, last, bad = beat
            if self.frame is None:
                self.frame = bytearray()
                self.first = cycle
            kept = bin(keep).count("1") if last else BEAT_BYTES
            self.frame += bytes(data[:kept])
            if last:
                verdict = judge_frame(bytes(self.frame), bad, self.first, cycle, cfg)
                if verdict is not None:
                    self.known[verdict.known] = verdict
                    self.verdicts.append(verdict)
                self.frame = None
        return evt, mark
