import bisect
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge, Timer

from sched_common import (
    CODE_TO_PUBLISHED,
    WRITE_TO_EFFECT,
    WRITE_TO_GUARD_EFFECT,
    ApbWatch,
    SlotWatch,
    Timeline,
    configure_slots,
    finish,
    report,
    setup,
    swap_tables,
)
from sched_guard import ADDRESS, mask, wait_accepted
from sched_races import (
    DESTINATION,
    OFFSETS,
    SOURCES,
    GrantWatch,
    apb_latency,
    apply_at,
    closed_slot_target,
    release,
    release_with_code,
)
from sched_timing import send_code, to_cycle
from sywmodel import REGS
from sywmodel.classify import (
    GCNT_GUARD_CLASS,
    GCNT_GUARD_UNCLASSIFIED,
    PORT_CTRL_LA_TWO,
    PORT_CTRL_PER_PROTOCOL,
    GuardProtocolMap,
    class_counter_address,
    class_word_address,
    classify,
    find_identifier,
    guard_map_address,
    pack_class_words,
    unclassified_counter_address,
)
from sywmodel.guard import CUTS, DISCARDS, WINDOW_PORT, Guard, GuardConfig, guard_counts
from sywtb import EEP, EOP
from sywtb.links import CLOCK_PS
from sywtb.scoreboard import Scoreboard

# identifiers of the four classes, one that no entry maps, and the class
# that decoy entries carry
PIDS = {0: 0x21, 1: 0x5C, 2: 0x93, 3: 0xE7}
UNMAPPED = 0x77
DECOY_CLASS = 3

# header characters that can never be read as a source port of a tag
PATH_FILL = (25, 27, 29, 31)
SECOND = 200

DTS = 1024
LATENCY_LIMIT = 12
# a passed packet whose window stays open this long after its class is
# known, on an output with no other source, must be delivered
DELIVERY_MARGIN = 200
# an EEP of a cut leaves behind at most the two characters of the output
# stage, each a character time of the link
CUT_SLACK = 50


def class_mask(*classes):
    value = 0
    for c in classes:
        value |= 1 << c
    return value


# slot engine with the class masks

class ClassWatch(SlotWatch):
    """Published outputs of the slot engine with the class masks of the
    current row."""

    def __init__(self, dut):
        super().__init__(dut)
        self.row_class = Timeline()
        cocotb.start_soon(self._level(self.slot.row_cur_class, self.row_class))

    def classes(self, port, cycle):
        return self.row_class.at(cycle) >> (4 * (port - 1)) & 0xF

    def slot_index(self, cycle):
        starts = [c for c, _, _ in self.slot_starts]
        position = bisect.bisect_right(starts, cycle) - 1
        return None if position < 0 else self.slot_starts[position][1]


@dataclass
class Row:
    allowed: int
    classes: dict = field(default_factory=dict)


def published_errors(tb, watch, rows, start, end, label="schedule"):
    """The published row and class masks of every slot start between `start`
    and `end` against the table that the test wrote."""
    errors = []
    width = (1 << (tb.n + 1)) - 1
    checked = 0
    for cycle, index, _ in watch.slot_starts:
        if not start <= cycle <= end:
            continue
        want = rows[index]
        row = watch.row_cur.at(cycle + 1) & width
        classes = watch.row_class.at(cycle + 1)
        packed = sum((want.classes.get(link, 0) & 0xF) << (4 * (link - 1)) for link in range(1, tb.n + 1))
        if row != want.allowed & width or classes != packed:
            errors.append(f"{label}: slot {index} published in {cycle} with row {row:#x} classes "
                          f"{classes:#x}, table has {want.allowed & width:#x} and {packed:#x}")
        checked += 1
    if not checked:
        errors.append(f"{label}: no slot start between {start} and {end}")
    return errors[:8]


async def write_table(tb, rows):
    for r, row in enumerate(rows):
        await tb.write(REGS.SCHED_MASK(r), row.allowed)
        for g, word in enumerate(pack_class_words(row.classes, tb.n)):
            await tb.write(class_word_address(r, g), word)


# mode bits by cycle

@dataclass
class PortMode:
    guard: bool = False
    fail_open: bool = False
    per_protocol: bool = False
    la_two: bool = False


@dataclass
class ModeState:
    sched: bool = False
    ports: dict = field(default_factory=dict)

    def port(self, port):
        return self.ports.get(port, PortMode())


class Modes:
    """Mode bits in force by cycle, from the completion of each write.
    GUARD_EN, FAIL_OPEN and SCHED_EN act at the guards three cycles after the
    write completes, PER_PROTOCOL and LA_TWO in the cycle after."""

    def __init__(self, tb, apb):
        self.tb = tb
        self.apb = apb
        self.history = [(-1, ModeState())]
        self.changes = []

    def _record(self, effect, change):
        state = self.at(effect)
        new = ModeState(state.sched, {p: PortMode(**vars(m)) for p, m in state.ports.items()})
        change(new)
        position = bisect.bisect_right([c for c, _ in self.history], effect)
        self.history.insert(position, (effect, new))
        for index in range(position + 1, len(self.history)):
            later = self.history[index][1]
            change(later)
        self.changes.append(effect)

    async def sched(self, on):
        await self.tb.set_ctrl(sched=on)
        effect = self.apb.last_write(REGS.CTRL) + WRITE_TO_GUARD_EFFECT
        self._record(effect, lambda s: setattr(s, "sched", on))
        return effect

    async def port(self, port, guard=True, fail_open=False, per_protocol=True, la_two=False):
        value = (guard * REGS.PORT_CTRL_GUARD_EN | fail_open * REGS.PORT_CTRL_FAIL_OPEN
                 | REGS.PORT_CTRL_TC_RX_EN | REGS.PORT_CTRL_TC_TX_EN
                 | per_protocol * PORT_CTRL_PER_PROTOCOL | la_two * PORT_CTRL_LA_TWO)
        await self.tb.write(REGS.PORT_CTRL(port), value)
        done = self.apb.last_write(REGS.PORT_CTRL(port))

        def stamp(state):
            mode = state.ports.setdefault(port, PortMode())
            mode.per_protocol = per_protocol
            mode.la_two = la_two

        def rules(state):
            mode = state.ports.setdefault(port, PortMode())
            mode.guard = guard
            mode.fail_open = fail_open

        self._record(done + WRITE_TO_EFFECT, stamp)
        self._record(done + WRITE_TO_GUARD_EFFECT, rules)
        return done + WRITE_TO_GUARD_EFFECT

    def at(self, cycle):
        cycles = [c for c, _ in self.history]
        return self.history[bisect.bisect_right(cycles, cycle) - 1][1]

    def near_change(self, cycle, margin=4):
        return any(abs(cycle - c) <= margin for c in self.changes)


# packets

class ProtocolBoard(Scoreboard):
    """Scoreboard for packets with a protocol header. Each packet carries its
    source port and a sequence number after its identifier, and the position
    of that tag at the output is known from its header and its route. Packets
    too short for a tag are named by their whole output form."""

    def __init__(self, tb):
        super().__init__(tb)
        self.tag_at = {}
        self.short = {}

    def send(self, link, header, identifier=None, length=3, rng=None, end=EOP, body=None):
        seq = self.sequence.get(link, 0)
        self.sequence[link] = seq + 1
        chars = list(header) + ([] if identifier is None else [identifier])
        if body is None:
            chars += [link, seq >> 8 & 0xFF, seq & 0xFF]
            chars += [rng.randrange(256) for _ in range(max(0, length - 3))]
        else:
            chars += list(body)
        packet = self.tb.links.send(link, chars + [end], tag=(link, seq))
        entry = self.add(link, seq, chars, end, packet)
        out = self.tb.router.output_chars(chars, entry.result)
        if body is None:
            deleted = len(chars) - len(out)
            self.tag_at[entry.key] = len(header) + (identifier is not None) - deleted
        else:
            self.short[tuple(out)] = entry.key
        entry.header = list(header)
        entry.identifier = identifier
        entry.protocol = None
        return entry

    def _identify(self, chars):
        key = self.short.get(tuple(chars))
        if key is not None:
            return key
        for position in range(min(12, len(chars) - 2)):
            key = (chars[position], chars[position + 1] << 8 | chars[position + 2])
            if self.tag_at.get(key) == position:
                return key
        return None

    def drop(self, entry):
        """Takes a packet out of the generic checks, for a test that checks
        it by its own rule."""
        self.expected.pop(entry.key, None)


@dataclass
class Outcome:
    per_protocol: bool
    verdict: str
    select: object = None
    classification: object = None
    lead: int = None
    settle: int = None


def accepted_chars(packet):
    chars = [c for _, c in packet.accepted]
    if packet.cut is not None and (not chars or chars[-1] < 0x100):
        chars.append(EEP)
    return chars


class Bench:
    """Links, APB, slot engine watch, crossbar grants and the guard model of
    every link port for one test."""

    def __init__(self, tb, sb, rng, dut):
        self.tb = tb
        self.sb = sb
        self.rng = rng
        self.dut = dut
        self.watch = ClassWatch(dut)
        self.apb = ApbWatch(dut)
        self.grants = GrantWatch(dut)
        self.modes = Modes(tb, self.apb)
        self.guard_map = GuardProtocolMap()
        self.guards = {p: Guard(p, GuardConfig()) for p in range(1, tb.n + 1)}
        self.start = 0
        self.errors = []

    # configuration
    async def routes(self):
        for link in range(1, self.tb.n + 1):
            await self.tb.set_route(ADDRESS + link, [link])

    async def set_class(self, identifier, cls, valid=True):
        word = GuardProtocolMap.word(cls, valid)
        await self.tb.write(guard_map_address(identifier), word)
        self.guard_map.write(identifier, word)

    async def class_map(self):
        for cls, identifier in PIDS.items():
            await self.set_class(identifier, cls)

    async def decoy_map(self, keep):
        """Every identifier but those of `keep` maps to the decoy class, so a
        guard that reads the wrong character finds a class that the test
        never allows."""
        for identifier in range(256):
            if identifier in keep:
                await self.set_class(identifier, keep[identifier])
            elif identifier != UNMAPPED:
                await self.set_class(identifier, DECOY_CLASS)

    async def schedule(self, rows, master=True, sched=True, dts=DTS):
        await configure_slots(self.tb, dts, len(rows), k=2)
        await write_table(self.tb, rows)
        await swap_tables(self.tb)
        if master:
            await self.tb.set_ctrl(master=True)
            await self.tb.clocks(20)
        if sched:
            await self.modes.sched(True)
        if master:
            await self.wait_synced()

    async def wait_synced(self, limit=400):
        for _ in range(limit):
            status = await self.tb.read(REGS.STATUS)
            if status & REGS.STATUS_SYNCED and not status & REGS.STATUS_SWAP_PENDING:
                return
        self.errors.append(f"engine not synchronized with its tables, STATUS {status:#x}")

    async def clear(self):
        tb = self.tb
        await tb.clear_counters()
        for number in (GCNT_GUARD_CLASS, GCNT_GUARD_UNCLASSIFIED):
            await tb.write(REGS.GCNT(number), 0)
        for link in range(1, tb.n + 1):
            await tb.write(class_counter_address(link), 0)
            await tb.write(unclassified_counter_address(link), 0)
        await tb.write(REGS.IRQ_STATUS, 0xFFFFFFFF)
        self.start = tb.cycle

    # stimulus
    def send(self, link, header, identifier=None, length=3, end=EOP, body=None):
        return self.sb.send(link, header, identifier, length, self.rng, end, body)

    def address(self, dest):
        return ADDRESS + dest

    # expected values
    def evaluate(self, entry):
        """Outcome of one packet at its guard, from the modes at its leading
        character, the published state of that cycle and the model."""
        packet = entry.link_packet
        lead = packet.lead_cycle
        if lead is None:
            return None
        port = entry.source
        state = self.modes.at(lead)
        mode = state.port(port)
        guard = self.guards[port]
        guard.config.enabled = mode.guard
        guard.config.fail_open = mode.fail_open
        guard.config.per_protocol = mode.per_protocol
        guard.config.la_two = mode.la_two
        watch = self.watch
        synced = bool(watch.synced.at(lead))
        row = watch.row_cur.at(lead)
        if not mode.per_protocol:
            verdict = guard.verdict(lead, state.sched, synced, row)
            return Outcome(False, verdict, WINDOW_PORT if verdict == "pass" else None, lead=lead, settle=lead)
        chars = accepted_chars(packet)
        header = find_identifier(chars, mode.la_two)
        if not header.settled:
            raise AssertionError(f"packet {entry.key}: header not settled by {chars}")
        index = min(header.index, len(packet.accepted) - 1)
        settle = packet.accepted[index][0]
        snapshot = guard.snapshot(state.sched, synced, row, watch.classes(port, lead))
        classification = classify(chars, mode.la_two, self.guard_map)
        verdict = guard.result(settle, snapshot, classification)
        select = guard.select(classification) if verdict == "pass" else None
        return Outcome(True, verdict, select, classification, lead, settle)

    def window_at(self, port, select, cycle):
        state = self.modes.at(cycle)
        mode = state.port(port)
        guard = Guard(port, GuardConfig(enabled=mode.guard, fail_open=mode.fail_open))
        watch = self.watch
        return guard.window_open_for(select, state.sched, bool(watch.synced.at(cycle)),
                                     watch.row_cur.at(cycle), watch.classes(port, cycle))

    def open_span(self, port, select, start, limit):
        """Cycles from `start` for which the window of `select` stays open,
        at most `limit`."""
        for offset in range(limit):
            if not self.window_at(port, select, start + offset):
                return offset
        return limit

    def entries(self, ports=None):
        return sorted(
            (e for e in self.sb.expected.values()
             if e.link_packet is not None and e.link_packet.lead_cycle is not None
             and e.link_packet.lead_cycle >= self.start
             and (ports is None or e.source in ports)),
            key=lambda e: (e.source, e.link_packet.lead_cycle),
        )

    def judge(self, ports, must_deliver=True):
        """Evaluates every packet of `ports` in packet order, checks what left
        against the verdicts and returns the tally."""
        self.sb.collect()
        tally = {"verdicts": [], "kept_missing": {}, "delivered": 0, "by_class": {}}
        for entry in self.entries(ports):
            outcome = self.evaluate(entry)
            entry.protocol = outcome
            tally["verdicts"].append((entry.source, outcome.verdict))
            cls = outcome.classification.cls if outcome.classification else None
            key = (cls, outcome.verdict)
            tally["by_class"][key] = tally["by_class"].get(key, 0) + 1
            if outcome.verdict != "pass":
                for port in entry.deliveries:
                    self.errors.append(f"packet {entry.key}: {outcome.verdict} discard by the model"
                                       f" (lead in {outcome.lead}), left at {port}")
                continue
            if entry.result.spilled:
                continue
            if entry.deliveries:
                tally["delivered"] += 1
                continue
            tally["kept_missing"][entry.source] = tally["kept_missing"].get(entry.source, 0) + 1
            span = self.open_span(entry.source, outcome.select, outcome.settle, DELIVERY_MARGIN)
            if must_deliver and span >= DELIVERY_MARGIN:
                self.errors.append(
                    f"packet {entry.key}: passed (window {outcome.select}), window open for "
                    f"{DELIVERY_MARGIN} cycles from {outcome.settle}, not delivered")
        return tally

    def invariant(self, ports):
        """Every grant of the ports since the start must take effect in a
        cycle whose window, for the granted packet's select, is open. Grants
        are matched in order with the packets that left."""
        checked = 0
        for port in ports:
            grants = [c for c, p in self.grants.grants if p == port and c >= self.start]
            left = [e for e in self.entries([port]) if e.deliveries]
            if len(grants) != len(left):
                self.errors.append(f"port {port}: {len(left)} packets left, {len(grants)} grants seen")
                continue
            for cycle, entry in zip(grants, left):
                outcome = entry.protocol or self.evaluate(entry)
                if outcome.select is None:
                    continue
                checked += 1
                if cycle < entry.link_packet.lead_cycle:
                    self.errors.append(f"packet {entry.key}: grant in {cycle} before its lead")
                if not self.window_at(port, outcome.select, cycle):
                    state = self.modes.at(cycle)
                    self.errors.append(
                        f"packet {entry.key} (window {outcome.select}): granted in {cycle}, "
                        f"sched {state.sched}, guard {state.port(port).guard}, synced "
                        f"{self.watch.synced.at(cycle)}, row {self.watch.row_cur.at(cycle):#x}, "
                        f"classes {self.watch.classes(port, cycle):#x}")
        return checked

    # counters
    async def protocol_counters(self, link):
        return {
            "CLASS": await self.tb.read(class_counter_address(link)),
            "UNCLASSIFIED": await self.tb.read(unclassified_counter_address(link)),
        }

    async def counters(self):
        tb = self.tb
        totals = await tb.global_counters()
        totals["GUARD_CLASS"] = await tb.read(REGS.GCNT(GCNT_GUARD_CLASS))
        totals["GUARD_UNCLASSIFIED"] = await tb.read(REGS.GCNT(GCNT_GUARD_UNCLASSIFIED))
        ports = {}
        for link in range(1, tb.n + 1):
            ports[link] = {**await tb.port_counters(link), **await self.protocol_counters(link)}
        return totals, ports

    async def check_counters(self, tally, spills=None, extra=None, label=""):
        """Guard counters and interrupt bits 2 and 3 against the verdicts.
        `spills` gives the expected SPILL_WINDOW plus SPILL_TIMEOUT by port
        (default: the passed packets that did not leave). `extra` names
        other expected global counts."""
        totals, ports = await self.counters()
        want_totals, want_ports = guard_counts(tally["verdicts"])
        want_totals.update(extra or {})
        spills = tally["kept_missing"] if spills is None else spills
        prefix = f"{label}: " if label else ""
        for name in ("GUARD_SLOT", "GUARD_UNSYNC", "GUARD_TOKEN", "GUARD_LENGTH", "GUARD_OVERRUN",
                     "GUARD_CLASS", "GUARD_UNCLASSIFIED", "EEP_LINK", "SPILL_ADDR",
                     "SPILL_UNMAPPED", "SPILL_DENIED"):
            if totals[name] != want_totals.get(name, 0):
                self.errors.append(f"{prefix}counter {name} {totals[name]}, expected {want_totals.get(name, 0)}")
        window = totals["SPILL_WINDOW"] + totals["SPILL_TIMEOUT"]
        if window != sum(spills.values()):
            self.errors.append(f"{prefix}SPILL_WINDOW {totals['SPILL_WINDOW']} and SPILL_TIMEOUT "
                               f"{totals['SPILL_TIMEOUT']}, expected {sum(spills.values())} in all")
        for link, seen in ports.items():
            want = want_ports.get(link, {"GUARD": 0, "CLASS": 0, "UNCLASSIFIED": 0})
            cuts = sum(1 for p, v in tally["verdicts"] if p == link and v in CUTS)
            for name in ("GUARD", "CLASS", "UNCLASSIFIED"):
                if seen[name] != want[name]:
                    self.errors.append(f"{prefix}port {link}: {name} {seen[name]}, expected {want[name]}"
                                       + (f" ({cuts} cuts)" if cuts and name == "GUARD" else ""))
            if seen["SPILL"] != spills.get(link, 0):
                self.errors.append(f"{prefix}port {link}: SPILL {seen['SPILL']}, expected {spills.get(link, 0)}")
        irq = await self.tb.read(REGS.IRQ_STATUS)
        discards = any(v in DISCARDS for _, v in tally["verdicts"])
        cuts = any(v in CUTS for _, v in tally["verdicts"])
        if bool(irq & REGS.IRQ_GUARD_DROP) != discards:
            self.errors.append(f"{prefix}IRQ_STATUS guard discard bit {bool(irq & REGS.IRQ_GUARD_DROP)},"
                               f" expected {discards}")
        if bool(irq & REGS.IRQ_GUARD_CUT) != cuts:
            self.errors.append(f"{prefix}IRQ_STATUS guard cut bit {bool(irq & REGS.IRQ_GUARD_CUT)}, expected {cuts}")
        return totals, ports

    def scoreboard(self):
        self.sb.check()
        self.errors += self.sb.errors
        self.sb.errors = []

    async def check(self, ports, entries=(), wants=(), label=""):
        """Model verdicts, the test's plan for `entries`, the grants, the
        scoreboard and the counters, in that order. Returns the tally and the
        number of grants checked."""
        tally = self.judge(ports)
        want_verdicts(self, entries, wants, label)
        checked = self.invariant(ports)
        self.scoreboard()
        await self.check_counters(tally)
        return tally, checked


async def start(dut, seed):
    tb, _, rng = await setup(dut, seed=seed)
    sb = ProtocolBoard(tb)
    bench = Bench(tb, sb, rng, dut)
    await bench.routes()
    return bench


async def random_sources(bench, plan, until):
    """Packets of 3 to 30 data characters with random gaps from every link of
    `plan` ({link: (destination, identifiers)}), so that leading characters
    fall anywhere in the slots."""
    tb = bench.tb
    rng = bench.rng

    async def source(link, dest, identifiers):
        while tb.cycle < until:
            entry = bench.send(link, [bench.address(dest)], rng.choice(identifiers), rng.randint(3, 30))
            await wait_accepted(entry.link_packet, tb.dut.clk)
            gap = rng.choice([0, 0, rng.randint(1, 40), rng.randint(40, 600)])
            if gap:
                await Timer(gap * CLOCK_PS, unit="ps")

    tasks = [cocotb.start_soon(source(link, dest, ids)) for link, (dest, ids) in plan.items()]
    for task in tasks:
        await task


def slot_rows(n):
    """Five slots. Port 1 may send class k in slot k, port 2 classes k and
    k + 2. Slot 4 sets every class bit of ports 1 and 2 but not their
    allowed bits. Ports 3 and 4 have class bits that contradict their allowed
    bits, which a released-mode port must ignore."""
    rows = []
    for k in range(4):
        released = (3,) if k % 2 == 0 else (4,)
        rows.append(Row(mask(1, 2, *released, n + 1),
                        {1: class_mask(k), 2: class_mask(k, (k + 2) % 4),
                         3: 0 if 3 in released else 0xF, 4: 0 if 4 in released else 0xF}))
    rows.append(Row(mask(3, 4), {1: 0xF, 2: 0xF, 3: 0, 4: 0}))
    return rows


async def class_traffic(dut, seed, released_guarded):
    bench = await start(dut, seed)
    tb = bench.tb
    await bench.class_map()
    await bench.modes.port(1, guard=True, fail_open=False)
    await bench.modes.port(2, guard=True, fail_open=True)
    for port in (3, 4):
        await bench.modes.port(port, guard=released_guarded, fail_open=False, per_protocol=False)
    rows = slot_rows(tb.n)
    await bench.schedule(rows)
    await bench.clear()
    identifiers = list(PIDS.values()) * 3 + [UNMAPPED]
    plan = {1: (3, identifiers), 2: (4, identifiers), 3: (1, identifiers), 4: (2, identifiers)}
    first = tb.cycle
    await random_sources(bench, plan, tb.cycle + 40000)
    await tb.idle(timeout=100000)
    bench.errors += published_errors(tb, bench.watch, rows, first, tb.cycle)
    ports = [1, 2, 3, 4] if released_guarded else [1, 2]
    tally, checked = await bench.check(ports)
    report(tb, "grants checked at the crossbar entry", checked)
    report(tb, "outcomes by (class, verdict)", dict(sorted(tally["by_class"].items(), key=str)))
    report(tb, "passed but not delivered", tally["kept_missing"])
    return bench, tally


@cocotb.test()
async def test_class_slots(dut):
    """Random traffic from two per-protocol ports, each class in allowed and
    disallowed slots, a slot with the class bits set and the allowed bit
    clear, and unmapped identifiers."""
    bench, tally = await class_traffic(dut, 201, released_guarded=False)
    for cls in range(4):
        for verdict in ("pass", "class"):
            if not tally["by_class"].get((cls, verdict)):
                bench.errors.append(f"class {cls}: no packet with verdict {verdict}")
    if not tally["by_class"].get((None, "unclassified")):
        bench.errors.append("no unclassified packet")
    finish(bench.tb, bench.errors)


@cocotb.test()
async def test_released_beside(dut):
    """Guarded released-mode ports 3 and 4 beside per-protocol ports 1 and
    2. Their class bits contradict their allowed bits, and they must be
    judged by the allowed bit alone."""
    bench, tally = await class_traffic(dut, 212, released_guarded=True)
    released = [v for p, v in tally["verdicts"] if p in (3, 4)]
    if "slot" not in released or "pass" not in released:
        bench.errors.append(f"released ports saw verdicts {set(released)} only")
    if any(v in ("class", "unclassified") for v in released):
        bench.errors.append("the model gave a released-mode packet a class verdict")
    finish(bench.tb, bench.errors)


async def one_by_one(bench, sends, settle=300):
    """Sends packets one at a time, each after the previous one has been
    accepted and has had time to leave."""
    entries = []
    for link, header, identifier in sends:
        entry = bench.send(link, header, identifier)
        await wait_accepted(entry.link_packet, bench.tb.dut.clk)
        await bench.tb.clocks(settle)
        entries.append(entry)
    return entries


def want_verdicts(bench, entries, wants, label):
    """The test's intent against the model, so that a plan that no longer
    means what it says is caught."""
    for entry, want in zip(entries, wants):
        got = entry.protocol.verdict if entry.protocol else None
        if got != want:
            bench.errors.append(f"{label}: packet {entry.key} with header {entry.header} identifier "
                                f"{entry.identifier}: model verdict {got}, the test plans {want}")


def open_rows(n, classes=0b0001, slots=2):
    return [Row(mask(*range(1, n + 2)), {link: classes for link in range(1, n + 1)})] * slots


async def start_decoy(dut, seed):
    """Port 1 guarded per protocol, every slot open to class 0, and PIDS[0]
    the only identifier that maps to class 0."""
    bench = await start(dut, seed)
    await bench.decoy_map({PIDS[0]: 0})
    await bench.modes.port(1, guard=True)
    await bench.schedule(open_rows(bench.tb.n))
    await bench.clear()
    return bench


@cocotb.test()
async def test_identifier_positions(dut):
    """Identifiers after zero to six path characters, after one and after two
    logical addresses, and packets with none among their first eight
    characters. Only the identifier's class is allowed, and every other
    character value maps to a class that no slot allows."""
    bench = await start_decoy(dut, 202)
    tb = bench.tb
    good = PIDS[0]
    la = 0x40

    def fill(count):
        return [PATH_FILL[i % len(PATH_FILL)] for i in range(count)]

    sends = [(1, [bench.address(3)], good)]
    wants = ["pass"]
    for paths in range(1, 7):
        sends.append((1, [3] + fill(paths - 1) + [la], good))
        wants.append("pass")
    sends.append((1, [3] + fill(6) + [la], good))
    wants.append("unclassified")
    entries = await one_by_one(bench, sends)

    await bench.modes.port(1, guard=True, la_two=True)
    await tb.clocks(20)
    sends = [(1, [bench.address(3), SECOND], good), (1, [bench.address(3), 27], good),
             (1, [bench.address(3)], good)]
    wants += ["pass", "pass", "class"]
    for paths in range(1, 6):
        sends.append((1, [3] + fill(paths - 1) + [la, SECOND], good))
        wants.append("pass")
    sends.append((1, [3] + fill(5) + [la, SECOND], good))
    wants.append("unclassified")
    entries += await one_by_one(bench, sends)
    await tb.idle()

    await bench.check([1], entries, wants, "identifier positions")
    report(tb, "verdicts", [(e.header, e.protocol.verdict) for e in entries])
    finish(tb, bench.errors)


@cocotb.test()
async def test_end_before_identifier(dut):
    """An EOP and an inserted EEP before the identifier, a packet of path
    characters alone and an unmapped identifier, with the slot rules on and
    then off."""
    bench = await start_decoy(dut, 203)
    tb = bench.tb
    good = PIDS[0]
    dest = bench.address(3)
    entries = []
    wants = []

    async def single(header, identifier, body=None, want="pass", error_after=None, length=3):
        entry = bench.send(1, header, identifier, length=length, body=body)
        packet = entry.link_packet
        if error_after is not None:
            while len(packet.accepted) < error_after:
                await RisingEdge(tb.dut.clk)
            tb.links.error(1)
        await wait_accepted(packet, tb.dut.clk)
        await tb.clocks(300)
        entries.append(entry)
        wants.append(want)
        return entry

    await single([dest], None, body=[], want="unclassified")
    await single([3, PATH_FILL[0]], None, body=[], want="unclassified")
    cut = await single([dest], good, length=20, want="unclassified", error_after=1)
    await single([dest], UNMAPPED, want="unclassified")
    await single([dest], good)
    late_cut = await single([dest], good, length=20, error_after=6)

    await bench.modes.sched(False)
    await tb.clocks(20)
    await single([dest], UNMAPPED)
    await single([bench.address(4)], None, body=[], want="pass")
    await tb.idle()

    for entry, chars in ((cut, 1), (late_cut, 6)):
        if len(entry.link_packet.accepted) != chars:
            bench.errors.append(f"packet {entry.key}: link error after {len(entry.link_packet.accepted)}"
                                f" characters, the test plans {chars}")
    tally = bench.judge([1])
    want_verdicts(bench, entries, wants, "end before identifier")
    reasons = [e.protocol.classification.reason for e in entries[:4]]
    if reasons != ["end", "end", "end", "unmapped"]:
        bench.errors.append(f"model reasons {reasons}")
    bench.invariant([1])
    bench.scoreboard()
    await bench.check_counters(tally, extra={"EEP_LINK": 2})
    counters = await tb.port_counters(1)
    if counters["EEP"] != 2:
        bench.errors.append(f"port 1: EEP {counters['EEP']}, expected 2")
    report(tb, "verdicts", [(e.header, e.identifier, e.protocol.verdict) for e in entries])
    finish(tb, bench.errors)


@cocotb.test()
async def test_header_deletion(dut):
    """Identifiers after one and after two logical addresses whose routing
    entry deletes the header byte. The header is taken as it arrives."""
    bench = await start(dut, 206)
    tb = bench.tb
    good = PIDS[0]
    await tb.set_route(50, [3], delete=True)
    await tb.set_route(51, [4], delete=True)
    await bench.decoy_map({good: 0})
    await bench.modes.port(1, guard=True)
    await bench.modes.port(2, guard=True, la_two=True)
    await bench.schedule(open_rows(tb.n))
    await bench.clear()
    sends = [
        (1, [50], good),
        (1, [3, 50], good),
        (2, [51, SECOND], good),
        (2, [51, 27], good),
        (2, [4, 51, SECOND], good),
        (2, [51], good),
    ]
    wants = ["pass"] * 5 + ["class"]
    entries = await one_by_one(bench, sends)
    await tb.idle()
    tally = bench.judge([1, 2])
    want_verdicts(bench, entries, wants, "header deletion")
    for entry in entries[:5]:
        seen = entry.deliveries.get(entry.result.ports[0]) if entry.result.ports else None
        want = tb.router.output_chars(entry.chars, entry.result)
        if seen is not None and seen.chars[:len(entry.header) + 1] != want[:len(entry.header) + 1]:
            bench.errors.append(f"packet {entry.key}: header at the output {seen.chars[:4]}, expected {want[:4]}")
    bench.invariant([1, 2])
    bench.scoreboard()
    await bench.check_counters(tally)
    report(tb, "verdicts", [(e.header, e.protocol.verdict) for e in entries])
    finish(tb, bench.errors)


async def lead_at(bench, cycle, sends):
    """Packets whose leading characters are offered for `cycle`, from
    (link, header, identifier) or (link, header, identifier, length)."""
    await to_cycle(bench.tb, cycle - 2)
    return [bench.send(*send) for send in sends]


def straddle_errors(bench, entries, label, before, after):
    """Each packet must have its lead in a cycle for which `before` holds and
    its identifier in one for which `after` holds, or the trial missed the
    change it is about."""
    errors = []
    for entry in entries:
        packet = entry.link_packet
        header = find_identifier(accepted_chars(packet), False)
        if packet.lead_cycle is None or not header.found:
            errors.append(f"{label}: packet {entry.key} not accepted whole")
            continue
        lead = packet.lead_cycle
        pid = packet.accepted[header.index][0]
        if not before(entry.source, lead) or not after(entry.source, pid):
            errors.append(f"{label}: packet {entry.key} lead in {lead} and identifier in {pid} do not "
                          f"straddle the change")
    return errors


def next_epoch(bench, margin, slots):
    """First published epoch start at least margin cycles ahead, epochs of slots slots."""
    start = bench.watch.epoch_starts[-1]
    while start < bench.tb.cycle + margin:
        start += DTS * slots
    return start


@cocotb.test()
async def test_snapshot_at_lead(dut):
    """A bank swap, a loss and a gain of synchronization between leading
    characters and their identifiers. The state at the leading character
    decides, and the start window at the grant follows the new state."""
    bench = await start(dut, 204)
    tb = bench.tb
    watch = bench.watch
    await bench.class_map()
    await bench.modes.port(1, guard=True, fail_open=True)
    await bench.modes.port(2, guard=True, fail_open=False)
    everyone = mask(*range(1, tb.n + 2))
    bank_a = [Row(everyone, {1: class_mask(0), 2: class_mask(0)})] * 2
    bank_b = [Row(everyone, {1: class_mask(1), 2: class_mask(1)})] * 2
    await bench.schedule(bank_a)
    await write_table(tb, bank_b)
    await bench.clear()
    # three path characters put the identifier about 32 cycles after the lead
    headers = {1: [3, PATH_FILL[0], 0x40], 2: [4, PATH_FILL[1], 0x40]}
    trials = []

    async def record_trial(label, entries, before, after, wants):
        for entry in entries:
            await wait_accepted(entry.link_packet, tb.dut.clk)
        await tb.clocks(300)
        bench.errors += straddle_errors(bench, entries, label, before, after)
        trials.append((label, entries, wants))

    # swaps: the lead in the last slot of an epoch, the identifier in the
    # first slot of the next, which comes from the other bank
    for old, new, classes in ((bank_a, bank_b, (0, 1)), (bank_b, bank_a, (1, 0))):
        epoch = next_epoch(bench, 1500, 2)
        await to_cycle(tb, epoch - 1000)
        await swap_tables(tb)
        sends = [(1, headers[1], PIDS[classes[0]]), (2, headers[2], PIDS[classes[1]])]
        entries = await lead_at(bench, epoch - 12, sends)
        old_classes = old[0].classes[1]
        await record_trial("bank swap", entries,
                           lambda port, c: watch.classes(port, c) == old_classes,
                           lambda port, c: watch.classes(port, c) != old_classes,
                           ["pass", "class"])
        await write_table(tb, old)

    def synced(port, cycle):
        return watch.synced.at(cycle)

    def unsynced(port, cycle):
        return not watch.synced.at(cycle)

    async def master_change(label, master, before, after, wants):
        """Port 1 with class 1 and port 2 with class 0, master mode set to
        `master` between their leads and identifiers."""
        sends = [(1, headers[1], PIDS[1]), (2, headers[2], PIDS[0])]
        entries = [bench.send(*s) for s in sends]
        while any(e.link_packet.lead_cycle is None for e in entries):
            await RisingEdge(tb.dut.clk)
        await tb.set_ctrl(master=master)
        await record_trial(label, entries, before, after, wants)

    # synchronization lost by leaving master mode: port 1 fails open and its
    # class is not allowed, port 2 fails closed and its class is allowed
    await master_change("sync loss", False, synced, unsynced, ["class", "pass"])

    # synchronization gained by entering master mode
    await master_change("sync gain", True, unsynced, synced, ["pass", "unsync"])
    await tb.idle()

    tally = bench.judge([1, 2])
    outcomes = {}
    for label, entries, wants in trials:
        want_verdicts(bench, entries, wants, label)
        for entry in entries:
            if entry.protocol.verdict == "pass" and entry.deliveries:
                bench.errors.append(f"{label}: packet {entry.key} passed at its lead and was delivered, "
                                    f"its window at the grant is closed")
        outcomes.setdefault(label, []).append(
            [(e.source, e.protocol.verdict, "delivered" if e.deliveries else "not delivered") for e in entries])
    bench.invariant([1, 2])
    bench.scoreboard()
    await bench.check_counters(tally)
    report(tb, "outcomes", outcomes)
    finish(tb, bench.errors)


def race_rows(n):
    """Class 1 of port 1 is allowed in slots 1 and 3 only, port 2 may send
    every class, and every row allows every port."""
    everyone = mask(*range(1, n + 2))
    return [Row(everyone, {1: class_mask(k % 2), 2: 0xF}) for k in range(4)]


async def hold_protocol(bench):
    """Stops outputs 3 and 4 and queues a class 1 packet on port 1 and an
    unclassified one on port 2, each short enough to sit whole in its FIFO."""
    tb = bench.tb
    for port in SOURCES:
        tb.links.set_running(DESTINATION[port], False)
    await tb.clocks(4)
    entries = [bench.send(1, [bench.address(3)], PIDS[1]), bench.send(2, [bench.address(4)], UNMAPPED)]
    for entry in entries:
        await wait_accepted(entry.link_packet, tb.dut.clk)
    await tb.clocks(20)
    return entries


async def calibrate_protocol(bench):
    tb = bench.tb
    await hold_protocol(bench)
    planned = tb.cycle + 30
    first = tb.cycle
    await release(tb, planned)
    await tb.idle(timeout=20000)
    seen = bench.grants.of(1, first)
    assert seen, "calibration: the waiting packet was not granted"
    return seen[0] - planned


async def lose_sync(bench):
    """Leaves master mode, which makes the engine unsynchronized."""
    tb = bench.tb
    await tb.set_ctrl(master=True)
    await tb.clocks(20)
    await tb.set_ctrl(master=False)
    await tb.clocks(20)
    tb.tcode.counter = (await tb.read(REGS.STATUS)) >> REGS.STATUS_TIME_SHIFT & 0x3F


async def flowing_trial(bench, kind, latency, change, undo):
    """A long class 1 packet from port 1, granted 400 cycles before the
    change and still flowing after it."""
    tb = bench.tb
    long = [(1, [bench.address(2)], PIDS[1], 100)]
    if kind == "sync":
        await lose_sync(bench)
        code = tb.cycle + 450
        task = cocotb.start_soon(lead_at(bench, code - 400, long))
        await send_code(tb, 2, code)
        entry = (await task)[0]
    else:
        target = closed_slot_target(tb, bench.watch)
        if target - 400 < tb.cycle + 20:
            target += DTS * 4
        task = cocotb.start_soon(lead_at(bench, target - 400, long))
        await apply_at(tb, bench.apb, target, latency, change)
        entry = (await task)[0]
    await wait_accepted(entry.link_packet, tb.dut.clk)
    # back on the clock edge before the next APB access
    await tb.clocks(2)
    if kind != "sync":
        await undo()
    await tb.idle(timeout=40000)
    return entry


async def protocol_race(dut, seed, kind):
    bench = await start(dut, seed)
    tb = bench.tb
    watch = bench.watch
    modes = bench.modes
    await bench.class_map()
    rows = race_rows(tb.n)
    await configure_slots(tb, DTS, len(rows), k=2)
    await write_table(tb, rows)
    await swap_tables(tb)
    sync = kind == "sync"
    if not sync:
        await tb.set_ctrl(master=True)
        await bench.wait_synced()
    fail_open = {1: True, 2: sync}
    guard_first = kind != "guard"
    for port, opened in fail_open.items():
        await modes.port(port, guard=guard_first, fail_open=opened)
    if kind != "scheduling":
        await modes.sched(True)
    latency = await apb_latency(tb, bench.apb)
    to_grant = await calibrate_protocol(bench)
    await tb.idle()
    await bench.clear()
    report(tb, f"{kind}: release to grant, APB call to completion (cycles)", (to_grant, latency))

    def change(port):
        if kind == "scheduling":
            return modes.sched(True)
        return modes.port(port, guard=True, fail_open=fail_open[port])

    def undo(port):
        if kind == "scheduling":
            return modes.sched(False)
        return modes.port(port, guard=False, fail_open=fail_open[port])

    long_packet = await flowing_trial(bench, kind, latency, lambda: change(1), lambda: undo(1))
    table = {}
    to_synced = CODE_TO_PUBLISHED
    trials = [(offset, port) for offset in OFFSETS for port in ((1, 2) if kind == "guard" else (1,))]
    for offset, port in trials:
        if sync:
            await lose_sync(bench)
        await hold_protocol(bench)
        trial = tb.cycle
        if sync:
            code = tb.cycle + 450
            planned = code + to_synced + offset - to_grant
            sampled, effect = await release_with_code(tb, watch, code, planned)
            if effect is None:
                bench.errors.append(f"code sampled in {sampled} did not synchronize the engine")
                await tb.idle(timeout=40000)
                continue
            to_synced = effect - sampled
        else:
            target = closed_slot_target(tb, watch)
            planned = target + offset - to_grant
            task = cocotb.start_soon(release(tb, planned))
            effect = await apply_at(tb, bench.apb, target, latency, lambda: change(port))
            await task
            await tb.clocks(300)
            await undo(port)
        seen = {p: [g - effect for g in bench.grants.of(p, trial)][:1] for p in SOURCES}
        table.setdefault(offset, []).append(seen)
        await tb.idle(timeout=40000)
    report(tb, f"{kind}: grant cycles relative to the change, by planned offset", table)

    tally = bench.judge([1, 2], must_deliver=False)
    checked = bench.invariant([1, 2])
    report(tb, f"{kind}: grants checked at the crossbar entry", checked)
    if not long_packet.deliveries:
        bench.errors.append(f"{kind}: the packet flowing at the change did not leave")
    else:
        seen = list(long_packet.deliveries.values())[0]
        if seen.end != EOP or len(seen.chars) != len(long_packet.chars):
            bench.errors.append(f"{kind}: the packet flowing at the change was cut")
    classified = [e for e in bench.entries([1]) if e.protocol.verdict == "pass" and e is not long_packet]
    delivered = sum(1 for e in classified if e.deliveries)
    if sync:
        if any(e.deliveries for e in bench.entries([2])):
            bench.errors.append("sync: an unclassified packet left while the slot rules applied")
    if not 0 < delivered < len(classified):
        bench.errors.append(f"{kind}: {delivered} of {len(classified)} class 1 packets left, the offsets "
                            f"should see both outcomes")
    bench.scoreboard()
    await bench.check_counters(tally)
    finish(tb, bench.errors)


@cocotb.test()
async def test_sync_gain_race(dut):
    """Synchronization gained while per-protocol packets that passed with no
    class check wait for their outputs, released 4 cycles before to 4
    cycles after the published rise."""
    await protocol_race(dut, 251, "sync")


@cocotb.test()
async def test_scheduling_on_race(dut):
    """Scheduling turned on while per-protocol packets that passed with the
    slot rules off wait for their outputs."""
    await protocol_race(dut, 252, "scheduling")


@cocotb.test()
async def test_guard_on_race(dut):
    """The guard of port 1 and then of port 2 turned on while their
    per-protocol packets wait for their outputs."""
    await protocol_race(dut, 253, "guard")


@cocotb.test()
async def test_bucket_charged_at_result(dut):
    """A bucket of two tokens that gains one every 65,535 cycles. Packets
    discarded for their class or as unclassified take no token."""
    bench = await start(dut, 207)
    tb = bench.tb
    await bench.class_map()
    depth, interval = 2, 0xFFFF
    await tb.write(REGS.PORT_BUCKET(1), depth | interval << 16)
    effect = await bench.modes.port(1, guard=True)
    bench.guards[1].turn_on(effect, GuardConfig(enabled=True, depth=depth, interval=interval, per_protocol=True))
    await bench.schedule(open_rows(tb.n, classes=class_mask(0, 1, 2)))
    await bench.clear()
    plan = [(PIDS[3], "class"), (PIDS[0], "pass"), (PIDS[3], "class"), (PIDS[3], "class"),
            (UNMAPPED, "unclassified"), (PIDS[1], "pass"), (PIDS[2], "token"), (PIDS[3], "class")]
    entries = await one_by_one(bench, [(1, [bench.address(3)], pid) for pid, _ in plan], settle=100)
    await tb.idle()
    if tb.cycle - effect >= interval:
        bench.errors.append("the sequence ran longer than one refill interval")
    await bench.check([1], entries, [want for _, want in plan], "bucket")
    report(tb, "verdicts", [e.protocol.verdict for e in entries])
    finish(tb, bench.errors)


async def fully_accepted(tb, entries, limit=5000):
    for _ in range(limit):
        if all(len(e.link_packet.accepted) == len(e.link_packet.chars) for e in entries):
            return True
        await RisingEdge(tb.dut.clk)
    return False


@cocotb.test()
async def test_mode_switch_with_waiting_packets(dut):
    """The port is switched to per-protocol guarding with released-mode
    packets waiting in its FIFO, and back with per-protocol packets waiting.
    Every packet is judged by the mode stamped at its leading character.
    The row allows the port and class 0 only, and the class 1 packets show
    which rule judged them."""
    bench = await start(dut, 208)
    tb = bench.tb
    await bench.class_map()
    await bench.modes.port(1, guard=True, per_protocol=False)
    await bench.schedule(open_rows(tb.n, classes=class_mask(0)))
    await bench.clear()
    dest = bench.address(3)
    marks = iter(range(100, 200))

    def short(identifier):
        return bench.send(1, [dest], identifier, body=[next(marks)])

    plan = []
    tb.links.set_running(3, False)
    await tb.clocks(4)
    waiting = [short(PIDS[1]), short(PIDS[1])]
    if not await fully_accepted(tb, waiting):
        bench.errors.append("the released-mode packets did not enter the FIFO")
    plan += list(zip(waiting, ["pass", "pass"]))
    switch = await bench.modes.port(1, guard=True, per_protocol=True)
    await tb.clocks(20)
    later = [short(PIDS[1]), short(PIDS[0])]
    plan += list(zip(later, ["class", "pass"]))
    await tb.clocks(200)
    tb.links.set_running(3, True)
    await tb.idle()

    tb.links.set_running(3, False)
    await tb.clocks(4)
    queued = [short(PIDS[1]), short(PIDS[0]), short(PIDS[1])]
    if not await fully_accepted(tb, queued):
        bench.errors.append("the per-protocol packets did not enter the FIFO")
    plan += list(zip(queued, ["class", "pass", "class"]))
    back = await bench.modes.port(1, guard=True, per_protocol=False)
    await tb.clocks(20)
    after = [short(PIDS[1])]
    plan += list(zip(after, ["pass"]))
    await tb.clocks(200)
    tb.links.set_running(3, True)
    await tb.idle()

    for entry in waiting:
        if entry.link_packet.lead_cycle >= switch:
            bench.errors.append(f"packet {entry.key}: lead in {entry.link_packet.lead_cycle}, after the switch")
    for entry in queued:
        if entry.link_packet.lead_cycle >= back:
            bench.errors.append(f"packet {entry.key}: lead in {entry.link_packet.lead_cycle}, after the switch back")
    await bench.check([1], [e for e, _ in plan], [w for _, w in plan], "mode switch")
    report(tb, "verdicts", [(e.identifier, e.protocol.per_protocol, e.protocol.verdict) for e, _ in plan])
    finish(tb, bench.errors)


def window_rows(n):
    """Class 0 may start in slot 0, class 1 in slots 0 and 1, no class in
    slot 2, and slot 3 sets every class bit but not the allowed bit."""
    everyone = mask(*range(1, n + 2))
    classes = (class_mask(0, 1), class_mask(1), 0)
    rows = [Row(everyone, {1: c, 2: c}) for c in classes]
    rows.append(Row(everyone & ~mask(1, 2), {1: 0xF, 2: 0xF}))
    return rows


def last_open(bench, port, select, first, last):
    found = None
    for cycle in range(first, last + 1):
        if bench.window_at(port, select, cycle):
            found = cycle
    return found


@cocotb.test()
async def test_window_and_overrun_per_class(dut):
    """Start windows and the overrun cut by class: a waiting class 0 packet
    misses its window at the end of slot 0 while a class 1 packet is granted
    in slot 1, and long packets are cut OVERRUN cycles after the last open
    cycle of their own class."""
    bench = await start(dut, 209)
    tb = bench.tb
    overrun = 200
    await bench.class_map()
    for port in (1, 2):
        await bench.modes.port(port, guard=True)
        await tb.write(REGS.PORT_OVERRUN(port), overrun)
    rows = window_rows(tb.n)
    await bench.schedule(rows)
    await bench.clear()
    first = tb.cycle

    # start windows
    slot0 = next_epoch(bench, 600, 4)
    for port in SOURCES:
        tb.links.set_running(DESTINATION[port], False)
    waiting = await lead_at(bench, slot0 + 100, [(1, [bench.address(3)], PIDS[0]),
                                                   (2, [bench.address(4)], PIDS[1])])
    await to_cycle(tb, slot0 + DTS + 300)
    for port in SOURCES:
        tb.links.set_running(DESTINATION[port], True)
    await tb.idle()

    # overrun cuts
    slot0 = next_epoch(bench, 800, 4)
    long = await lead_at(bench, slot0 + 600, [(1, [bench.address(3)], PIDS[0], 250),
                                              (2, [bench.address(4)], PIDS[1], 250)])
    await tb.idle(timeout=40000)
    ends = {}
    for entry in long:
        sink = tb.links.sinks[entry.result.ports[0] - 1]
        cut = [p for p in sink.packets if p.end == EEP]
        ends[entry.key] = cut[-1].end_cycle if cut else None
    bench.errors += published_errors(tb, bench.watch, rows, first, tb.cycle)

    tally = bench.judge([1, 2], must_deliver=False)
    if waiting[0].deliveries:
        bench.errors.append("the class 0 packet waiting past slot 0 was delivered")
    grants = bench.grants.of(2, waiting[1].link_packet.lead_cycle)
    if not waiting[1].deliveries or not grants:
        bench.errors.append("the class 1 packet waiting into slot 1 was not delivered")
    elif bench.watch.slot_index(grants[0]) != 1:
        bench.errors.append(f"the class 1 packet was granted in slot {bench.watch.slot_index(grants[0])}, not 1")
    cuts = {}
    for entry in long:
        seen = entry.deliveries.get(entry.result.ports[0])
        end_cycle = ends[entry.key]
        if seen is None or end_cycle is None:
            bench.errors.append(f"long packet {entry.key} did not leave cut")
            continue
        want = tb.router.output_chars(entry.chars, entry.result)
        grant = bench.grants.of(entry.source, entry.link_packet.lead_cycle)[0]
        select = entry.protocol.select
        if select is None:
            bench.errors.append(f"long packet {entry.key}: {entry.protocol.verdict} by the model, left at the output")
            continue
        closed = last_open(bench, entry.source, select, grant, end_cycle)
        cuts[entry.source] = (select, grant, closed, end_cycle, len(seen.chars))
        if seen.chars != want[:len(seen.chars)] or len(seen.chars) >= len(want):
            bench.errors.append(f"long packet {entry.key} (class {select}) was not cut")
        elif closed is None or not overrun <= end_cycle - closed <= overrun + CUT_SLACK:
            bench.errors.append(f"long packet {entry.key} (class {select}): window last open in {closed}, "
                                f"EEP at the output in {end_cycle}, expected {overrun} to "
                                f"{overrun + CUT_SLACK} cycles later")
        tally["verdicts"].append((entry.source, "overrun"))
    report(tb, "overrun cuts (class, grant, last open cycle, EEP at the output, characters)", cuts)
    bench.invariant([1, 2])
    for entry in long:
        bench.sb.drop(entry)
    bench.scoreboard()
    await bench.check_counters(tally)
    finish(tb, bench.errors)


class HoldCount:
    """Cycles in which a link offered a character and the router held it
    (s_link_ready low while s_link_valid is high), by link. It hooks the
    link models' per-cycle sampling, which reads the ready of the cycle in
    which the character was offered."""

    def __init__(self, tb):
        self.bank = tb.links
        self.held = {}
        self.offered = {}
        self.counting = False
        sample = self.bank._sample

        def counted(cycle):
            valid = self.bank._s_valid
            if self.counting and valid:
                held = valid & ~int(self.bank.dut.s_link_ready.value)
                for index in range(self.bank.n):
                    if valid >> index & 1:
                        self.offered[index + 1] = self.offered.get(index + 1, 0) + 1
                        if held >> index & 1:
                            self.held[index + 1] = self.held.get(index + 1, 0) + 1
            sample(cycle)

        self.bank._sample = counted

    def start(self):
        self.held = {}
        self.offered = {}
        self.counting = True

    def stop(self):
        self.counting = False
        return dict(self.held)


async def line_rate(bench, holds, links, count, label):
    """Minimum-size packets (address, identifier, EOP) from every link of
    `links` at once, each link to the next one of the group, so that every
    output carries exactly one source at line rate."""
    tb = bench.tb
    rng = bench.rng
    sent = {}
    holds.start()
    for _ in range(count):
        for position, link in enumerate(links):
            dest = links[(position + 1) % len(links)]
            identifier = rng.choice(list(PIDS.values()))
            tb.links.send(link, [bench.address(dest), identifier, EOP])
            sent.setdefault(dest, []).append([bench.address(dest), identifier])
    await tb.idle()
    held = holds.stop()
    errors = []
    for dest, want in sent.items():
        sink = tb.links.sinks[dest - 1]
        # the lone EEP owed after reset
        packets = [p for p in sink.packets if p.chars or p.end != EEP]
        sink.packets.clear()
        seen = [p.chars for p in packets]
        ends = {p.end for p in packets}
        if seen != want or ends != {EOP}:
            missing = len(want) - len(seen)
            errors.append(f"{label}: output {dest} received {len(seen)} packets of {len(want)}"
                          f" ({missing} missing), first difference at "
                          f"{next((i for i, (a, b) in enumerate(zip(seen, want)) if a != b), min(len(seen), len(want)))}")
    offered = sum(holds.offered.values())
    report(tb, f"{label}: cycles held by link, of {offered} offered in all", held)
    return errors, held


@cocotb.test()
async def test_group_line_rate(dut):
    """Every link of the first classifier group sends minimum-size packets
    at 400 Mbit/s with their identifiers arriving in the same cycles.
    The same traffic in the released mode is the control."""
    bench = await start(dut, 210)
    tb = bench.tb
    holds = HoldCount(tb)
    links = list(range(1, min(6, tb.n) + 1))
    await bench.class_map()
    for link in links:
        await bench.modes.port(link, guard=True, per_protocol=False)
    await bench.schedule(open_rows(tb.n, classes=0xF))
    await bench.clear()
    errors, control = await line_rate(bench, holds, links, 200, "released mode")
    bench.errors += errors
    for link in links:
        await bench.modes.port(link, guard=True, per_protocol=True)
    await tb.clocks(20)
    errors, held = await line_rate(bench, holds, links, 200, "per-protocol mode")
    bench.errors += errors
    if held:
        bench.errors.append(f"per-protocol mode: links held {held} (released mode {control})")

    # the count itself: a stopped output fills the FIFO of link 1 and holds it
    tb.links.set_running(links[1], False)
    holds.start()
    for _ in range(4):
        tb.links.send(1, [bench.address(links[1]), PIDS[0], 7, 7, 7, EOP])
    await tb.clocks(400)
    tb.links.set_running(links[1], True)
    await tb.idle()
    stalled = holds.stop()
    tb.links.sinks[links[1] - 1].packets.clear()
    report(tb, "cycles held with a stopped output", stalled)
    if not stalled.get(1):
        bench.errors.append("no held cycle counted on link 1 behind a stopped output")
    await bench.check_counters({"verdicts": [], "kept_missing": {}})
    finish(tb, bench.errors)


async def identifier_latency(bench, link, header, output, fast):
    tb = bench.tb
    source = tb.links.sources[link - 1]
    saved = source.data_cycles
    if fast:
        source.data_cycles = 1.0
    entry = bench.send(link, header, PIDS[0], length=8)
    index = len(header)
    packet = entry.link_packet
    while len(packet.accepted) <= index:
        await RisingEdge(tb.dut.clk)
    source.data_cycles = saved
    accepted = packet.accepted[index][0]
    rises = []
    for _ in range(200):
        rises = [c for c in tb.links.valid_rise.get(output, []) if c > packet.lead_cycle]
        if rises:
            break
        await RisingEdge(tb.dut.clk)
    await tb.idle()
    return (rises[0] - accepted) if rises else None


@cocotb.test()
async def test_identifier_latency(dut):
    """Cycles from the acceptance of the identifier to the first character
    valid at the output, on an idle path with the slot and class allowed."""
    bench = await start(dut, 211)
    tb = bench.tb
    await tb.set_route(50, [3], delete=True)
    await bench.class_map()
    await bench.modes.port(1, guard=True)
    await bench.schedule(open_rows(tb.n, classes=0xF))
    await bench.clear()
    figures = {}
    for name, header, output in (("kept logical address", [bench.address(2)], 2),
                                 ("deleted path address", [4, 0x40], 4),
                                 ("deleted logical address", [50], 3)):
        for fast in (True, False):
            label = f"{name}, {'characters back to back' if fast else 'line rate'}"
            latency = await identifier_latency(bench, 1, header, output, fast)
            figures[label] = latency
            report(tb, f"latency from the identifier, {label}", latency)
            if latency is None or latency > LATENCY_LIMIT:
                bench.errors.append(f"latency, {label}: {latency} cycles, limit {LATENCY_LIMIT}")
    tally, _ = await bench.check([1])
    if tally["delivered"] != len(figures):
        bench.errors.append(f"{tally['delivered']} packets delivered, expected {len(figures)}")
    finish(tb, bench.errors)


@cocotb.test()
async def test_back_to_back_packets(dut):
    """Short per-protocol packets with a character offered in every cycle,
    so that leading characters arrive while earlier lookups are outstanding:
    classified, discarded for their class, ended before their identifier and
    unmapped, in packet order."""
    bench = await start(dut, 213)
    tb = bench.tb
    await bench.class_map()
    await bench.modes.port(1, guard=True)
    await bench.schedule(open_rows(tb.n, classes=class_mask(0, 1)))
    await bench.clear()
    dest = bench.address(3)
    source = tb.links.sources[0]
    saved = source.data_cycles, source.end_cycles
    source.data_cycles = source.end_cycles = 1.0
    kinds = [
        ([dest], PIDS[0], "pass"), ([dest], PIDS[2], "class"), ([dest], None, "unclassified"),
        ([dest], PIDS[1], "pass"), ([dest], UNMAPPED, "unclassified"), ([3, 25, 0x40], PIDS[1], "pass"),
        ([dest], None, "unclassified"), ([dest], None, "unclassified"), ([dest], PIDS[3], "class"),
        ([dest], PIDS[0], "pass"), ([3, 25], None, "unclassified"), ([dest], PIDS[0], "pass"),
    ]
    entries = []
    wants = []
    for round_ in range(3):
        for number, (header, identifier, want) in enumerate(kinds):
            body = [] if identifier is None else [round_ * 16 + number]
            entries.append(bench.send(1, header, identifier, body=body))
            wants.append(want)
    await fully_accepted(tb, entries, limit=20000)
    source.data_cycles, source.end_cycles = saved
    await tb.idle()
    tally, _ = await bench.check([1], entries, wants, "back to back")
    report(tb, "verdicts", dict(sorted(tally["by_class"].items(), key=str)))
    finish(tb, bench.errors)


@cocotb.test()
async def test_group_latency(dut):
    """Every link of the first classifier group accepts its identifier in the
    same cycle. Each identifier of the group served first may add one cycle
    to the latency of 12 cycles, so no link waits more than 12 plus the
    number of other links of the group."""
    bench = await start(dut, 214)
    tb = bench.tb
    links = list(range(1, min(6, tb.n) + 1))
    await bench.class_map()
    for link in links:
        await bench.modes.port(link, guard=True)
    await bench.schedule(open_rows(tb.n, classes=0xF))
    await bench.clear()
    limit = LATENCY_LIMIT + len(links) - 1
    figures = {}
    for trial in range(3):
        entries = [bench.send(link, [bench.address(links[(i + 1 + trial) % len(links)])], PIDS[trial], length=8)
                   for i, link in enumerate(links)]
        await fully_accepted(tb, entries)
        await tb.idle()
        for entry in entries:
            packet = entry.link_packet
            output = entry.result.ports[0]
            accepted = packet.accepted[1][0]
            rises = [c for c in tb.links.valid_rise.get(output, []) if c > packet.lead_cycle]
            latency = rises[0] - accepted if rises else None
            figures.setdefault(entry.source, []).append(latency)
            if latency is None or latency > limit:
                bench.errors.append(f"trial {trial}, link {entry.source}: latency {latency}, limit {limit}")
        pids = {e.link_packet.accepted[1][0] for e in entries}
        if len(pids) != 1:
            bench.errors.append(f"trial {trial}: identifiers accepted in cycles {sorted(pids)}, not in one")
    report(tb, f"latency from the identifier by link, limit {limit}", figures)
    await bench.check(links)
    finish(tb, bench.errors)


@cocotb.test()
async def test_mode_switch_before_identifier(dut):
    """PER_PROTOCOL and LA_TWO written between a leading character and its
    identifier. The settings of the leading character's cycle decide how the
    header is read and whether the packet waits for a class."""
    bench = await start_decoy(dut, 215)
    tb = bench.tb
    good = PIDS[0]
    fill = [3, PATH_FILL[0], 0x40]
    trials = [
        # (mode at the lead, mode written after it, header, identifier, verdict)
        ((True, True), (True, False), fill + [SECOND], good, "pass"),
        ((True, False), (True, True), fill, good, "pass"),
        ((True, False), (False, False), fill, PIDS[3], "class"),
        ((False, False), (True, False), fill, PIDS[3], "pass"),
    ]
    entries = []
    for before, after, header, identifier, want in trials:
        await bench.modes.port(1, guard=True, per_protocol=before[0], la_two=before[1])
        await tb.clocks(20)
        entry = bench.send(1, header, identifier)
        while entry.link_packet.lead_cycle is None:
            await RisingEdge(tb.dut.clk)
        written = await bench.modes.port(1, guard=True, per_protocol=after[0], la_two=after[1])
        await wait_accepted(entry.link_packet, tb.dut.clk)
        await tb.clocks(300)
        identifier_cycle = entry.link_packet.accepted[len(header)][0]
        if not entry.link_packet.lead_cycle < written - WRITE_TO_GUARD_EFFECT + WRITE_TO_EFFECT <= identifier_cycle:
            bench.errors.append(f"packet {entry.key}: the write did not fall between lead "
                                f"{entry.link_packet.lead_cycle} and identifier {identifier_cycle}")
        entries.append((entry, want))
    await tb.idle()
    await bench.check([1], [e for e, _ in entries], [w for _, w in entries], "switch before identifier")
    report(tb, "verdicts", [(e.protocol.per_protocol, e.protocol.verdict) for e, _ in entries])
    finish(tb, bench.errors)
