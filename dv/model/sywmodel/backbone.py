import heapq
import struct
from dataclasses import dataclass, field, replace

from .slot import SLOT_LEAD, SlotConfig, SlotEngine

SYNC_VERSION = 0x01
TPID = 0x8100
ETHER_HEADER = 14
TAG_BYTES = 4
SYNC_MIN = 60
SYNC_MAX = 64
SPAN_LIMIT = 4096
KNOWN_DELAY = 8
PATH_DELAY = 4
# a received code sampled at the codec interface in cycle t is forwarded and
# reaches the slot engine in t + 2
CODE_DELAY = 2
NUMBER_MASK = 0xFFFFFFFF
HALF = 1 << 39
SHIFT = 40

IRQ_OUT_OF_SEQUENCE = 5
IRQ_MARK_LATE = 18
IRQ_SYNC_OVERLAP = 19

COUNTERS = ("valid", "rejected", "late", "duplicate", "overlap", "mode_drop")


@dataclass
class SyncConfig:
    """Backbone time registers and the tunnel's tag fields, as in force at a
    frame's last beat."""

    mac_local: int = 0x020000000001
    sync_group: int = 0x030000000000
    vlan_en: bool = False
    vlan_tci: int = 0
    sync_ethertype: int = 0x88B6
    domain: int = 0
    permanence: int = 0x27100000
    clock_rate: int = 0x6CCCCD

    @classmethod
    def from_registers(cls, values):
        """Fields from register values keyed by header name (MAC_LOCAL_LO,
        VLAN, SYNC_GROUP_HI, ...). Missing registers take their reset value."""
        from .regs import RESET

        regs = dict(RESET)
        regs.update(values)
        return cls(
            mac_local=(regs["MAC_LOCAL_HI"] & 0xFFFF) << 32 | regs["MAC_LOCAL_LO"] & NUMBER_MASK,
            sync_group=(regs["SYNC_GROUP_HI"] & 0xFFFF) << 32 | regs["SYNC_GROUP_LO"] & NUMBER_MASK,
            vlan_en=bool(regs["VLAN"] >> 16 & 1),
            vlan_tci=regs["VLAN"] & 0xFFFF,
            sync_ethertype=regs["SYNC_ETHERTYPE"] & 0xFFFF,
            domain=regs["SYNC_DOMAIN"] & 0xFF,
            permanence=regs["PERMANENCE"] & NUMBER_MASK,
            clock_rate=regs["CLOCK_RATE"] & 0x3FFFFFF,
        )


def build_sync_frame(*, number, correction, dst=0x030000000000, src=0x020000000002,
                     ethertype=0x88B6, version=1, domain=0, flags=0, vid=None,
                     length=60, pad=0) -> bytes:
    """Sync frame bytes without FCS, with an 802.1Q tag of TCI `vid` when it
    is given. `flags` fills the whole byte at H+2 (bits 7:2 are ignored by the
    receiver). The frame is padded with `pad` bytes, or cut, to `length`."""
    data = dst.to_bytes(6, "big") + src.to_bytes(6, "big")
    if vid is not None:
        data += struct.pack(">HH", TPID, vid & 0xFFFF)
    data += struct.pack(">HBBBBII", ethertype & 0xFFFF, version & 0xFF, domain & 0xFF,
                        flags & 0xFF, 0, number & NUMBER_MASK, correction & NUMBER_MASK)
    if len(data) < length:
        data += bytes([pad & 0xFF]) * (length - len(data))
    return data[:length]


def due_offset(permanence, correction, clock_rate):
    """floor(((P - c) * R + 2**39) / 2**40), or None when c >= P (late)."""
    permanence &= NUMBER_MASK
    correction &= NUMBER_MASK
    clock_rate &= 0x3FFFFFF
    if correction >= permanence:
        return None
    return ((permanence - correction) * clock_rate + HALF) >> SHIFT


def sync_header(data, sync_ethertype):
    """Offset H of the sync payload and the tag TCI (None untagged), or None
    when the frame is not a sync frame."""
    if len(data) < ETHER_HEADER:
        return None
    outer = int.from_bytes(data[12:14], "big")
    if outer == sync_ethertype:
        return ETHER_HEADER, None
    if outer != TPID or len(data) < ETHER_HEADER + TAG_BYTES:
        return None
    if int.from_bytes(data[16:18], "big") != sync_ethertype:
        return None
    return ETHER_HEADER + TAG_BYTES, int.from_bytes(data[14:16], "big")


def sync_fields(data, cfg):
    """(number, correction, flags) of a sync frame long enough to hold them."""
    start, _ = sync_header(data, cfg.sync_ethertype)
    number, correction = struct.unpack_from(">II", data, start + 4)
    return number, correction, data[start + 2] & 3


def reject_reason(data, bad, span, cfg):
    """First failed validity rule of a sync frame, None when it is valid."""
    start, tci = sync_header(data, cfg.sync_ethertype)
    destination = int.from_bytes(data[0:6], "big")
    if destination not in (cfg.mac_local, cfg.sync_group):
        return "address"
    if cfg.vlan_en and (tci is None or (tci & 0xFFF) != (cfg.vlan_tci & 0xFFF)):
        return "tag"
    if not cfg.vlan_en and tci is not None:
        return "tag"
    if bad:
        return "bad"
    if not SYNC_MIN <= len(data) <= SYNC_MAX:
        return "length"
    if span >= SPAN_LIMIT:
        return "span"
    if data[start] != SYNC_VERSION:
        return "version"
    if data[start + 1] != cfg.domain & 0xFF:
        return "domain"
    return None


def sync_verdict(data: bytes, bad: bool, span: int, cfg: SyncConfig) -> str:
    """'not_sync', 'rejected' or 'valid'. `span` is the last beat cycle less
    the first beat cycle."""
    if sync_header(bytes(data), cfg.sync_ethertype) is None:
        return "not_sync"
    return "rejected" if reject_reason(bytes(data), bad, span, cfg) else "valid"


@dataclass
class Mark:
    due: int
    number: int
    flags: int
    known: int = field(default=None, compare=False)


@dataclass
class SyncFrame:
    first: int
    last: int
    data: bytes
    bad: bool
    outcome: str = None

    @property
    def known(self):
        return self.last + KNOWN_DELAY


class SyncModel:
    """Sync path: frames in, verdicts, the waiting mark, marks out, counters
    and interrupts.

    Calls may come in any cycle order. Inputs in cycle order are applied at
    once. An input earlier than one already applied makes the model replay
    every input from the start, so an outcome returned by frame() can change
    when a mode change or register write at or before that frame's known
    cycle is given afterwards. The entries of `frames` always hold the final
    outcomes.

    Within one cycle a mode change comes first, then the due of a frame,
    and the waiting mark is handed out last."""

    def __init__(self, cfg: SyncConfig, backbone: bool = False):
        self.cfg = cfg
        self.initial_backbone = backbone
        self.inputs = []
        self.writes = []
        self.frames = []
        self._replay()

    # inputs
    def frame(self, first_cycle: int, last_cycle: int, data: bytes, bad: bool = False) -> str:
        """Outcome at last_cycle + 8: 'not_sync', 'rejected', 'valid' (not
        backbone mode), 'late', 'duplicate', 'overlap' or 'waiting'."""
        if last_cycle < first_cycle:
            raise ValueError(f"last beat {last_cycle} before first beat {first_cycle}")
        entry = SyncFrame(first_cycle, last_cycle, bytes(data), bad)
        self.frames.append(entry)
        self._add((entry.known, 1, len(self.inputs)), "frame", entry)
        return entry.outcome

    def set_mode(self, cycle: int, backbone: bool):
        """Mode change taking effect in `cycle`, the cycle after the APB
        write completes."""
        self._add((cycle, 0, len(self.inputs)), "mode", bool(backbone))

    def set_config(self, cycle: int, **values):
        """Register change taking effect in `cycle`. A frame uses the values
        in force at its last beat."""
        self.writes.append((cycle, len(self.writes), values))
        if any(f.last >= cycle for f in self.frames):
            self._replay()

    def _add(self, key, kind, payload):
        self.inputs.append((key, kind, payload))
        if self.newest is not None and key < self.newest:
            self._replay()
        else:
            self.newest = key
            self._apply(key, kind, payload)

    # replay
    def _replay(self):
        self.backbone = self.initial_backbone
        self.waiting = None
        self.handed = []
        self.counters = {name: 0 for name in COUNTERS}
        self.interrupts = set()
        self.events = []
        self.newest = None
        for key, kind, payload in sorted(self.inputs, key=lambda i: i[0]):
            self.newest = key
            self._apply(key, kind, payload)

    def config_at(self, cycle):
        cfg = self.cfg
        for start, _, values in sorted(self.writes, key=lambda w: w[:2]):
            if start <= cycle:
                cfg = replace(cfg, **values)
        return cfg

    def _count(self, cycle, name, irq=None):
        self.counters[name] += 1
        self.events.append((cycle, name))
        if irq is not None:
            self.interrupts.add(irq)

    def _hand_out(self, cycle):
        if self.waiting is not None and self.waiting.due < cycle:
            self.handed.append(self.waiting)
            self.waiting = None

    def _apply(self, key, kind, payload):
        cycle = key[0]
        self._hand_out(cycle)
        if kind == "mode":
            # a mark due in this cycle is handled by the new mode, so it is
            # dropped along with any mark still waiting
            if self.backbone and not payload and self.waiting is not None:
                self.waiting = None
                self._count(cycle, "mode_drop")
            self.backbone = payload
            return
        payload.outcome = self._judge(cycle, payload)

    def _judge(self, known, frame):
        cfg = self.config_at(frame.last)
        verdict = sync_verdict(frame.data, frame.bad, frame.last - frame.first, cfg)
        if verdict == "not_sync":
            return verdict
        if verdict == "rejected":
            self._count(known, "rejected")
            return verdict
        self._count(known, "valid")
        if not self.backbone:
            return "valid"

        # late first, then the waiting mark
        number, correction, flags = sync_fields(frame.data, cfg)
        offset = due_offset(cfg.permanence, correction, cfg.clock_rate)
        if offset is None or frame.first + offset <= known:
            self._count(known, "late", IRQ_MARK_LATE)
            return "late"
        if self.waiting is not None:
            if self.waiting.number == number:
                self._count(known, "duplicate")
                return "duplicate"
            self._count(known, "overlap", IRQ_SYNC_OVERLAP)
            return "overlap"
        self.waiting = Mark(frame.first + offset, number, flags, known)
        return "waiting"

    # results
    def marks(self, until=None):
        """Marks handed to the time-code unit, in due order. The mark still
        waiting is included when its due is not after `until` (None: always),
        which assumes that no mode change drops it."""
        result = list(self.handed)
        if self.waiting is not None and (until is None or self.waiting.due <= until):
            result.append(self.waiting)
        return result


def mark_kind(last, number):
    if number == (last + 1) & NUMBER_MASK:
        return "epoch"
    if number == last:
        return "duplicate"
    return "out_of_sequence"


class MarkRule:
    """Forwarding rule for marks in the time-code unit, with the time counter
    that received codes and master epochs share with it."""

    def __init__(self):
        self.last = 0
        self.counter = 0
        self.flags = 0
        self.counts = {"duplicate": 0, "out_of_sequence": 0}
        self.code_counts = {"out_of_sequence": 0, "ignored": 0}
        self.interrupts = set()
        self.sent = []
        self.jumps = []

    def enter_backbone(self):
        self.last = 0

    def handle(self, number: int, flags: int) -> str:
        """'epoch', 'duplicate' or 'out_of_sequence'."""
        number &= NUMBER_MASK
        kind = mark_kind(self.last, number)
        if kind == "duplicate":
            self.counts["duplicate"] += 1
            return kind
        if kind == "out_of_sequence":
            self.counts["out_of_sequence"] += 1
            self.interrupts.add(IRQ_OUT_OF_SEQUENCE)
        self.last = number
        self.counter = number & 0x3F
        self.flags = flags & 3
        return kind

    def receive(self, value: int, flags: int, mode: str) -> str:
        """A received time-code in its turn: 'epoch', 'equal',
        'out_of_sequence', or 'ignored' outside slave mode."""
        if mode != "slave":
            self.code_counts["ignored"] += 1
            return "ignored"
        value &= 0x3F
        if value == self.counter:
            return "equal"
        kind = "epoch" if value == (self.counter + 1) & 0x3F else "out_of_sequence"
        if kind == "out_of_sequence":
            self.code_counts["out_of_sequence"] += 1
            self.interrupts.add(IRQ_OUT_OF_SEQUENCE)
        self.counter = value
        self.flags = flags & 3
        return kind

    def master_epoch(self, flags: int):
        self.counter = (self.counter + 1) & 0x3F
        self.flags = flags & 3


def backbone_ideal_epoch_start(dispatch_cycle, permanence_cycles):
    """Published epoch start of a mark: planned dispatch + PERMANENCE + the
    4-cycle path delay. The mark is handled in its due cycle D, the epoch is
    published in D + 4 and the forwarded code leaves in D + 1."""
    return dispatch_cycle + permanence_cycles + PATH_DELAY


def value_at(changes, cycle, initial):
    """Value in force in `cycle` from (cycle, value) changes, a change
    counting from its own cycle."""
    value = initial
    for start, new in sorted(changes, key=lambda c: c[0]):
        if start <= cycle:
            value = new
    return value


def run_marks(marks, until, config=None, modes=(), mode="backbone", codes=(), tc_flags=()):
    """Drive a MarkRule and a SlotEngine from marks, received time-codes and
    time mode changes.

    `marks` are Mark objects (as SyncModel.marks() gives them), `modes` are
    (cycle, mode) pairs with mode 'slave', 'master' or 'backbone', and `mode`
    is the mode at cycle 0. `codes` are received time-codes as (cycle sampled
    at the codec interface, port, value, flags), and `tc_flags` are (cycle,
    CTRL.TC_FLAGS) changes, 0 before the first.

    Returns (engine, rule, log); each log entry is (due, number, flags, kind)
    of a mark. `rule.sent` lists every code the unit sends as (cycle, value,
    flags, port it came from or None): an epoch mark in due + 1, a master
    epoch in the cycle its start is published and a forwarded code in t + 2.
    `rule.jumps` holds the cycle in which each out-of-sequence mark or code
    is handled, each of which raises interrupt bit 5.

    Each received code takes its turn in t + 1 and is judged by the mode in
    force then. Codes are taken one at a time, so codes that meet in one
    cycle, a code that replaces a pending one and a code that waits a cycle
    behind a mark handled in its turn are not modelled here."""
    rule = MarkRule()
    engine = SlotEngine(config or SlotConfig(), master=mode == "master",
                        backbone=mode == "backbone")
    changes = list(modes)

    # events in cycle order: a mode change first, then a mark's handling or
    # arrival at the engine, then a received code in its turn
    queue = [(cycle, 0, n, "mode", name) for n, (cycle, name) in enumerate(changes)]
    queue += [(m.due, 1, len(queue) + n, "mark", m) for n, m in enumerate(marks)]
    queue += [(cycle + CODE_DELAY, 2, len(queue) + n, "code", (port, value, flags))
              for n, (cycle, port, value, flags) in enumerate(codes)]
    heapq.heapify(queue)
    order = len(queue)
    current = mode
    log = []
    seen = 0
    counted = None

    # a timer epoch that ends in the cycle master mode is entered is replaced
    # by the master's own epoch in that cycle, which sends one code
    def master_epochs():
        nonlocal seen, counted
        for epoch in engine.epochs[seen:]:
            if epoch.start == counted or value_at(changes, epoch.start, mode) != "master":
                continue
            counted = epoch.start
            rule.master_epoch(value_at(tc_flags, epoch.start, 0))
            rule.sent.append((epoch.start + SLOT_LEAD, rule.counter, rule.flags, None))
        seen = len(engine.epochs)

    while queue:
        cycle, _, _, kind, item = heapq.heappop(queue)
        engine.advance(cycle)
        master_epochs()
        if kind == "mode":
            if item == "backbone" and current != "backbone":
                rule.enter_backbone()
            current = item
            engine.set_mode(cycle, item)
        elif kind == "mark":
            if current != "backbone":
                raise ValueError(f"mark due {cycle} outside backbone mode")
            handled = rule.handle(item.number, item.flags)
            log.append((item.due, item.number & NUMBER_MASK, item.flags & 3, handled))
            if handled == "out_of_sequence":
                rule.jumps.append(cycle)
            if handled == "epoch":
                rule.sent.append((cycle + 1, rule.counter, rule.flags, None))
            if handled != "duplicate":
                heapq.heappush(queue, (cycle + 1, 1, order, "arrive", handled))
                order += 1
        elif kind == "arrive":
            if item == "epoch":
                engine.code(cycle)
            else:
                engine.jump(cycle)
        else:
            port, value, flags = item
            handled = rule.receive(value, flags, value_at(changes, cycle - 1, mode))
            if handled == "epoch":
                rule.sent.append((cycle, rule.counter, rule.flags, port))
                engine.code(cycle)
            elif handled == "out_of_sequence":
                rule.jumps.append(cycle - 1)
                engine.jump(cycle)
        master_epochs()
    engine.advance(until)
    master_epochs()
    return engine, rule, log
