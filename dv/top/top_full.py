import os
import random
import time

import cocotb
from cocotb.triggers import Timer
from cocotbext.axi import AxiStreamFrame

from common import finish, setup
from ecc_common import (
    class_counters,
    clear_class_counters,
    clear_ecc,
    port_mode,
    scrub_passes,
    set_guard_class,
)
from sched_common import ApbWatch, configure_slots, swap_tables, write_rows
from sched_guard import wait_accepted
from sched_timing import send_code
from sywmodel import REGS, TunnelReceiver
from sywmodel.classify import GuardProtocolMap, classify
from sywmodel.ecc import (
    COUNTER_NAMES,
    IRQ_UNCORRECTABLE,
    MASK,
    ROUTING,
    SCHEDULE,
    class_groups,
    class_word,
    code_width,
    inject_value,
    mask_data_bits,
    routing_copies,
    routing_data_bits,
)
from sywmodel.slot import FRACTION, SLOT_LEAD, SlotConfig, SlotEngine
from sywtb import EEP, Scoreboard
from sywtb.links import CLOCK_PS

DTS = 1024
CTS = 4
EPOCH = DTS * CTS
JITTER = 20
MASTER_LINK = 24
BABBLER = 23
LOOP_ADDRESS = 66
ROUTE_BASE = 40
GROUP_ADDRESS = 70
FRAME_LOSS = 0.08
FRAME_BAD = 0.08
DIVIDE_LIMIT = 64
HOL_UNITS = 16
FLUSH = 256
GUARD_DELAY = 3

# simulated cycles of mixed traffic, from the environment so that a soak run
# can go longer than a CI entry
CYCLES = int(os.environ.get("SYW_FULL_CYCLES", "30000"))

# scrub INTERVAL for a run with the scrubber on and single errors planted
# in the tables during the traffic (0: neither)
SCRUB_INTERVAL = int(os.environ.get("SYW_FULL_SCRUB", "0"))

# number of link ports in per-protocol mode, with random class masks in
# every row (0: none, every port in the released mode)
PER_PROTOCOL = int(os.environ.get("SYW_FULL_PER_PROTOCOL", "0"))
# guard protocol map entries written; the identifiers of the traffic are
# mostly a source port or a sequence number's high byte (below 27) or a
# looped packet's routing address (41 to 66)
IDENTIFIERS = 71


def mask(ports):
    value = 0
    for port in ports:
        value |= 1 << (port - 1)
    return value


class LoopScoreboard(Scoreboard):
    """Packets sent to the tunnel come back through the MAC loop and leave a
    link a second time with the same name. Those second deliveries are set
    aside here and judged against the tunnel receiver model."""

    def __init__(self, tb):
        super().__init__(tb)
        self.looped = set()
        self.returned = []

    def observe(self, port, chars, end, stopped=False, cycle=None):
        if port != self.tb.tunnel_port:
            key = self._identify(chars)
            unnamed = key is None and chars and not stopped and self._cut_short(port, chars, cycle) is None
            if key in self.looped or unnamed:
                self.returned.append((port, list(chars), end, stopped, key))
                return
        super().observe(port, chars, end, stopped, cycle)


class MacLoop:
    """Frames from the transmitter go back to the receiver at 10 Gbit/s. Some
    are lost and some are marked bad. The receiver model sees the same frames
    in the same order."""

    def __init__(self, tb, rng):
        self.tb = tb
        self.rng = rng
        self.taken = []
        self.lost = 0
        self.bad = 0
        self.passed = 0
        self.count = 0
        self.model = TunnelReceiver(tb.tunnel, tb.router)
        tb.mac_tx.frames = self.frames
        cocotb.start_soon(self._run())

    def frames(self):
        taken, self.taken = self.taken, []
        return taken

    async def _run(self):
        monitor = self.tb.mac_tx.monitor
        while True:
            frame = await monitor.recv(compact=False)
            data = bytes(b for b, k in zip(frame.tdata, frame.tkeep) if k)
            user = frame.tuser[-1] if frame.tuser else 0
            self.taken.append((data, user, frame))
            self.count += 1
            draw = self.rng.random()
            if draw < FRAME_LOSS:
                self.lost += 1
                continue
            bad = draw < FRAME_LOSS + FRAME_BAD
            self.bad += bad
            self.passed += not bad
            self.model.frame(data, bad=bad)
            await self.tb.mac_rx.send(data, bad=bad)


class Modes:
    """Scheduling, guard and fail-open bits by cycle. A bit reaches the guards
    GUARD_DELAY cycles after its write completes, and is in force for a grant
    from the cycle after the write. The per-protocol and LA_TWO bits of a
    port are written with its other bits and never change."""

    def __init__(self, tb, apb, per_protocol=None):
        self.tb = tb
        self.apb = apb
        self.per_protocol = per_protocol or PerProtocol()
        self.history = [(-1, {"sched": False, "guard": {}, "open": {}})]

    def _record(self, address, change):
        written = self.apb.last_write(address)
        state = {k: dict(v) if isinstance(v, dict) else v for k, v in self.history[-1][1].items()}
        change(state)
        self.history.append((written, state))

    def at(self, cycle, delay):
        found = self.history[0][1]
        for written, state in self.history:
            if written + delay <= cycle:
                found = state
        return found

    async def sched(self, on):
        await self.tb.set_ctrl(sched=on)
        self._record(REGS.CTRL, lambda s: s.update(sched=on))

    async def guard(self, port, on, fail_open):
        await port_mode(self.tb, port, guard=on, fail_open=fail_open,
                        per_protocol=port in self.per_protocol.ports, la_two=port in self.per_protocol.la_two)

        def change(state):
            state["guard"][port] = on
            state["open"][port] = fail_open

        self._record(REGS.PORT_CTRL(port), change)


class PerProtocol:
    """Per-protocol ports, their LA_TWO bits and the guard protocol map as
    {identifier: class}, an identifier that is missing being not valid.
    A packet is classified from its characters as the port accepted them,
    with the EEP inserted after a link error or stop."""

    def __init__(self, ports=(), la_two=(), classes=None):
        self.ports = set(ports)
        self.la_two = set(la_two)
        self.classes = dict(classes or {})
        self.guard_map = GuardProtocolMap()
        for identifier, klass in self.classes.items():
            self.guard_map.set(identifier, klass)

    def packet_class(self, entry):
        packet = entry.link_packet
        chars = list(entry.chars) + [entry.end]
        if packet is not None and packet.cut is not None:
            chars = [c for _, c in packet.accepted if c < 0x100] + [EEP]
        return classify(chars, entry.source in self.la_two, self.guard_map).cls


class Judge:
    """Published slot state from the slot engine model and the mode bits.

    After a resynchronizing code, synced may rise anywhere up to DIVIDE_LIMIT
    cycles late, because the division takes that long at most. The model
    raises it at the code, so in that span both states are allowed."""

    def __init__(self, engine, modes):
        self.engine = engine
        self.modes = modes
        self.changes = [(c + SLOT_LEAD, v) for c, v in engine.sync_changes]
        self.uncertain = [(e.start + SLOT_LEAD, e.start + SLOT_LEAD + DIVIDE_LIMIT)
                          for e in engine.epochs if e.cause == "resync"]

    def states(self, cycle):
        if any(a <= cycle <= b for a, b in self.uncertain):
            return (True, False)
        return (self.synced(cycle),)

    def synced(self, cycle):
        value = False
        for changed, state in self.changes:
            if changed <= cycle:
                value = state
        return value

    def lead(self, port, cycle):
        """Possible verdicts of the slot check on a leading character
        accepted in `cycle`: pass, slot or unsync."""
        mode = self.modes.at(cycle, GUARD_DELAY)
        if not mode["sched"] or not mode["guard"].get(port):
            return {"pass"}
        verdicts = set()
        for synced in self.states(cycle):
            if not synced:
                verdicts.add("pass" if mode["open"].get(port) else "unsync")
            else:
                verdicts.add("pass" if self.engine.row_at(cycle) >> (port - 1) & 1 else "slot")
        return verdicts

    def window(self, port, cycle):
        mode = self.modes.at(cycle, 1)
        if not mode["sched"] or not mode["guard"].get(port):
            return True
        for synced in self.states(cycle):
            if not synced and mode["open"].get(port):
                return True
            if synced and self.engine.row_at(cycle) >> (port - 1) & 1:
                return True
        return False

    def class_allowed(self, port, klass, cycle):
        row = self.engine.row_at(cycle)
        classes = self.engine.link_classes_at(cycle, port)
        return bool(row >> (port - 1) & 1 and classes >> klass & 1)

    def lead_per_protocol(self, port, klass, cycle):
        """Possible results of a per-protocol packet whose leading character
        was accepted in `cycle`, with no token rule: pass, unsync,
        unclassified or class."""
        mode = self.modes.at(cycle, GUARD_DELAY)
        if not mode["sched"] or not mode["guard"].get(port):
            return {"pass"}
        verdicts = set()
        for synced in self.states(cycle):
            if not synced:
                verdicts.add("pass" if mode["open"].get(port) else "unsync")
            elif klass is None:
                verdicts.add("unclassified")
            else:
                verdicts.add("pass" if self.class_allowed(port, klass, cycle) else "class")
        return verdicts

    def window_per_protocol(self, port, klass, cycle):
        mode = self.modes.at(cycle, 1)
        if not mode["sched"] or not mode["guard"].get(port):
            return True
        if klass is None:
            return False
        for synced in self.states(cycle):
            if not synced and mode["open"].get(port):
                return True
            if synced and self.class_allowed(port, klass, cycle):
                return True
        return False

    def verdicts(self, entry):
        per_protocol = self.modes.per_protocol
        lead = entry.link_packet.lead_cycle
        if entry.source in per_protocol.ports:
            return self.lead_per_protocol(entry.source, per_protocol.packet_class(entry), lead)
        return self.lead(entry.source, lead)

    def window_of(self, entry, cycle):
        per_protocol = self.modes.per_protocol
        if entry.source in per_protocol.ports:
            return self.window_per_protocol(entry.source, per_protocol.packet_class(entry), cycle)
        return self.window(entry.source, cycle)


def stimulus_row(engine, cycle):
    """Row that a well-behaved node assumes, from the epochs known so far.
    It is an estimate for the stimulus only."""
    epoch = engine.epoch
    if epoch is None or not engine.synced:
        return None
    slot = (cycle - SLOT_LEAD - epoch.start) * FRACTION // epoch.dts % epoch.cts
    return epoch.rows[slot]


async def master_codes(tb, engine, rng, state):
    """Epoch codes on the master link with jitter, and one loss of
    synchronization by three irrelevant codes followed by a resync."""
    nominal = await send_code(tb, MASTER_LINK, tb.cycle + 20, engine)
    state["first_code"] = nominal
    while not state["stop"]:
        if not state["lost"] and tb.cycle >= state["lose_at"]:
            state["lost"] = True
            last = None
            # slots 1 and 2 take no epoch code, so all three are irrelevant
            for offset in (5, 7, 10):
                last = await send_code(tb, MASTER_LINK, nominal + offset * DTS // 4, engine)
            nominal = last + EPOCH
            await send_code(tb, MASTER_LINK, nominal, engine)
            continue
        nominal += EPOCH
        await send_code(tb, MASTER_LINK, nominal + rng.randint(-JITTER, JITTER), engine)


async def node(tb, sb, engine, rng, link, until, babbler=False):
    while tb.cycle < until:
        if not babbler:
            for _ in range(200):
                row = stimulus_row(engine, tb.cycle + 4)
                if row is None or row >> (link - 1) & 1:
                    break
                await Timer(16 * CLOCK_PS, unit="ps")
        dest = rng.choice([p for p in range(1, tb.local_port + 1) if p != link])
        length = rng.choice([3, 5, 8, 16, 30, rng.randint(3, 90)])
        end = 0x101 if rng.random() < 0.03 else 0x100
        draw = rng.random()
        if draw < 0.25:
            seq, body = sb.payload(link, ROUTE_BASE + dest, length, rng)
            chars = [LOOP_ADDRESS] + body
            packet = tb.links.send(link, chars + [end], tag=(link, seq))
            entry = sb.add(link, seq, chars, end, packet)
            sb.looped.add(entry.key)
        elif draw < 0.35:
            entry = sb.send_link(link, GROUP_ADDRESS, length, rng, end=end)
        elif draw < 0.5 and dest <= tb.n:
            entry = sb.send_link(link, dest, length, rng, end=end)
        else:
            entry = sb.send_link(link, ROUTE_BASE + dest, length, rng, end=end)
        await wait_accepted(entry.link_packet, tb.dut.clk)
        gap = rng.choice([0, rng.randint(1, 60), rng.randint(60, 800)])
        if babbler:
            gap //= 8
        if gap:
            await Timer(gap * CLOCK_PS, unit="ps")


async def local_streams(tb, sb, rng, until):
    async def feed(stream):
        source = tb.ln_tx[stream]
        while tb.cycle < until:
            if source.queue_occupancy_frames < 2:
                dest = rng.randint(1, tb.n)
                address = LOOP_ADDRESS if rng.random() < 0.1 else ROUTE_BASE + dest
                seq, chars = sb.payload(tb.local_port, ROUTE_BASE + dest, rng.randint(3, 40), rng)
                if address == LOOP_ADDRESS:
                    chars = [LOOP_ADDRESS] + chars
                entry = sb.add(tb.local_port, seq, chars)
                if address == LOOP_ADDRESS:
                    sb.looped.add(entry.key)
                data = bytes(chars)
                await source.send(AxiStreamFrame(data, tuser=[0] * len(data)))
            await tb.clocks(rng.randint(50, 400))

    tasks = [cocotb.start_soon(feed(s)) for s in range(3)]
    for task in tasks:
        await task


async def link_errors(tb, rng, until):
    while tb.cycle < until:
        await tb.clocks(rng.randint(300, 1500))
        tb.links.error(rng.randint(1, tb.n))


async def link_stops(tb, rng, until):
    # the master link keeps running, so that no epoch code is lost
    while tb.cycle < until:
        await tb.clocks(rng.randint(1500, 5000))
        link = rng.randint(1, tb.n - 1)
        tb.links.set_running(link, False)
        await tb.clocks(rng.randint(200, 3000))
        tb.links.set_running(link, True)


async def mode_changes(tb, modes, fail_open, rng, start, span):
    async def at(fraction):
        target = start + int(fraction * span)
        if target > tb.cycle:
            await tb.clocks(target - tb.cycle)

    await at(0.25)
    await tb.set_ctrl(share_prio=True)
    tb.log.info(f"priority sharing from cycle {tb.cycle}")
    await at(0.35)
    flipped = rng.sample([p for p in range(1, tb.n - 1)], 3)
    for port in flipped[:2]:
        fail_open[port] = not fail_open[port]
        await modes.guard(port, True, fail_open[port])
    await modes.guard(flipped[2], False, fail_open[flipped[2]])
    await at(0.55)
    await modes.sched(False)
    await at(0.65)
    await modes.sched(True)
    await modes.guard(flipped[2], True, fail_open[flipped[2]])
    await at(0.8)
    await tb.set_ctrl(share_prio=False)
    await at(0.9)
    await tb.set_ctrl(share_prio=True)
    tb.log.info(f"mode changes done at cycle {tb.cycle}, ports flipped {flipped}")


async def plant_errors(tb, rng, until, planted):
    """Single errors planted by writing a routing entry or a row of the
    shadow bank again with its own value. Every word is planted at most
    once, so that no later write can repair a plant before it is read."""
    addresses = [ROUTE_BASE + dest for dest in range(1, tb.local_port + 1)] + [LOOP_ADDRESS, GROUP_ADDRESS]
    rng.shuffle(addresses)
    rows = list(range(64))
    rng.shuffle(rows)
    route_width = code_width(routing_data_bits(tb.n))
    mask_width = code_width(mask_data_bits(tb.n))
    while tb.cycle < until:
        await tb.clocks(rng.randint(800, 3000))
        swapping = await tb.read(REGS.STATUS) & REGS.STATUS_SWAP_PENDING
        if addresses and (swapping or not rows or rng.random() < 0.6):
            address = addresses.pop()
            copy = rng.choice(routing_copies(tb.n))
            await tb.inject(inject_value(rng.randrange(route_width), copy=copy))
            await tb.write(REGS.ROUTE(address), tb.router.entry(address).word())
            tb.protection.route_write(address)
            planted[(ROUTING, copy)] = planted.get((ROUTING, copy), 0) + 1
        elif rows and not swapping:
            # the shadow bank was never written, so its rows hold zero
            row = rows.pop()
            bank = 1 - tb.protection.active_bank
            await tb.inject(inject_value(rng.randrange(mask_width), schedule=True))
            await tb.write(REGS.SCHED_MASK(row), 0)
            tb.protection.sched_write(row, MASK)
            planted[(SCHEDULE, bank)] = planted.get((SCHEDULE, bank), 0) + 1


async def scrub_checks(tb, planted):
    """After the traffic: every planted single error was found at least once
    (a full pass reads each word), none was uncorrectable, and after a
    further pass nothing is left to find."""
    errors = []
    await scrub_passes(tb, 2, SCRUB_INTERVAL, limit_factor=6)
    counters = {name: await tb.read(REGS.GCNT(number)) for number, name in COUNTER_NAMES.items()}
    for copy in routing_copies(tb.n):
        found = counters[f"ECC_ROUTE_CORRECTED_{copy}"]
        if found < planted.get((ROUTING, copy), 0):
            errors.append(f"routing copy {copy}: {found} corrected errors, {planted.get((ROUTING, copy), 0)} planted")
    for bank in (0, 1):
        found = counters[f"ECC_SCHED_CORRECTED_{bank}"]
        if found < planted.get((SCHEDULE, bank), 0):
            errors.append(f"schedule bank {bank}: {found} corrected errors, {planted.get((SCHEDULE, bank), 0)} planted")
    for name, value in counters.items():
        if ("UNCORRECTABLE" in name or "TABLE" in name) and value:
            errors.append(f"counter {name} {value} with single errors only")
    log = await tb.read(REGS.ECC_LOG)
    if planted and (not log & 1 or log & 2):
        errors.append(f"ECC_LOG {log:#06x}, expected a corrected error")
    if await tb.read(REGS.IRQ_STATUS) & IRQ_UNCORRECTABLE:
        errors.append("uncorrectable interrupt set with single errors only")
    tb.log.info(f"planted {planted}, table error counters {({k: v for k, v in counters.items() if v})}")

    await clear_ecc(tb)
    await scrub_passes(tb, 2, SCRUB_INTERVAL, limit_factor=6)
    for number, name in COUNTER_NAMES.items():
        value = await tb.read(REGS.GCNT(number))
        if value:
            errors.append(f"counter {name} {value} in a pass after the repair")
    return errors


def schedule_rows(tb, rng):
    rows = []
    protocols = []
    for slot in range(CTS):
        ports = [p for p in range(1, tb.n + 1) if rng.random() < 0.5]
        if slot % 4 == 1:
            ports.append(BABBLER)
        if slot % 2 == 0:
            ports.append(tb.local_port)
        ports.append(MASTER_LINK)
        rows.append(mask(set(ports)))
        protocols.append(slot if slot < 3 else None)
    return rows, protocols


def per_protocol_setup(tb, seed):
    """Per-protocol ports, one of them with LA_TWO, random class masks for
    every link in every row and a guard protocol map with about one
    identifier in five not valid. The identifier of a port's own unicast
    packets is valid on every port but the last, so that most of their
    packets have a class. The draws come from a generator of their own, so
    that the rest of the stimulus follows the seed as without them."""
    rng = random.Random(seed * 7919 + 5)
    candidates = [p for p in range(1, tb.n + 1) if p not in (BABBLER, MASTER_LINK)]
    ports = sorted(rng.sample(candidates, PER_PROTOCOL))
    la_two = ports[:1]
    classes = {i: rng.randrange(4) for i in range(IDENTIFIERS) if rng.random() < 0.8}
    for port in ports[:-1]:
        classes.setdefault(port, rng.randrange(4))
    classes.setdefault(0, rng.randrange(4))
    classes.pop(ports[-1], None)
    rows = [rng.getrandbits(4 * tb.n) for _ in range(CTS)]
    return PerProtocol(ports, la_two, classes), rows


async def write_per_protocol(tb, per_protocol, class_rows, engine):
    for row, classes in enumerate(class_rows):
        for group in range(class_groups(tb.n)):
            await tb.write(REGS.SCHED_CLASS(row, group), class_word(classes, group, tb.n))
        engine.write_classes(row, classes)
    for identifier in range(IDENTIFIERS):
        klass = per_protocol.classes.get(identifier)
        await set_guard_class(tb, identifier, klass or 0, valid=klass is not None)


def returned_check(tb, sb, loop):
    """Second deliveries of looped packets against the receiver model, which
    was given every frame that reached the receiver, in order. A looped
    packet for the local node that output 25 drops (one data character, or
    an identifier the protocol map does not take) is not expected back, and
    the discarded ones are returned for LN_PID_DROP."""
    errors = []
    want = {}
    unnamed = []
    local_discards = 0
    for queue, packets in loop.model.queues.items():
        for chars, end, result in packets:
            key = sb._identify(chars)
            if result.kind != "unicast":
                continue
            if result.ports[0] == tb.local_port and tb.pid_map.outcome(chars) != "deliver":
                local_discards += tb.pid_map.outcome(chars) == "discard"
                continue
            if key is None:
                unnamed.append((result.ports[0], chars, end))
            else:
                want[key] = (result.ports[0], chars, end)
    seen = set()
    drained = 0
    for port, chars, end, stopped, key in sb.returned:
        if key is None:
            match = (port, chars, end)
            if match in unnamed:
                unnamed.remove(match)
            elif not stopped:
                errors.append(f"returned at {port}: {len(chars)} chars not in the receiver model")
            continue
        if key not in want:
            errors.append(f"returned packet {key} at {port}: not emitted by the receiver model")
            continue
        if key in seen:
            errors.append(f"returned packet {key} left twice")
            continue
        seen.add(key)
        wport, wchars, wend = want[key]
        if port != wport:
            errors.append(f"returned packet {key} at {port}, model {wport}")
        elif stopped:
            drained += 1
            if chars != wchars[: len(chars)]:
                errors.append(f"returned packet {key}: drained part differs")
        elif chars != wchars or end != wend:
            errors.append(
                f"returned packet {key} at {port}: {len(chars)} chars end {end:#x},"
                f" model {len(wchars)} chars end {wend:#x}"
            )
    missing = len(set(want) - seen) + len(unnamed)
    return errors, missing, drained, local_discards


@cocotb.test()
async def test_full_random(dut):
    seed = cocotb.RANDOM_SEED
    wall = time.monotonic()
    tb, _, rng = await setup(dut, seed=seed)
    sb = LoopScoreboard(tb)
    # book the lone EEP that every output owes after reset now, so that it
    # cannot stand in for a packet cut right after a deleted address
    await tb.clocks(100)
    sb.collect()
    sb.reset_eeps.clear()
    apb = ApbWatch(dut)
    per_protocol, class_rows = per_protocol_setup(tb, seed) if PER_PROTOCOL else (PerProtocol(), [])
    modes = Modes(tb, apb, per_protocol)
    errors = []

    # routes and tunnel loop
    for dest in range(1, tb.local_port + 1):
        await tb.set_route(ROUTE_BASE + dest, [dest])
    await tb.set_route(LOOP_ADDRESS, [tb.tunnel_port], delete=True)
    await tb.set_route(GROUP_ADDRESS, [3, 9, 17])
    tb.tunnel.remote = tb.tunnel.local
    await tb.write(REGS.MAC_LOCAL_LO, tb.tunnel.local & 0xFFFFFFFF)
    await tb.write(REGS.MAC_LOCAL_HI, tb.tunnel.local >> 32)
    await tb.write(REGS.MAC_REMOTE_LO, tb.tunnel.remote & 0xFFFFFFFF)
    await tb.write(REGS.MAC_REMOTE_HI, tb.tunnel.remote >> 32)
    # looped codes would reach the slot engine as a second master
    await tb.port_ctrl(tb.tunnel_port, tc_rx=False, tc_tx=False)
    for port in range(1, tb.tunnel_port + 1):
        await tb.set_hol(port, HOL_UNITS)
    loop = MacLoop(tb, rng)
    await tb.write(REGS.FLUSH, FLUSH)
    tb.tunnel.flush = FLUSH
    await tb.set_ctrl(tunnel=True)
    loop.model.set_on(True)

    # schedule, guards and the babbler's bucket
    engine = SlotEngine(SlotConfig(dts=DTS * FRACTION, cts=CTS, k=2, tol=64))
    rows, protocols = schedule_rows(tb, rng)
    await configure_slots(tb, DTS, CTS, k=2, tol=64)
    await write_rows(tb, rows, protocols)
    for row, value in enumerate(rows):
        engine.write_row(row, value)
    if PER_PROTOCOL:
        await write_per_protocol(tb, per_protocol, class_rows, engine)
    await swap_tables(tb)
    engine.request_swap(apb.last_write(REGS.SWAP) + 1)
    tb.protection.swap()
    await tb.write(REGS.LN_PRIO, 2 << 0 | 3 << 2 | 1 << 4)
    fail_open = {p: rng.random() < 0.5 for p in range(1, tb.n + 1)}
    fail_open[MASTER_LINK] = False
    for port in range(1, tb.n + 1):
        await modes.guard(port, True, fail_open[port])
    await tb.write(REGS.PORT_BUCKET(BABBLER), 2 | 1500 << 16)
    await modes.sched(True)
    await tb.clear_counters()
    if PER_PROTOCOL:
        await clear_class_counters(tb, range(1, tb.n + 1))
        tb.log.info(f"per-protocol ports {sorted(per_protocol.ports)}, LA_TWO {per_protocol.la_two},"
                    f" identifiers not valid {sorted(set(range(IDENTIFIERS)) - set(per_protocol.classes))}")
    frames_before = loop.count
    tb.log.info(f"fail-open ports {sorted(p for p, v in fail_open.items() if v)}, babbler {BABBLER}")

    # backpressure everywhere
    for link in range(1, tb.n + 1):
        tb.links.sink_pause(link, 0.02, (1, 60))
    # every identifier maps to stream 0, and the other sinks stay without a
    # pause generator because it wakes every cycle
    tb.ln_rx[0].set_pause_generator(iter(lambda: rng.random() < 0.3, None))

    # traffic
    start = tb.cycle
    until = start + CYCLES
    state = {"stop": False, "lost": False, "lose_at": start + CYCLES * 45 // 100}
    coder = cocotb.start_soon(master_codes(tb, engine, rng, state))
    tasks = [cocotb.start_soon(node(tb, sb, engine, rng, link, until, babbler=link == BABBLER))
             for link in range(1, tb.n + 1)]
    tasks.append(cocotb.start_soon(local_streams(tb, sb, rng, until)))
    tasks.append(cocotb.start_soon(link_errors(tb, rng, until)))
    tasks.append(cocotb.start_soon(link_stops(tb, rng, until)))
    tasks.append(cocotb.start_soon(mode_changes(tb, modes, fail_open, rng, start, CYCLES)))
    planted = {}
    if SCRUB_INTERVAL:
        await tb.write(REGS.SCRUB, SCRUB_INTERVAL)
        tasks.append(cocotb.start_soon(plant_errors(tb, rng, until, planted)))
    for task in tasks:
        await task
    await tb.idle(timeout=200000, quiet=600)
    # packets held for a start window leave or spill within the head-of-line time
    await tb.clocks(HOL_UNITS * 64 + 200)
    end = await tb.idle(timeout=200000, quiet=600)
    state["stop"] = True
    await coder
    engine.advance(tb.cycle)
    tb.log.info(f"simulated cycles: traffic {CYCLES}, settled after {end - start}, "
                f"wall {time.monotonic() - wall:.0f} s")

    # deliveries against the model, where a packet cut before its name is
    # matched only to a candidate that passes the slot check
    judge = Judge(engine, modes)
    sb.may_leave = lambda entry: "pass" in judge.verdicts(entry)
    summary = sb.check()
    errors += sb.errors
    returned_errors, returned_missing, returned_drained, returned_discards = returned_check(tb, sb, loop)
    errors += returned_errors

    # slot check and start window of every guarded packet
    certain = {}
    possible = {}
    for entry in sb.expected.values():
        packet = entry.link_packet
        if packet is None or packet.lead_cycle is None:
            continue
        lead = packet.lead_cycle
        verdicts = judge.verdicts(entry)
        for verdict in verdicts - {"pass"}:
            counts = possible.setdefault(entry.source, {})
            counts[verdict] = counts.get(verdict, 0) + 1
        if "pass" not in verdicts:
            if len(verdicts) == 1:
                counts = certain.setdefault(entry.source, {})
                verdict = next(iter(verdicts))
                counts[verdict] = counts.get(verdict, 0) + 1
            for port in entry.deliveries:
                errors.append(f"packet {entry.key}: lead in {lead} fails the slot check ({verdicts}), left at {port}")
            continue
        for port, seen in entry.deliveries.items():
            if seen.cycle is None:
                continue
            if not any(judge.window_of(entry, c) for c in range(lead + 1, seen.cycle + 1)):
                errors.append(f"packet {entry.key}: accepted in {lead}, left {port} in {seen.cycle}, window never open")

    # counters, with a range where synced was uncertain
    counters = await tb.global_counters()
    port_counters = {p: await tb.port_counters(p) for p in range(1, tb.tunnel_port + 1)}
    verdict_counters = [("GUARD_SLOT", "slot"), ("GUARD_UNSYNC", "unsync")]
    if PER_PROTOCOL:
        found = await class_counters(tb, range(1, tb.n + 1))
        counters.update({name: found[name] for name in ("GUARD_CLASS", "GUARD_UNCLASSIFIED")})
        verdict_counters += [("GUARD_CLASS", "class"), ("GUARD_UNCLASSIFIED", "unclassified")]
        for port in range(1, tb.n + 1):
            for name, verdict in (("CLASS", "class"), ("UNCLASSIFIED", "unclassified")):
                low = certain.get(port, {}).get(verdict, 0)
                high = possible.get(port, {}).get(verdict, 0)
                if not low <= found[(name, port)] <= high:
                    errors.append(f"port {port}: {name} {found[(name, port)]}, model {low} to {high}")
    for name, verdict in verdict_counters:
        low = sum(d.get(verdict, 0) for d in certain.values())
        high = sum(d.get(verdict, 0) for d in possible.values())
        if not low <= counters[name] <= high:
            errors.append(f"counter {name} {counters[name]}, model {low} to {high}")
    for port in range(1, tb.n + 1):
        low = sum(certain.get(port, {}).values())
        high = sum(possible.get(port, {}).values())
        seen = port_counters[port]["GUARD"]
        if port == BABBLER:
            seen -= counters["GUARD_TOKEN"]
        if not low <= seen <= high:
            errors.append(f"port {port}: GUARD {port_counters[port]['GUARD']}, model {low} to {high} slot discards")
        if port_counters[port]["EEP"] != summary["eep_link"].get(port, 0):
            errors.append(f"port {port}: EEP {port_counters[port]['EEP']}, expected {summary['eep_link'].get(port, 0)}")
    model_counts = engine.counts()
    for name, key in (("SLOT_SYNC_LOST", "sync_lost"), ("SLOT_IRRELEVANT", "irrelevant")):
        if counters[name] != model_counts.get(key, 0):
            errors.append(f"counter {name} {counters[name]}, model {model_counts.get(key, 0)}")
    if counters["GUARD_LENGTH"] or counters["GUARD_OVERRUN"]:
        errors.append("length or overrun cut with both rules off")

    # every packet left or was counted
    counted = 0
    for port in range(1, tb.local_port + 1):
        # a packet the local node would drop may be spilled or discarded before it gets there
        whole = summary["whole_missing"].get(port, 0) + summary["ln_discards"].get(port, 0)
        dynamic = port_counters[port]["SPILL"] - summary["static_spills"].get(port, 0)
        vanished = dynamic + port_counters[port]["GUARD"]
        counted += vanished
        if vanished > whole:
            errors.append(f"input {port}: {vanished} spills and discards, only {whole} packets missing")
    drains = sum(port_counters[p]["DRAIN"] for p in range(1, tb.local_port + 1))
    # LN_PID_DROP also counts looped packets cut to one data character, so it is a bound only
    counted += counters["LN_PID_DROP"]
    # a drained output too short to name its packet stands for a packet that
    # is already missing whole, or for a looped packet, so it is not added
    whole = sum(summary["whole_missing"].values()) + sum(summary["ln_discards"].values())
    partial = sum(summary["partial"].values()) - sum(summary["unnamed_partial"].values())
    if whole + partial > counted + drains:
        errors.append(f"{whole} packets missing or dropped by the model's local node and {partial} cut short,"
                      f" {counted} spills, discards and local drops, {drains} drains")
    receive_losses = sum(counters[n] for n in ("RX_TIMEOUT", "RX_QUEUE_DROP", "RX_NO_CELL"))
    if returned_missing > receive_losses + drains:
        errors.append(f"{returned_missing} looped packets missing, receive losses {receive_losses}, drains {drains}")
    if returned_discards > counters["LN_PID_DROP"]:
        errors.append(f"{returned_discards} looped packets dropped by the local node, LN_PID_DROP"
                      f" {counters['LN_PID_DROP']}")
    if counters["TX_FRAME"] != loop.count - frames_before:
        errors.append(f"TX_FRAME {counters['TX_FRAME']}, the MAC took {loop.count - frames_before} frames"
                      f" after the clear and {frames_before} before")
    for name, key in (("RX_BAD", "bad"), ("RX_GAP", "gap"), ("RX_FRAME", "good"), ("RX_EEP_END", "eep_end")):
        if counters[name] != loop.model.counts.get(key, 0):
            errors.append(f"counter {name} {counters[name]}, receiver model {loop.model.counts.get(key, 0)}")

    tb.log.info(
        f"seed {seed}: {summary['delivered']} deliveries, {whole} missing whole, {partial} cut by stops,"
        f" discards {certain}, uncertain {judge.uncertain}, frames {loop.passed} passed {loop.lost} lost {loop.bad} bad,"
        f" returned {len(sb.returned)} missing {returned_missing}"
    )
    tb.log.info(f"counters {({k: v for k, v in counters.items() if v})}")
    if not counters["GUARD_SLOT"] or not counters["GUARD_TOKEN"] or not loop.lost or not loop.bad:
        errors.append("the run saw no slot discard, token discard, lost frame or bad frame in one of them")
    if PER_PROTOCOL:
        passed = sum(1 for e in sb.expected.values() if e.source in per_protocol.ports and e.deliveries)
        tb.log.info(f"per-protocol packets delivered {passed}, class discards {counters['GUARD_CLASS']},"
                    f" unclassified {counters['GUARD_UNCLASSIFIED']}")
        if not passed or not counters["GUARD_CLASS"] or not counters["GUARD_UNCLASSIFIED"]:
            errors.append("the run saw no per-protocol delivery, class discard or unclassified discard"
                          " in one of them")
    if SCRUB_INTERVAL:
        if not planted:
            errors.append("no table error planted")
        errors += await scrub_checks(tb, planted)
    finish(tb, errors)
