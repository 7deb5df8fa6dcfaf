"""Tunnel frame decoding and packet reassembly, written from the frame format
of the interface specification. scapy parses the Ethernet and 802.1Q headers,
the tunnel header and records are decoded here."""

import struct

from scapy.layers.l2 import Dot1Q, Ether

EOP = 0x100
EEP = 0x101
VERSION = 0x02
REC_DATA = 0b01
REC_TCODE = 0b10
MIN_FRAME = 60


class FrameError(Exception):
    pass


class Record:
    def __init__(self, kind, port=0, first=False, last=False, eep=False, data=b"", value=0, flags=0):
        self.kind = kind
        self.port = port
        self.first = first
        self.last = last
        self.eep = eep
        self.data = data
        self.value = value
        self.flags = flags

    def __repr__(self):
        if self.kind == REC_TCODE:
            return f"Record(tcode value={self.value} flags={self.flags})"
        return (
            f"Record(port={self.port} first={int(self.first)} last={int(self.last)} "
            f"eep={int(self.eep)} len={len(self.data)})"
        )


class Frame:
    def __init__(self, raw, start, end):
        self.raw = raw
        self.start = start
        self.end = end
        self.dst = None
        self.src = None
        self.tci = None
        self.ethertype = None
        self.sequence = None
        self.session = None
        self.restart = None
        self.records = []


def mac_text(value):
    return ":".join(f"{(value >> (40 - 8 * i)) & 0xFF:02x}" for i in range(6))


def round4(n):
    return (n + 3) & ~3


def decode(raw, start=0, end=0):
    """Decode one frame, raising FrameError on any departure from the format."""
    frame = Frame(raw, start, end)
    if len(raw) < MIN_FRAME:
        raise FrameError(f"frame of {len(raw)} bytes is below the minimum")
    ether = Ether(raw)
    frame.dst = ether.dst
    frame.src = ether.src
    if ether.type == 0x8100:
        if Dot1Q not in ether:
            raise FrameError("tag not parsed")
        tag = ether[Dot1Q]
        frame.tci = (tag.prio << 13) | (tag.dei << 12) | tag.vlan
        frame.ethertype = tag.type
        head = 18
    else:
        frame.ethertype = ether.type
        head = 14
    tunnel = raw[head:]
    if len(tunnel) < 8:
        raise FrameError("no tunnel header")
    version, flags, sequence, count, session = struct.unpack(">BBHHH", tunnel[:8])
    if version != VERSION or flags & 0xFE:
        raise FrameError(f"tunnel header {tunnel[:8].hex()}")
    frame.sequence = sequence
    frame.session = session
    frame.restart = bool(flags & 1)
    offset = 8
    for _ in range(count):
        if offset + 4 > len(tunnel):
            raise FrameError("record header past the frame")
        (word,) = struct.unpack(">I", tunnel[offset : offset + 4])
        kind = word >> 30
        if kind == REC_DATA:
            if (word >> 11) & 0x7FF:
                raise FrameError(f"data record reserved bits in {word:08x}")
            length = word & 0x7FF
            if length > 256:
                raise FrameError(f"segment of {length} bytes")
            port = (word >> 25) & 0x1F
            first = bool((word >> 24) & 1)
            last = bool((word >> 23) & 1)
            eep = bool((word >> 22) & 1)
            if eep and not last:
                raise FrameError("eep flag on a segment that is not last")
            body = tunnel[offset + 4 : offset + 4 + round4(length)]
            if len(body) != round4(length):
                raise FrameError("record data past the frame")
            if any(body[length:]):
                raise FrameError("record padding not zero")
            frame.records.append(Record(REC_DATA, port, first, last, eep, bytes(body[:length])))
            offset += 4 + round4(length)
        elif kind == REC_TCODE:
            if (word >> 8) & 0x3FFFFF:
                raise FrameError(f"time-code record reserved bits in {word:08x}")
            frame.records.append(Record(REC_TCODE, value=word & 0x3F, flags=(word >> 6) & 3))
            offset += 4
        else:
            raise FrameError(f"record type {kind}")
    if any(tunnel[offset:]):
        raise FrameError("frame padding not zero")
    expected_len = max(MIN_FRAME, head + offset)
    if len(raw) != expected_len:
        raise FrameError(f"frame of {len(raw)} bytes for {head + offset} bytes of content")
    return frame


class Reassembly:
    """Rebuilds the packets of every source port from the data records."""

    def __init__(self):
        self.open = {}
        self.packets = {}

    def reset(self):
        self.open = {}

    def apply(self, frame):
        for record in frame.records:
            if record.kind != REC_DATA:
                continue
            port = record.port
            if record.first:
                if port in self.open:
                    raise FrameError(f"port {port}: first segment while a packet is open")
                self.open[port] = bytearray()
            elif port not in self.open:
                raise FrameError(f"port {port}: continuation without a first segment")
            self.open[port] += record.data
            if record.last:
                data = bytes(self.open.pop(port))
                self.packets.setdefault(port, []).append((data, EEP if record.eep else EOP))
