import bisect

import cocotb
from cocotb.triggers import ValueChange

from sched_common import (
    CODE_TO_PUBLISHED,
    WRITE_TO_GUARD_EFFECT,
    ApbWatch,
    SlotWatch,
    configure_slots,
    finish,
    output_cycle,
    report,
    setup,
)
from sched_guard import ADDRESS, mask, routes, wait_accepted
from sched_timing import send_code, to_cycle
from sywmodel import REGS

ROWS = [mask(2), mask(1, 2), 0, mask(1, 2)]
DTS = 1024
SOURCES = (1, 2)
DESTINATION = {1: 3, 2: 4}
OFFSETS = range(-4, 5)


class GrantWatch:
    """Cycle of every crossbar grant pulse, by input port. The pulse marks the
    cycle in which the grant takes effect, which is where a guarded port's
    packet enters the crossbar."""

    def __init__(self, dut):
        self.signal = dut.in_grant
        self.grants = []
        cocotb.start_soon(self._run())

    async def _run(self):
        previous = 0
        while True:
            await ValueChange(self.signal)
            value = self.signal.value
            if not value.is_resolvable:
                continue
            value = int(value)
            rise = value & ~previous
            previous = value
            port = 1
            while rise:
                if rise & 1:
                    self.grants.append((output_cycle(), port))
                rise >>= 1
                port += 1

    def of(self, port, start=0):
        return [c for c, p in self.grants if p == port and c >= start]


class Modes:
    """Scheduling and guard bits in force at the guards by cycle."""

    def __init__(self, tb, apb):
        self.tb = tb
        self.apb = apb
        self.cycles = [-1]
        self.states = [{"sched": False, "guard": {}, "open": {}}]

    def _record(self, address, change):
        effect = self.apb.last_write(address) + WRITE_TO_GUARD_EFFECT
        state = {k: dict(v) if isinstance(v, dict) else v for k, v in self.states[-1].items()}
        change(state)
        self.cycles.append(effect)
        self.states.append(state)
        return effect

    async def sched(self, on):
        await self.tb.set_ctrl(sched=on)
        return self._record(REGS.CTRL, lambda s: s.update(sched=on))

    async def guard(self, port, on, fail_open):
        await self.tb.port_ctrl(port, guard=on, fail_open=fail_open)

        def change(state):
            state["guard"][port] = on
            state["open"][port] = fail_open

        return self._record(REGS.PORT_CTRL(port), change)

    def at(self, cycle):
        return self.states[bisect.bisect_right(self.cycles, cycle) - 1]


def slot_index_at(watch, cycle):
    starts = [c for c, _, _ in watch.slot_starts]
    position = bisect.bisect_right(starts, cycle) - 1
    return None if position < 0 else watch.slot_starts[position][1]


def invariant_errors(watch, modes, grants, ports, start):
    """Every grant of a guarded port, taking effect while the slot rules
    apply, must fall in a published slot whose row in the active table
    allows the port. While unsynchronized only a fail-open port may be
    granted."""
    errors = []
    checked = 0
    for cycle, port in grants.grants:
        if port not in ports or cycle < start:
            continue
        state = modes.at(cycle)
        if not state["sched"] or not state["guard"].get(port):
            continue
        checked += 1
        if not watch.synced.at(cycle):
            if not state["open"].get(port):
                errors.append(f"port {port}: fail-closed port granted in {cycle} while unsynchronized")
            continue
        index = slot_index_at(watch, cycle)
        if index is None or not ROWS[index] >> (port - 1) & 1:
            errors.append(
                f"port {port}: leading character entered the crossbar in {cycle}, "
                f"published slot {index} does not allow the port"
            )
    return errors, checked


async def hold_outputs(tb, sb, rng):
    """Stops the destination links and queues one packet from each source,
    so that both requests wait at their outputs. The packets are short
    enough to sit whole in the input FIFO before their grant."""
    for port in SOURCES:
        tb.links.set_running(DESTINATION[port], False)
    await tb.clocks(4)
    entries = [sb.send_link(port, ADDRESS + DESTINATION[port], 3, rng) for port in SOURCES]
    for entry in entries:
        await wait_accepted(entry.link_packet, tb.dut.clk)
    await tb.clocks(20)
    return entries


async def release(tb, cycle):
    """The destination links run again, sampled in `cycle`."""
    await to_cycle(tb, cycle - 2)
    for port in SOURCES:
        tb.links.set_running(DESTINATION[port], True)


async def release_with_code(tb, watch, code, planned):
    """A code sent for cycle `code` while the held outputs are released for
    `planned`. Returns the cycle in which the code was sampled and the first
    published rise of synced after it, or None."""
    task = cocotb.start_soon(release(tb, planned))
    sampled = await send_code(tb, 2, code)
    await task
    await tb.clocks(300)
    rise = [c for c, v in watch.synced.changes(sampled) if v]
    return sampled, rise[0] if rise else None


async def calibrate(tb, sb, rng, grants):
    """Cycles from the release of an output to the grant of the request
    waiting there, with the guards off."""
    await hold_outputs(tb, sb, rng)
    planned = tb.cycle + 30
    start = tb.cycle
    await release(tb, planned)
    await tb.idle(timeout=20000)
    seen = grants.of(1, start)
    assert seen, "calibration: the waiting packet was not granted"
    return seen[0] - planned


async def apb_latency(tb, apb):
    await to_cycle(tb, tb.cycle + 5)
    call = tb.cycle
    await tb.write(REGS.TOL, 16)
    return apb.last_write(REGS.TOL) - call


async def schedule(tb, sched=False):
    await configure_slots(tb, DTS, len(ROWS), k=2)
    for row, value in enumerate(ROWS):
        await tb.write(REGS.SCHED_MASK(row), value)
    await tb.write(REGS.SWAP, 1)


def closed_slot_target(tb, watch):
    """A cycle 500 cycles into the next published slot 2 (row 0 for both
    sources), from the published epoch starts."""
    epoch = DTS * len(ROWS)
    last = watch.epoch_starts[-1]
    start = last + 2 * DTS
    while start + 500 < tb.cycle + 300:
        start += epoch
    return start + 500


async def apply_at(tb, apb, effect, latency, write):
    await to_cycle(tb, effect - WRITE_TO_GUARD_EFFECT - latency)
    return await write()


def coverage_errors(name, table):
    missing = [k for k in OFFSETS if k not in table]
    if missing:
        return [f"{name}: offsets {missing} between the release and the change were not reached"]
    return []


async def scoreboard_errors(tb, sb, grants, start):
    await tb.idle(timeout=40000)
    sb.check()
    errors = list(sb.errors)
    for port in SOURCES:
        delivered = sum(
            1 for e in sb.expected.values()
            if e.source == port and e.deliveries and e.link_packet.lead_cycle >= start
        )
        granted = len(grants.of(port, start))
        if delivered != granted:
            errors.append(f"port {port}: {delivered} packets delivered, {granted} grants seen")
    return errors


async def race_setup(dut, seed):
    """Bench with its watches and mode record, the routes and the schedule."""
    tb, sb, rng = await setup(dut, seed=seed)
    watch = SlotWatch(dut)
    apb = ApbWatch(dut)
    grants = GrantWatch(dut)
    modes = Modes(tb, apb)
    await routes(tb)
    await schedule(tb)
    return tb, sb, rng, watch, apb, grants, modes


async def mode_change_race(dut, seed, name, change, undo, ports_of_trial):
    """Waiting requests released at every offset around a mode change that
    takes effect in a published slot whose row allows neither source."""
    tb, sb, rng, watch, apb, grants, modes = await race_setup(dut, seed)
    errors = []
    await tb.set_ctrl(master=True)
    latency = await apb_latency(tb, apb)
    to_grant = await calibrate(tb, sb, rng, grants)
    report(tb, f"{name}: release to grant, APB call to completion (cycles)", (to_grant, latency))
    start = tb.cycle
    await change.prepare(modes)

    table = {}
    for offset in OFFSETS:
        for port in ports_of_trial:
            await hold_outputs(tb, sb, rng)
            target = closed_slot_target(tb, watch)
            planned = target + offset - to_grant
            trial = tb.cycle
            task = cocotb.start_soon(release(tb, planned))
            effect = await apply_at(tb, apb, target, latency, lambda: change.apply(modes, port))
            await task
            await tb.clocks(300)
            actual = planned + to_grant - effect
            seen = {p: [g - effect for g in grants.of(p, trial)][:1] for p in SOURCES}
            table.setdefault(actual, []).append(seen)
            await undo(modes, port)
            await tb.idle(timeout=40000)
    report(tb, f"{name}: grant cycles relative to the change, by planned offset", dict(sorted(table.items())))
    errors += coverage_errors(name, table)
    found, checked = invariant_errors(watch, modes, grants, SOURCES, start)
    errors += found
    report(tb, f"{name}: grants checked under the slot rules", checked)
    errors += await scoreboard_errors(tb, sb, grants, start)
    finish(tb, errors)


class SchedulingOn:
    async def prepare(self, modes):
        await modes.guard(1, True, True)
        await modes.guard(2, True, False)

    async def apply(self, modes, port):
        return await modes.sched(True)


async def scheduling_off(modes, port):
    await modes.sched(False)


class GuardOn:
    async def prepare(self, modes):
        await modes.sched(True)
        await modes.guard(1, False, True)
        await modes.guard(2, False, False)

    async def apply(self, modes, port):
        return await modes.guard(port, True, port == 1)


async def guard_off(modes, port):
    await modes.guard(port, False, port == 1)


@cocotb.test()
async def test_scheduling_on_race(dut):
    """Scheduling turned on while a fail-open and a fail-closed guarded port
    wait for their outputs, released 4 cycles before to 4 cycles after."""
    await mode_change_race(dut, 121, "scheduling on", SchedulingOn(), scheduling_off, (1,))


@cocotb.test()
async def test_guard_on_race(dut):
    """The guard of a fail-open and then a fail-closed port turned on while
    both ports wait for their outputs."""
    await mode_change_race(dut, 122, "guard on", GuardOn(), guard_off, SOURCES)


@cocotb.test()
async def test_sync_rise_race(dut):
    """The first code after slave mode is entered synchronizes the engine
    while fail-open guarded ports wait for their outputs. The epoch it starts
    begins with slot 0, whose row allows port 2 but not port 1."""
    tb, sb, rng, watch, _, grants, modes = await race_setup(dut, 123)
    errors = []
    to_grant = await calibrate(tb, sb, rng, grants)
    start = tb.cycle
    await modes.guard(1, True, True)
    await modes.guard(2, True, True)
    await modes.sched(True)

    # from the code's sampling to the published synced; the first trial
    # plans with the specification's figure and the rest with what was seen
    to_synced = CODE_TO_PUBLISHED
    table = {}
    rises = []
    for offset in list(OFFSETS) + [0, 1, 2]:
        # leave master mode to lose synchronization
        await tb.set_ctrl(master=True)
        await tb.clocks(20)
        await tb.set_ctrl(master=False)
        await tb.clocks(20)
        tb.tcode.counter = (await tb.read(REGS.STATUS)) >> REGS.STATUS_TIME_SHIFT & 0x3F
        if watch.synced.at(tb.cycle):
            errors.append(f"still synchronized in {tb.cycle} after leaving master mode")
        await hold_outputs(tb, sb, rng)
        trial = tb.cycle
        code = tb.cycle + 40
        planned = code + to_synced + offset - to_grant
        sampled, rise = await release_with_code(tb, watch, code, planned)
        if rise is None:
            errors.append(f"code sampled in {sampled} did not synchronize the engine")
            await tb.idle(timeout=40000)
            continue
        rises.append(rise - sampled)
        to_synced = rise - sampled
        if rise not in watch.epoch_starts:
            errors.append(f"synced rose in {rise} without a published epoch start")
        actual = planned + to_grant - rise
        seen = {p: [g - rise for g in grants.of(p, trial)][:1] for p in SOURCES}
        table.setdefault(actual, []).append(seen)
        await tb.idle(timeout=40000)
    report(tb, "code sampled to synced published (cycles)", sorted(set(rises)))
    report(tb, "grant cycles relative to synced, by planned offset", dict(sorted(table.items())))
    errors += coverage_errors("sync rise", table)
    found, checked = invariant_errors(watch, modes, grants, SOURCES, start)
    errors += found
    report(tb, "grants checked under the slot rules", checked)
    errors += await scoreboard_errors(tb, sb, grants, start)
    finish(tb, errors)
