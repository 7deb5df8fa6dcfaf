import struct
from dataclasses import dataclass, field, replace

from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

from .routing import EEP, EOP

VERSION = 0x02
MIN_FRAME = 60
SEGMENT_MAX = 256
HEADER_BYTES = 8
ETHER_HEADER = 14
TAG_BYTES = 4
TPID = 0x8100
REC_DATA = 0b01
REC_TCODE = 0b10
FLAG_RESTART = 0x01
CELL_BYTES = 64
CELLS = 1024
STAGE_FRAME = 128
LATENCY = 10


def mac_text(value):
    return ":".join(f"{value >> (40 - 8 * i) & 0xFF:02x}" for i in range(6))


def mac_value(text):
    return int(text.replace(":", ""), 16)


@dataclass
class TunnelConfig:
    local: int = 0x020000000001
    remote: int = 0x020000000002
    vlan_en: bool = False
    tci: int = 0
    ethertype: int = 0x88B5
    max_frame: int = 1514
    flush: int = 1024

    @staticmethod
    def clamp_max_frame(value):
        return min(max(value & 0x7FF, 64), 1518)

    @staticmethod
    def clamp_flush(value):
        return min(max(value & 0xFFFF, 256), 2600)


@dataclass
class DataRecord:
    source: int
    data: bytes
    first: bool = True
    last: bool = True
    eep: bool = False

    def header(self):
        return (
            REC_DATA << 30
            | (self.source & 0x1F) << 25
            | self.first << 24
            | self.last << 23
            | (self.eep and self.last) << 22
            | len(self.data)
        )


@dataclass
class TimeCodeRecord:
    value: int
    flags: int = 0

    def header(self):
        return REC_TCODE << 30 | (self.flags & 3) << 6 | (self.value & 0x3F)


@dataclass
class Frame:
    dst: int
    src: int
    ethertype: int
    vlan: int = None
    sequence: int = 0
    records: list = field(default_factory=list)
    version: int = VERSION
    count: int = None
    length: int = 0
    restart: bool = False
    session: int = 0


class FrameError(Exception):
    pass


def encode_records(records):
    body = b""
    for record in records:
        body += struct.pack(">I", record.header())
        if isinstance(record, DataRecord):
            body += bytes(record.data) + bytes(-len(record.data) % 4)
    return body


def build_frame(config, sequence, records, dst=None, src=None, ethertype=None,
                vlan=None, version=VERSION, count=None, pad=True, restart=False, session=0):
    """Frame bytes as the tunnel sends them, FCS excluded. `restart` marks the
    first frame of a session, and every frame carries its `session` number."""
    dst = config.remote if dst is None else dst
    src = config.local if src is None else src
    ethertype = config.ethertype if ethertype is None else ethertype
    if vlan is None and config.vlan_en:
        vlan = config.tci
    header = struct.pack(
        ">BBHHH", version, FLAG_RESTART if restart else 0, sequence & 0xFFFF,
        len(records) if count is None else count, session & 0xFFFF,
    )
    payload = header + encode_records(records)
    ether = Ether(dst=mac_text(dst), src=mac_text(src))
    if vlan is not None:
        packet = ether / Dot1Q(prio=vlan >> 13, dei=vlan >> 12 & 1, vlan=vlan & 0xFFF,
                               type=ethertype) / Raw(payload)
    else:
        ether.type = ethertype
        packet = ether / Raw(payload)
    data = bytes(packet)
    if pad and len(data) < MIN_FRAME:
        data += bytes(MIN_FRAME - len(data))
    return data


class ShortFrame(FrameError):
    pass


def parse_header(data):
    """Ethernet and 802.1Q fields through scapy, and the tunnel payload."""
    if len(data) < ETHER_HEADER:
        raise ShortFrame(f"frame of {len(data)} bytes ends in its Ethernet header")
    packet = Ether(bytes(data))
    frame = Frame(mac_value(packet.dst), mac_value(packet.src), packet.type, length=len(data))
    if packet.type == TPID and len(data) < ETHER_HEADER + TAG_BYTES:
        raise ShortFrame(f"frame of {len(data)} bytes ends in its 802.1Q tag")
    layer = packet.payload
    offset = ETHER_HEADER
    if packet.type == TPID and isinstance(layer, Dot1Q):
        frame.vlan = layer.prio << 13 | layer.dei << 12 | layer.vlan
        frame.ethertype = layer.type
        offset = ETHER_HEADER + TAG_BYTES
    return frame, bytes(data[offset:])


def parse_frame(data, strict=False):
    """Decode a frame. With `strict`, also check what a transmitter must
    produce: zero reserved flags, zero padding and the record count. A frame
    with more than one time-code record is malformed either way."""
    frame, payload = parse_header(data)
    if len(payload) < HEADER_BYTES:
        raise FrameError("no tunnel header")
    version, flags, sequence, count, session = struct.unpack(">BBHHH", payload[:8])
    frame.version, frame.sequence, frame.count = version, sequence, count
    frame.restart = bool(flags & FLAG_RESTART)
    frame.session = session
    if version != VERSION:
        raise FrameError(f"version {version:#x}")
    if strict and flags & ~FLAG_RESTART:
        raise FrameError("reserved flag bits not zero")
    offset = HEADER_BYTES
    while len(frame.records) < count:
        if offset + 4 > len(payload):
            raise FrameError(f"{len(frame.records)} records of {count}")
        (word,) = struct.unpack(">I", payload[offset : offset + 4])
        offset += 4
        kind = word >> 30
        if kind == REC_DATA:
            length = word & 0x7FF
            source = word >> 25 & 0x1F
            if length > SEGMENT_MAX:
                raise FrameError(f"data record of {length} bytes")
            # a record ends after its padding, and a frame cut inside the
            # padding is malformed too
            padded = length + (-length % 4)
            if offset + padded > len(payload):
                raise FrameError("record runs past the frame")
            if strict:
                if word >> 11 & 0x7FF:
                    raise FrameError(f"bad data record header {word:#010x}")
                pad = payload[offset + length : offset + padded]
                if any(pad):
                    raise FrameError("record padding not zero")
            frame.records.append(
                DataRecord(source, payload[offset : offset + length], bool(word >> 24 & 1),
                           bool(word >> 23 & 1), bool(word >> 22 & 1))
            )
            offset += padded
        elif kind == REC_TCODE:
            if strict and word & 0x3FFFFF00:
                raise FrameError(f"bad time-code record {word:#010x}")
            if any(isinstance(r, TimeCodeRecord) for r in frame.records):
                raise FrameError("second time-code record")
            frame.records.append(TimeCodeRecord(word & 0x3F, word >> 6 & 3))
        else:
            raise FrameError(f"record type {kind}")
    if strict:
        if any(payload[offset:]):
            raise FrameError("frame padding not zero")
        if len(data) < MIN_FRAME:
            raise FrameError(f"frame of {len(data)} bytes")
    return frame


class TunnelTxChecker:
    """Rebuilds the packets sent through the tunnel from the MAC's frames and
    checks the transmit rules on every frame.

    `session_base` follows TUN_SESSION.SESSION: a session takes the next
    number when it starts and writes it back. Call `restart` when the tunnel
    is turned on again and `reset` after a reset of the block.

    A test that writes the registers that shape a frame while frames are
    built calls `written` after each write. Every frame must then match one
    setting whole, never an earlier one than the frame before it used, and
    never one written after its own first beat."""

    def __init__(self, config, n_links, session_base=0):
        self.config = config
        self.n_links = n_links
        self.sequence = 0
        self.first = True
        self.open = {}
        self.packets = []
        self.time_codes = []
        self.frames = 0
        self.errors = []
        self.session_base = session_base & 0xFFFF
        self.session = None
        self.settings = None
        self.setting = 0

    def written(self, config, cycle=None):
        """A setting in force from `cycle` on, the cycle in which its write
        started, or from now when no cycles are given."""
        if self.settings is None:
            self.settings = [(replace(self.config), None)]
        self.settings.append((replace(config), cycle))

    def restart(self):
        self.sequence = 0
        self.first = True
        self.open = {}

    def reset(self):
        self.restart()
        self.session_base = 0

    def write_session(self, value):
        self.session_base = value & 0xFFFF

    def _error(self, text):
        self.errors.append(f"frame {self.frames}: {text}")

    def frame(self, data, cycle=None):
        self.frames += 1
        try:
            frame = parse_frame(data, strict=True)
        except FrameError as error:
            self._error(str(error))
            return None
        if self.settings is None:
            for error in shape_errors(frame, len(data), self.config):
                self._error(error)
        else:
            self._match_setting(frame, len(data), cycle)
        if frame.sequence != self.sequence:
            self._error(f"sequence {frame.sequence}, expected {self.sequence}")
        if frame.restart != self.first:
            self._error(f"restart flag {int(frame.restart)}, expected {int(self.first)}")
        if self.first:
            self.session = (self.session_base + 1) & 0xFFFF
            self.session_base = self.session
        if frame.session != self.session:
            self._error(f"session {frame.session}, expected {self.session}")
        self.sequence = (frame.sequence + 1) & 0xFFFF
        self.first = False
        for record in frame.records:
            if isinstance(record, TimeCodeRecord):
                self.time_codes.append((record.value, record.flags, cycle))
                continue
            if not 1 <= record.source <= self.n_links + 1:
                self._error(f"source port {record.source}")
            chars = self.open.get(record.source)
            if record.first:
                if chars is not None:
                    self._error(f"first segment of port {record.source} with a packet open")
                chars = []
            elif chars is None:
                self._error(f"continuation of port {record.source} without a first segment")
                chars = []
            chars += list(record.data)
            if record.last:
                self.packets.append((record.source, chars, EEP if record.eep else EOP, cycle))
                self.open.pop(record.source, None)
            else:
                if record.eep:
                    self._error("EEP flag on a segment that is not the last")
                self.open[record.source] = chars
        return frame

    def _match_setting(self, frame, length, cycle):
        last = len(self.settings) - 1
        if cycle is not None:
            while last > self.setting and self.settings[last][1] is not None \
                    and self.settings[last][1] >= cycle:
                last -= 1
        for index in range(self.setting, last + 1):
            if not shape_errors(frame, length, self.settings[index][0]):
                self.setting = index
                return
        tag = "untagged" if frame.vlan is None else f"tag {frame.vlan:#06x}"
        self._error(
            f"addresses {frame.dst:012x} {frame.src:012x}, ethertype {frame.ethertype:#06x}, "
            f"{tag}, {length} bytes: no setting {self.setting} to {last} of "
            f"{len(self.settings)} written matches"
        )


def shape_errors(frame, length, config):
    """Where a frame's header and size differ from one setting."""
    errors = []
    if frame.dst != config.remote or frame.src != config.local:
        errors.append(f"addresses {frame.dst:012x} {frame.src:012x}")
    if frame.ethertype != config.ethertype:
        errors.append(f"ethertype {frame.ethertype:#06x}")
    if (frame.vlan is not None) != config.vlan_en or (
        config.vlan_en and frame.vlan != config.tci
    ):
        errors.append(f"tag {frame.vlan}")
    if length > config.max_frame:
        errors.append(f"{length} bytes above the maximum {config.max_frame}")
    return errors


def turn_off_fates(lead, off, data, config):
    """What the transmitter may do with a lone packet for port 26 when the
    tunnel is turned off and later on again: sent whole in a frame, or
    spilled and counted once.

    `lead` is the cycle in which the packet's address was accepted, `off`
    the cycle in which the write that clears TUNNEL_EN completes (the tunnel
    is off from the next cycle) and `data` the number of its data
    characters. The packet is the only traffic of the tunnel, and the tunnel
    is on again before its head-of-line timeout."""
    if data > STAGE_FRAME or data + HEADER_BYTES + ETHER_HEADER + TAG_BYTES > config.max_frame:
        raise ValueError("only a packet that a flush alone sends is modelled")
    # granted only from a request of a cycle in which the tunnel runs, which
    # comes no earlier than the address and before the latency bound
    if off < lead:
        return frozenset({"sent"})
    # no frame starts before the oldest staged byte has waited FLUSH cycles
    if off >= lead + config.flush:
        return frozenset({"sent", "spilled"})
    if off >= lead + LATENCY - 1:
        return frozenset({"spilled"})
    return frozenset({"sent", "spilled"})


@dataclass
class RxContext:
    chars: list
    result: object
    discard: bool = False


class TunnelReceiver:
    """Receive side of the tunnel: filter, sequence, reassembly and routing.

    Each good frame is applied at commit. Delivered packets are listed per
    queue (1 to 25 direct, 26 for group-adaptive and distribution) with the
    characters that leave the router and their end marker. Queue limits,
    cell exhaustion and reader timing are not modelled."""

    def __init__(self, config, router):
        self.config = config
        self.router = router
        self.on = False
        self.expected = None
        self.session = 0
        self.contexts = {}
        self.queues = {p: [] for p in range(1, router.ports + 1)}
        self.time_codes = []
        self.counts = {}

    def _count(self, name, n=1):
        self.counts[name] = self.counts.get(name, 0) + n

    def set_on(self, on):
        if self.on and not on:
            for source in list(self.contexts):
                self._end_eep(source)
        if on and not self.on:
            self.expected = None
        self.on = on

    def _end_eep(self, source):
        context = self.contexts.pop(source, None)
        if context is None or context.discard:
            return
        self._count("eep_end")
        self._emit(context, EEP)

    def _emit(self, context, end):
        result = context.result
        chars = self.router.output_chars(context.chars, result)
        queue = result.ports[0] if result.kind == "unicast" else self.router.tunnel_port
        self.queues[queue].append((chars, end, result))

    def frame(self, data, bad=False):
        if not self.on:
            self._count("ignored")
            return "ignored"
        try:
            header, _ = parse_header(data)
        except ShortFrame:
            self._count("ignored")
            return "ignored"
        config = self.config
        tag_ok = (
            header.vlan is not None and (header.vlan & 0xFFF) == (config.tci & 0xFFF)
            if config.vlan_en
            else header.vlan is None
        )
        if header.dst != config.local or header.ethertype != config.ethertype or not tag_ok:
            self._count("ignored")
            return "ignored"
        if bad:
            self._count("bad")
            return "bad"
        try:
            frame = parse_frame(data)
        except FrameError:
            self._count("bad")
            return "bad"
        sources = [r.source for r in frame.records if isinstance(r, DataRecord)]
        if any(not 1 <= source <= self.router.local_port for source in sources):
            self._count("bad")
            return "bad"
        self._count("good")
        new_session = self.expected is not None and (
            frame.session != self.session or frame.restart
        )
        reference = 0 if new_session else self.expected
        gap = self.expected is not None and frame.sequence != reference
        if gap:
            self._count("gap")
        if gap or new_session:
            for source in list(self.contexts):
                self._end_eep(source)
        self.session = frame.session
        self.expected = (frame.sequence + 1) & 0xFFFF
        for record in frame.records:
            if isinstance(record, TimeCodeRecord):
                self.time_codes.append((record.value, record.flags))
                continue
            self._data(record)
        return "good"

    def _data(self, record):
        source = record.source
        data = list(record.data)
        if record.first:
            self._end_eep(source)
            # an empty first segment only ends the source's open packet
            if not data:
                return
            result = self.router.route(self.router.tunnel_port, data[0])
            if not result.spilled and self.router.tunnel_port in result.ports:
                result = type(result)("spill", reason="tunnel")
            context = RxContext(data, result, discard=result.spilled)
            if result.spilled:
                self._count("spill_table" if result.reason == "table" else "spill")
            if record.last:
                if not context.discard:
                    self._emit(context, EEP if record.eep else EOP)
            else:
                self.contexts[source] = context
            return
        context = self.contexts.get(source)
        if context is None:
            self._count("orphan")
            return
        context.chars += data
        if record.last:
            del self.contexts[source]
            if not context.discard:
                self._emit(context, EEP if record.eep else EOP)
