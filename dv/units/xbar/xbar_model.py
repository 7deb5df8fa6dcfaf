# ports count from 0 here: output o is port o+1, and index n_links+1 is the
# tunnel port, reached through the per-input lanes

from dataclasses import dataclass, field

EOP = 0x100
EEP = 0x101


def is_end(char):
    return char & 0x100 != 0


@dataclass
class Packet:
    src: int
    tag: int
    seq: int
    mask: frozenset
    multi: bool
    chars: list
    granted: bool = False
    grant_cycle: int = -1
    spilled: bool = False
    dests: frozenset = frozenset()
    removed: frozenset = frozenset()
    seen: dict = field(default_factory=dict)

    @property
    def kind(self):
        if self.multi:
            return "distribution"
        return "unicast" if len(self.mask) == 1 else "group"


def make_chars(tag, seq, length, end, rng):
    payload = [rng.randrange(256) for _ in range(length - 3)]
    return [tag, (seq >> 8) & 0xFF, seq & 0xFF] + payload + [end]


class XbarModel:
    def __init__(self, n_links):
        self.n_links = n_links
        self.n_out = n_links + 1
        self.lane = n_links + 1
        self.packets = {}
        self.by_src = {}
        self.last_seq = {}
        self.errors = []
        self.cut_pieces = [0] * self.n_out
        self.whole = 0
        self.stats = {"unicast": 0, "group": 0, "distribution": 0, "removed": 0, "sunk": 0}

    def error(self, text):
        if len(self.errors) < 50:
            self.errors.append(text)

    def add(self, pkt):
        self.packets[(pkt.tag, pkt.seq)] = pkt
        self.by_src.setdefault(pkt.tag, []).append(pkt)

    def grant(self, pkt, running, cycle):
        """Apply the grant rules with `running` the set of running ports
        (outputs and the tunnel) in the decision cycle. Returns the members
        removed from a distribution packet."""
        pkt.granted = True
        pkt.grant_cycle = cycle
        live = frozenset(p for p in pkt.mask if p in running)
        self.stats[pkt.kind] += 1
        if pkt.multi:
            pkt.dests = live
            pkt.removed = pkt.mask - live
            self.stats["removed"] += len(pkt.removed)
            if not live:
                self.stats["sunk"] += 1
            return pkt.removed
        if not live:
            self.error(f"cycle {cycle}: {pkt.kind} packet {pkt.tag}/{pkt.seq} granted with no running port in {sorted(pkt.mask)}")
        pkt.dests = live
        return frozenset()

    def _find(self, tag, piece, port, cycle, start):
        if len(piece) >= 3:
            pkt = self.packets.get((tag, (piece[1] << 8) | piece[2]))
            return pkt
        # a cut piece too short to carry its sequence number belongs to the
        # latest packet granted from its source to this port before the
        # piece's first character left
        for pkt in reversed(self.by_src.get(tag, [])):
            if not pkt.granted or pkt.grant_cycle >= start:
                continue
            if port in pkt.dests and port not in pkt.seen and pkt.chars[: len(piece)] == piece:
                if pkt.kind == "group" and pkt.seen:
                    continue
                return pkt
        return None

    def deliver(self, port, piece, whole, cycle, start=None):
        """A piece of a packet left `port`, its first character in cycle
        `start`: whole when it ended with its end marker, otherwise cut short
        by a link stop."""
        if not piece:
            return
        tag = piece[0]
        if is_end(tag):
            self.error(f"cycle {cycle}: port {port + 1} sent an end marker with no packet")
            return
        pkt = self._find(tag, piece, port, cycle, cycle if start is None else start)
        if pkt is None:
            self.error(f"cycle {cycle}: port {port + 1} sent unknown characters {[hex(c) for c in piece[:8]]}")
            return
        where = f"cycle {cycle}: packet {pkt.tag}/{pkt.seq} ({pkt.kind}) at port {port + 1}"
        if not pkt.granted or pkt.grant_cycle >= cycle:
            self.error(f"{where} left before its grant")
            return
        expect = pkt.chars if whole else pkt.chars[: len(piece)]
        if piece != expect or (not whole and len(piece) >= len(pkt.chars)):
            self.error(f"{where} corrupted: {[hex(c) for c in piece[:8]]} expected {[hex(c) for c in expect[:8]]}")
            return
        if port not in pkt.dests:
            self.error(f"{where} is not one of its destinations {sorted(pkt.dests)}")
            return
        if port in pkt.seen or (pkt.kind == "group" and pkt.seen):
            self.error(f"{where} delivered twice")
            return
        pkt.seen[port] = "whole" if whole else "cut"
        key = (pkt.tag, port)
        if len(piece) >= 3:
            if key in self.last_seq and self.last_seq[key] >= pkt.seq:
                self.error(f"{where} out of order after {self.last_seq[key]}")
            self.last_seq[key] = pkt.seq
        if whole:
            self.whole += 1
        elif port == self.lane:
            self.error(f"{where} cut on a tunnel lane")
        else:
            self.cut_pieces[port] += 1

    def finish(self, drains, removed):
        """Compare the counted events with what the deliveries imply."""
        known = list(self.cut_pieces)
        ambiguous = [0] * self.n_out
        n_ambiguous = 0
        expect_removed = [0] * (self.n_out + 1)
        for pkt in self.packets.values():
            if pkt.granted and pkt.spilled:
                self.error(f"packet {pkt.tag}/{pkt.seq} both granted and spilled")
            if not pkt.granted:
                if not pkt.spilled:
                    self.error(f"packet {pkt.tag}/{pkt.seq} never granted nor spilled")
                continue
            for port in pkt.removed:
                expect_removed[port] += 1
            if pkt.kind == "group":
                if pkt.seen:
                    continue
                # a lane never drops, so a lost group packet went to an output
                outputs = pkt.dests - {self.lane}
                if not outputs:
                    self.error(f"group packet {pkt.tag}/{pkt.seq} never reached its tunnel lane")
                elif len(outputs) == 1:
                    known[next(iter(outputs))] += 1
                else:
                    n_ambiguous += 1
                    for port in outputs:
                        ambiguous[port] += 1
                continue
            for port in pkt.dests - set(pkt.seen):
                if port == self.lane:
                    self.error(f"packet {pkt.tag}/{pkt.seq} never reached its tunnel lane")
                else:
                    known[port] += 1
        for port in range(self.n_out):
            if not known[port] <= drains[port] <= known[port] + ambiguous[port]:
                self.error(f"port {port + 1}: {drains[port]} drain events, expected {known[port]} (+{ambiguous[port]} ambiguous)")
        if sum(drains[: self.n_out]) != sum(known) + n_ambiguous:
            self.error(f"{sum(drains)} drain events in total, expected {sum(known) + n_ambiguous}")
        if drains[self.lane] != 0:
            self.error(f"{drains[self.lane]} drain events on the tunnel port")
        if list(removed) != expect_removed:
            self.error(f"removed members {list(removed)}, expected {expect_removed}")
        return {
            "known_drains": sum(known),
            "ambiguous_drains": n_ambiguous,
        }
