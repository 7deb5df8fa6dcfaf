"""Frame packing and a packet-level reference of the tunnel receiver."""

import struct

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

ETHERTYPE = 0x88B5
SYNC_ETHERTYPE = 0x88B6
VLAN_TPID = 0x8100
MAC_LOCAL = 0x020000000001
MAC_REMOTE = 0x020000000002
CELLS = 1024
CELL_BYTES = 64

EV_FRAME, EV_BAD, EV_IGNORED, EV_GAP, EV_ORPHAN = 0, 1, 2, 3, 4
EV_QUEUE_DROP, EV_NO_CELL, EV_EEP_END, EV_SPILL, EV_TIMEOUT = 5, 6, 7, 8, 9
EV_SPILL_TABLE = 10
N_EVENTS = 11
EOP, EEP = 0x100, 0x101


def mac_text(value):
    return ":".join(f"{(value >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))


def data_record(src, first, last, data, eep=False):
    header = (1 << 30) | (src << 25) | (int(first) << 24) | (int(last) << 23)
    header |= (int(eep and last) << 22) | len(data)
    return struct.pack(">I", header) + bytes(data) + bytes((-len(data)) % 4)


def tc_record(value, flags):
    return struct.pack(">I", (2 << 30) | (flags << 6) | value)


def frame(seq, records, dst=MAC_LOCAL, ethertype=ETHERTYPE, vid=None, version=2, count=None, flags=0, session=1):
    """Frame bytes without FCS, padded to 60 bytes. Bit 0 of `flags` is the
    restart flag."""
    if count is None:
        count = len(records)
    payload = bytes([version, flags]) + struct.pack(">HHH", seq, count, session) + b"".join(records)
    if vid is None:
        pkt = Ether(dst=mac_text(dst), src=mac_text(MAC_REMOTE), type=ethertype) / Raw(payload)
    else:
        pkt = (
            Ether(dst=mac_text(dst), src=mac_text(MAC_REMOTE), type=0x8100)
            / Dot1Q(vlan=vid, type=ethertype)
            / Raw(payload)
        )
    raw = bytes(pkt)
    return raw + bytes(max(0, 60 - len(raw)))


def cells_of(length):
    return max(1, (length + CELL_BYTES - 1) // CELL_BYTES)


class Route:
    """Routing table entry as the lookup port returns it for source 26."""

    def __init__(self, mask, delete=False, multi=False, valid=True, table_error=False):
        self.mask, self.delete, self.multi, self.valid = mask, delete, multi, valid
        self.table_error = table_error


class RxModel:
    """Receiver at packet level, written from the interface specification.

    Queue cell counts follow the unit's accounting: every queue and every
    open packet keep one cell in reserve. Counts are kept only with the
    outputs held (hold=True), where no reader frees a cell. Otherwise the
    readers are assumed to keep up and no limit is applied."""

    def __init__(self, n_links, table, limits=None, hold=False, allowed=None):
        self.n_links = n_links
        self.n_q = n_links + 2
        self.table = table
        self.allowed = (1 << self.n_q) - 1 if allowed is None else allowed
        self.limits = limits or [256] * self.n_q
        self.hold = hold
        self.ctx = {}
        self.expected = None
        self.session = 0
        self.tunnel_on = True
        self.sync_ethertype = SYNC_ETHERTYPE
        self.queues = {q: [] for q in range(1, self.n_q + 1)}
        self.count = {q: 1 for q in range(1, self.n_q + 1)}
        self.free = CELLS - self.n_q
        self.events = [0] * N_EVENTS
        self.tc = []

    def _end(self, src, eep, pending):
        ctx = self.ctx.pop(src, None)
        if ctx and ctx["state"] == "open":
            ctx["packet"]["end"] = EEP if eep else EOP
            if eep:
                pending[EV_EEP_END] += 1

    def tunnel_off(self):
        pending = [0] * N_EVENTS
        for src in list(self.ctx):
            self._end(src, True, pending)
        self.ctx.clear()
        self.expected = None
        self._apply_events(pending)

    def _apply_events(self, pending):
        for i, n in enumerate(pending):
            self.events[i] += n

    def route(self, address):
        """Queue, kept data offset and route, None for a spill, or "table" for
        a spill on an uncorrectable entry."""
        if 1 <= address <= self.n_links + 1:
            if not self.allowed >> (address - 1) & 1:
                return None
            return address, 1, 1 << (address - 1), False
        if address < 32:
            return None
        entry = self.table.get(address)
        if entry is not None and entry.table_error:
            return "table"
        if entry is None or not entry.valid or entry.mask == 0:
            return None
        if entry.mask & ~self.allowed:
            return None
        if entry.mask & (1 << (self.n_q - 1)):
            return None
        ports = [p for p in range(1, self.n_q + 1) if entry.mask >> (p - 1) & 1]
        skip = 1 if entry.delete else 0
        if entry.multi or len(ports) > 1:
            return self.n_q, skip, entry.mask, entry.multi
        return ports[0], skip, entry.mask, False

    def is_sync(self, raw):
        """A sync frame by its EtherType at byte 12, or at byte 16 behind a tag."""
        if len(raw) >= 14 and int.from_bytes(raw[12:14], "big") == self.sync_ethertype:
            return True
        return (
            len(raw) >= 18
            and int.from_bytes(raw[12:14], "big") == VLAN_TPID
            and int.from_bytes(raw[16:18], "big") == self.sync_ethertype
        )

    def receive(self, raw, bad=False, vlan=None, mac_local=MAC_LOCAL, ethertype=ETHERTYPE):
        """Apply one frame; returns 'sync', 'ignored', 'bad' or 'good'. A sync
        frame is discarded before the filter, uncounted and without effect."""
        if self.is_sync(raw):
            return "sync"
        if not self.tunnel_on or len(raw) < 14:
            self.events[EV_IGNORED] += 1
            return "ignored"
        dst = int.from_bytes(raw[0:6], "big")
        kind = int.from_bytes(raw[12:14], "big")
        head = 14
        ok = dst == mac_local
        if vlan is None:
            ok = ok and kind == ethertype and kind != 0x8100
        else:
            ok = ok and kind == 0x8100 and len(raw) >= 18
            if ok:
                tci = int.from_bytes(raw[14:16], "big")
                ok = (tci & 0xFFF) == vlan and int.from_bytes(raw[16:18], "big") == ethertype
            head = 18
        if not ok:
            self.events[EV_IGNORED] += 1
            return "ignored"
        records = self._parse(raw[head:])
        if bad or records is None:
            self.events[EV_BAD] += 1
            return "bad"
        seq, restart, session, records = records
        pending = [0] * N_EVENTS
        saved = self._save()
        # a new session is expected to start at number 0
        known = self.expected is not None
        new_session = known and (session != self.session or restart)
        gap = known and seq != (0 if new_session else self.expected)
        if gap:
            pending[EV_GAP] += 1
        if gap or new_session:
            for src in list(self.ctx):
                self._end(src, True, pending)
            self.ctx.clear()
        self.expected = (seq + 1) & 0xFFFF
        self.session = session
        tc = None
        for rec in records:
            if rec[0] == "tc":
                tc = rec[1:]
            else:
                self._record(*rec[1:], pending)
        del saved
        self._apply_events(pending)
        self.events[EV_FRAME] += 1
        if tc is not None:
            self.tc.append(tc)
        return "good"

    def _save(self):
        return None

    def _parse(self, payload):
        if len(payload) < 8 or payload[0] != 2:
            return None
        seq = int.from_bytes(payload[2:4], "big")
        restart = bool(payload[1] & 1)
        count = int.from_bytes(payload[4:6], "big")
        session = int.from_bytes(payload[6:8], "big")
        pos = 8
        records = []
        for _ in range(count):
            if pos + 4 > len(payload):
                return None
            header = int.from_bytes(payload[pos : pos + 4], "big")
            pos += 4
            kind = header >> 30
            if kind == 2:
                # at most one time-code record a frame
                if any(rec[0] == "tc" for rec in records):
                    return None
                records.append(("tc", header & 0x3F, (header >> 6) & 3))
                continue
            src = (header >> 25) & 0x1F
            length = header & 0x7FF
            if kind != 1 or src == 0 or src > self.n_links + 1 or length > 256:
                return None
            padded = (length + 3) & ~3
            if pos + padded > len(payload):
                return None
            data = payload[pos : pos + length]
            pos += padded
            records.append(("data", src, bool(header >> 24 & 1), bool(header >> 23 & 1), bool(header >> 22 & 1), data))
        return seq, restart, session, records

    def _take(self, queue, needed):
        if not self.hold:
            return None
        if self.count[queue] + needed > self.limits[queue - 1]:
            return EV_QUEUE_DROP
        if self.free < needed:
            return EV_NO_CELL
        self.count[queue] += needed
        self.free -= needed
        return None

    def _record(self, src, first, last, eep, data, pending):
        ctx = self.ctx.get(src)
        if first:
            if ctx and ctx["state"] == "open":
                self._end(src, True, pending)
            self.ctx.pop(src, None)
            if not data:
                return
            route = self.route(data[0])
            if route is None or route == "table":
                pending[EV_SPILL if route is None else EV_SPILL_TABLE] += 1
                if not last:
                    self.ctx[src] = {"state": "drop"}
                return
            queue, skip, mask, multi = route
            refused = self._take(queue, cells_of(len(data)) + (0 if last else 1))
            if refused is not None:
                pending[refused] += 1
                if not last:
                    self.ctx[src] = {"state": "drop"}
                return
            packet = {"data": bytearray(data[skip:]), "end": None, "mask": mask, "multi": multi, "src": src}
            self.queues[queue].append(packet)
            if last:
                packet["end"] = EEP if eep else EOP
            else:
                self.ctx[src] = {"state": "open", "packet": packet, "queue": queue}
            return
        if ctx is None:
            pending[EV_ORPHAN] += 1
            return
        if ctx["state"] == "drop":
            if last:
                del self.ctx[src]
            return
        if not data:
            if last:
                ctx["packet"]["end"] = EEP if eep else EOP
                del self.ctx[src]
            return
        refused = self._take(ctx["queue"], cells_of(len(data)) - 1 + (0 if last else 1))
        if refused is not None:
            self._end(src, True, pending)
            if not last:
                self.ctx[src] = {"state": "drop"}
            return
        ctx["packet"]["data"].extend(data)
        if last:
            ctx["packet"]["end"] = EEP if eep else EOP
            del self.ctx[src]

    def delivered(self, queue):
        """Packets a reader has sent in full: data bytes then end marker."""
        return [(bytes(p["data"]), p["end"]) for p in self.queues[queue] if p["end"] is not None]
