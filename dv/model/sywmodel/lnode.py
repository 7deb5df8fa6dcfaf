from dataclasses import dataclass, field

from .routing import EEP

STREAMS = 4


@dataclass
class ProtocolMap:
    entries: dict = field(default_factory=dict)
    discards: int = 0

    def entry(self, identifier):
        return self.entries.get(identifier, (True, 0))

    def set(self, identifier, stream, valid=True):
        self.entries[identifier] = (valid, stream)

    @staticmethod
    def word(stream, valid):
        return stream & 3 | valid << 2

    def outcome(self, chars):
        """What output 25 does with a packet of these data characters:
        "deliver", "discard" (counted) or "empty" (an end marker alone,
        dropped uncounted)."""
        if not chars:
            return "empty"
        if len(chars) < 2 or not self.entry(chars[1])[0]:
            return "discard"
        return "deliver"

    def deliver(self, chars, end):
        """Stream and beats for a packet at output 25, or None when discarded.

        A beat is (tdata, tkeep, tlast, tuser). Every counted discard adds one
        to `discards`."""
        outcome = self.outcome(chars)
        if outcome == "discard":
            self.discards += 1
        if outcome != "deliver":
            return None
        return self.entry(chars[1])[1], pack_beats(chars, end == EEP)


def pack_beats(chars, eep):
    beats = []
    for offset in range(0, len(chars), 4):
        group = chars[offset : offset + 4]
        data = 0
        for lane, char in enumerate(group):
            data |= (char & 0xFF) << (8 * lane)
        last = offset + 4 >= len(chars)
        beats.append((data, (1 << len(group)) - 1, last, eep and last))
    return beats


def stream_packet(data, eep):
    """Characters of a local transmit packet: bytes and the end marker."""
    return list(data) + [EEP if eep else 0x100]


class TransportScheduler:
    """Which stream may start a packet, for one decision cycle.

    `waiting` is the set of streams with a packet offered, `row_cur` and
    `row_next` the published rows, `prio` the LN_PRIO field."""

    def __init__(self, local_port):
        self.local_port = local_port
        self.last = STREAMS - 1

    def _row_ok(self, mode, row, stream, waiting, prio):
        if mode == "whole_slot":
            proto = row >> self.local_port
            return bool(proto >> 2 & 1) and (proto & 3) == stream
        if not row >> (self.local_port - 1) & 1:
            return False
        level = prio >> (2 * stream) & 3
        for other in waiting:
            other_level = prio >> (2 * other) & 3
            if other_level > level or (other_level == level and other < stream):
                return False
        return True

    def may_start(self, stream, waiting, mode, synced=True, row_cur=0, row_next=0,
                  closing=False, prio=0):
        if mode == "off":
            return True
        if not synced:
            return False
        if not self._row_ok(mode, row_cur, stream, waiting, prio):
            return False
        return not closing or self._row_ok(mode, row_next, stream, waiting, prio)

    def round_robin(self, waiting):
        for step in range(1, STREAMS + 1):
            stream = (self.last + step) % STREAMS
            if stream in waiting:
                self.last = stream
                return stream
        return None
