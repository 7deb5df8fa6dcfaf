import random

import cocotb
from cocotb.triggers import Timer

from sched_common import (
    CODE_TO_ENGINE,
    CODE_TO_PUBLISHED,
    WRITE_TO_GUARD_EFFECT,
    ApbWatch,
    SlotWatch,
    configure_slots,
    finish,
    report,
    setup,
    swap_tables,
    write_rows,
)
from sched_timing import send_code, to_cycle
from sywmodel import REGS
from sywmodel.slot import FRACTION, SLOT_LEAD, SlotConfig, SlotEngine
from sywtb import EEP, EOP
from sywtb.links import CLOCK_PS

ADDRESS = 40


def mask(*ports):
    value = 0
    for p in ports:
        value |= 1 << (p - 1)
    return value


async def routes(tb):
    for link in range(1, tb.n + 1):
        await tb.set_route(ADDRESS + link, [link])


async def guards(tb, ports, fail_open=(), overrun=0):
    for port in ports:
        await tb.port_ctrl(port, guard=True, fail_open=port in fail_open)
        await tb.write(REGS.PORT_OVERRUN(port), overrun)


async def master_schedule(tb, rows, dts=1024):
    await configure_slots(tb, dts, len(rows), k=2)
    await write_rows(tb, rows)
    await swap_tables(tb)
    await tb.set_ctrl(master=True)
    await tb.clocks(20)
    await tb.set_ctrl(sched=True)


async def wait_accepted(packet, clk, limit=100000):
    for _ in range(limit // 8):
        if len(packet.accepted) >= len(packet.chars) or packet.cut is not None:
            return
        await Timer(8 * CLOCK_PS, unit="ps")


async def random_traffic(tb, sb, rng, links, until):
    """Packets of 3 to 40 data characters between the links, with gaps, so
    that leading characters fall anywhere in the slots."""

    async def source(link):
        while tb.cycle < until:
            dest = rng.choice([p for p in links if p != link])
            entry = sb.send_link(link, ADDRESS + dest, rng.randint(3, 40), rng)
            await wait_accepted(entry.link_packet, tb.dut.clk)
            gap = rng.choice([0, 0, rng.randint(1, 40), rng.randint(40, 600)])
            if gap:
                await Timer(gap * CLOCK_PS, unit="ps")

    tasks = [cocotb.start_soon(source(link)) for link in links]
    for task in tasks:
        await task


def lead_outcomes(tb, sb, watch, ports, start=None):
    """Sorts the packets of guarded ports by the published row at the cycle
    in which their leading character was accepted, and checks every delivered
    one against the start window."""
    result = {"discard": {}, "kept_missing": {}, "delivered": 0, "errors": []}
    for entry in sb.expected.values():
        packet = entry.link_packet
        if entry.source not in ports or packet is None or packet.lead_cycle is None:
            continue
        lead = packet.lead_cycle
        if start is not None and lead < start:
            continue
        allowed = watch.allowed(entry.source, lead)
        if not allowed:
            result["discard"][entry.source] = result["discard"].get(entry.source, 0) + 1
            for port in entry.deliveries:
                result["errors"].append(
                    f"packet {entry.key}: leading character accepted in {lead}, row "
                    f"{watch.row_cur.at(lead):#x} does not allow port {entry.source}, left at {port}"
                )
            continue
        if not entry.deliveries:
            result["kept_missing"][entry.source] = result["kept_missing"].get(entry.source, 0) + 1
            continue
        result["delivered"] += 1
        for port, seen in entry.deliveries.items():
            first = seen.cycle if seen.cycle is not None else lead
            if not any(watch.window(entry.source, c) for c in range(lead, first + 1)):
                result["errors"].append(
                    f"packet {entry.key}: accepted in {lead}, left at {port} in {first}, "
                    f"no cycle between with the start window open"
                )
    return result


@cocotb.test()
async def test_guard_invariant(dut):
    """Random guarded traffic on four links, master mode, guards and
    scheduling on.

    The published row is read from the slot engine and the packets at the
    link ports. The slot check is seen exactly: the row of the cycle in which
    each leading character was accepted decides whether it is discarded and
    counted. The grant itself is not visible from the ports, so a delivered
    packet is only required to have an open start window somewhere between
    its acceptance and its first output character. A grant in a closed cycle
    inside that interval is left to the bound guard checker."""
    tb, sb, rng = await setup(dut, seed=81)
    watch = SlotWatch(dut)
    errors = []
    await routes(tb)
    links = list(range(1, tb.n + 1))
    await guards(tb, links, fail_open=(1, 2))
    rows = [mask(1, 2, 5), mask(3, 4), mask(1, 3, 5), mask(2, 4), mask(1, 2, 3, 4), 0]
    await master_schedule(tb, rows)
    await tb.clear_counters()
    await random_traffic(tb, sb, rng, links, tb.cycle + 60000)
    await tb.idle(timeout=100000)
    sb.check()
    errors += sb.errors
    outcome = lead_outcomes(tb, sb, watch, links)
    errors += outcome["errors"]

    counters = await tb.global_counters()
    discards = sum(outcome["discard"].values())
    kept_missing = sum(outcome["kept_missing"].values())
    report(tb, "guarded packets sent", len(sb.expected))
    report(tb, "delivered", outcome["delivered"])
    report(tb, "leading characters outside an allowed slot", outcome["discard"])
    report(tb, "passed the slot check but not delivered", outcome["kept_missing"])
    report(tb, "counters", {n: counters[n] for n in ("GUARD_SLOT", "GUARD_UNSYNC", "SPILL_WINDOW",
                                                     "SPILL_TIMEOUT", "SLOT_SYNC_LOST")})
    if counters["GUARD_SLOT"] != discards:
        errors.append(f"GUARD_SLOT {counters['GUARD_SLOT']}, expected {discards}")
    for port in links:
        value = await tb.read(REGS.PCNT_GUARD(port))
        if value != outcome["discard"].get(port, 0):
            errors.append(f"port {port}: GUARD {value}, expected {outcome['discard'].get(port, 0)}")
    spills = counters["SPILL_WINDOW"] + counters["SPILL_TIMEOUT"]
    if spills != kept_missing:
        errors.append(
            f"{kept_missing} packets passed the slot check and vanished, SPILL_WINDOW "
            f"{counters['SPILL_WINDOW']} and SPILL_TIMEOUT {counters['SPILL_TIMEOUT']}"
        )
    for name in ("GUARD_UNSYNC", "GUARD_TOKEN", "GUARD_LENGTH", "GUARD_OVERRUN",
                 "SPILL_ADDR", "SPILL_UNMAPPED", "SPILL_DENIED"):
        if counters[name]:
            errors.append(f"counter {name} is {counters[name]}, expected 0")
    if discards == 0 or outcome["delivered"] == 0:
        errors.append("traffic did not reach both allowed and disallowed slots")
    irq = await tb.read(REGS.IRQ_STATUS)
    if discards and not irq & REGS.IRQ_GUARD_DROP:
        errors.append("IRQ_STATUS guard discard bit not set")
    finish(tb, errors)


async def probe(tb, link, dest, cycle, sb, rng, length=6):
    """A short packet whose leading character is offered for `cycle`."""
    await to_cycle(tb, cycle - 2)
    return sb.send_link(link, ADDRESS + dest, length, rng)


async def classify(tb, entry, before):
    """What happened to one probe, from the counters it moved."""
    await wait_accepted(entry.link_packet, tb.dut.clk)
    await tb.clocks(150)
    after = {n: await tb.global_counter(n) for n in ("GUARD_SLOT", "SPILL_WINDOW")}
    moved = {n: after[n] - before[n] for n in after}
    return moved, after


def probe_outcome(sb, entry, moved):
    sb.collect()
    if entry.deliveries:
        return "delivered"
    if moved["GUARD_SLOT"]:
        return "discarded"
    if moved["SPILL_WINDOW"]:
        return "window spill"
    return "lost"


def judge(errors, name, allowed, lead, place, outcome):
    if not allowed and outcome != "discarded":
        errors.append(f"{name}: lead in {lead} ({place:+d} from the boundary) outside the slot: {outcome}")
    if allowed and outcome not in ("delivered", "window spill"):
        errors.append(f"{name}: lead in {lead} ({place:+d} from the boundary) inside the slot: {outcome}")


@cocotb.test()
async def test_leads_at_slot_end(dut):
    """Leading characters in each of the last cycles of an allowed slot, in
    master mode and before an early time-code in slave mode."""
    tb, sb, rng = await setup(dut, seed=82)
    watch = SlotWatch(dut)
    errors = []
    await routes(tb)
    await guards(tb, [1])
    # port 1 may start in slots 0 and 2 only
    await master_schedule(tb, [mask(1), 0, mask(1), 0])
    await tb.clocks(100)
    counts = {n: await tb.global_counter(n) for n in ("GUARD_SLOT", "SPILL_WINDOW")}
    anchor = watch.epoch_starts[0]
    table = {}
    for offset in list(range(-1, 9)) * 2:
        m = 1
        while anchor + 1024 * m - offset - 4 < tb.cycle + 20:
            m += 2
        boundary = anchor + 1024 * m
        entry = await probe(tb, 1, 2, boundary - offset, sb, rng)
        moved, counts = await classify(tb, entry, counts)
        lead = entry.link_packet.lead_cycle
        place = lead - boundary
        outcome = probe_outcome(sb, entry, moved)
        table.setdefault(place, []).append(outcome)
        judge(errors, "master", watch.allowed(1, lead), lead, place, outcome)
    report(tb, "outcome by lead cycle relative to the end of the allowed slot",
           dict(sorted(table.items())))
    for place in range(-5, 0):
        if place not in table:
            errors.append(f"no leading character was accepted {-place} cycles before the slot end")

    # slave mode: the last slot allows port 1 and an early code ends it
    await tb.set_ctrl(master=False)
    await configure_slots(tb, 2000, 4, k=2)
    await write_rows(tb, [0, 0, 0, mask(1)])
    await swap_tables(tb)
    await tb.clocks(200)
    model = SlotEngine(SlotConfig(dts=2000 * FRACTION, cts=4, k=2, tol=16))
    await send_code(tb, 1, tb.cycle + 10, model)
    early_table = {}
    for offset in list(range(-1, 8)) * 2:
        # early by 40 at the end of this epoch, then late by 40 in the next
        code = model.epoch.end - CODE_TO_ENGINE - 40
        published = code + CODE_TO_PUBLISHED
        lead_cycle = published - offset
        if min(code, lead_cycle) - 2 <= tb.cycle:
            errors.append("probe planned in the past")
            break
        # the code and the probe are planned independently, either may go first
        code_task = cocotb.start_soon(send_code(tb, 1, code, model))
        probe_task = cocotb.start_soon(probe(tb, 1, 2, lead_cycle, sb, rng))
        sampled = await code_task
        entry = await probe_task
        moved, counts = await classify(tb, entry, counts)
        lead = entry.link_packet.lead_cycle
        place = lead - (sampled + CODE_TO_PUBLISHED)
        outcome = probe_outcome(sb, entry, moved)
        early_table.setdefault(place, []).append(outcome)
        judge(errors, "early code", watch.allowed(1, lead), lead, place, outcome)
        model.advance(tb.cycle)
        await send_code(tb, 1, model.epoch.end - CODE_TO_ENGINE + 40, model)
    report(tb, "outcome by lead cycle relative to the early code's published epoch start",
           dict(sorted(early_table.items())))
    for place in range(-5, 0):
        if place not in early_table:
            errors.append(f"early code: no leading character {-place} cycles before the epoch start")
    if model.counts().get("range") or model.counts().get("sync_lost"):
        errors.append(f"the probe codes upset the engine in the model: {model.counts()}")
    outcome = lead_outcomes(tb, sb, watch, [1])
    errors += outcome["errors"]
    finish(tb, errors)


@cocotb.test()
async def test_sync_loss_in_flight(dut):
    """The third irrelevant code while long guarded packets are in flight on a
    fail-open and a fail-closed port."""
    tb, sb, rng = await setup(dut, seed=83)
    watch = SlotWatch(dut)
    errors = []
    await routes(tb)
    overrun = 1500
    await guards(tb, [1, 2], fail_open=(1,), overrun=overrun)
    rows = [mask(1, 2, 3, 4, 5)] * 4
    await configure_slots(tb, 1024, 4, k=2)
    await write_rows(tb, rows)
    await swap_tables(tb)
    await tb.set_ctrl(sched=True)
    first = await send_code(tb, 3, tb.cycle + 10)
    await tb.clocks(100)
    await tb.clear_counters()

    # 1,500-character packets take about 16,000 cycles, the loss comes at
    # most 6,500 cycles after their start
    open_packet = sb.send_link(1, ADDRESS + 3, 1500, rng)
    closed_packet = sb.send_link(2, ADDRESS + 4, 1500, rng)
    await tb.clocks(300)
    # codes in slot 1 and 2 of an epoch started by a code are irrelevant
    base = first + 4096 * ((tb.cycle - first) // 4096 + 1)
    for offset in (1500, 1700, 1900):
        await send_code(tb, 3, base + offset)
    await tb.clocks(200)
    status = await tb.read(REGS.STATUS)
    if status & REGS.STATUS_SYNCED:
        errors.append("still synchronized after the third irrelevant code")

    # packets behind: fail-open passes, fail-closed is discarded
    after_open = sb.send_link(1, ADDRESS + 3, 20, rng)
    after_closed = sb.send_link(2, ADDRESS + 4, 20, rng)
    await tb.idle(timeout=60000)
    sb.collect()
    got_open = open_packet.deliveries.get(3)
    got_closed = closed_packet.deliveries.get(4)
    report(tb, "fail-open packet in flight", None if got_open is None else
           f"{len(got_open.chars)} characters, end {got_open.end:#x}")
    report(tb, "fail-closed packet in flight", None if got_closed is None else
           f"{len(got_closed.chars)} characters, end {got_closed.end:#x}, first at {got_closed.cycle}")
    if got_open is None or got_open.end != EOP or len(got_open.chars) != len(open_packet.chars):
        errors.append("fail-open: the packet in flight at the loss did not arrive whole")
    if got_closed is None or got_closed.end != EEP or len(got_closed.chars) >= len(closed_packet.chars):
        errors.append(
            "fail-closed: the packet in flight was not cut by the overrun rule after the loss"
        )
    if 3 not in after_open.deliveries:
        errors.append("fail-open: a packet started while unsynchronized did not pass")
    if after_closed.deliveries:
        errors.append("fail-closed: a packet started while unsynchronized was delivered")
    counters = await tb.global_counters()
    report(tb, "counters after the loss", {n: counters[n] for n in (
        "GUARD_OVERRUN", "GUARD_UNSYNC", "SLOT_SYNC_LOST", "SLOT_IRRELEVANT")})
    want = {"GUARD_OVERRUN": 1, "GUARD_UNSYNC": 1, "SLOT_SYNC_LOST": 1, "SLOT_IRRELEVANT": 3}
    for name, value in want.items():
        if counters[name] != value:
            errors.append(f"counter {name} {counters[name]}, expected {value}")
    finish(tb, errors)


def rule_verdict(sched, guard, fail_open, synced, allowed):
    """Slot check of a leading character as the guard rules state it."""
    if not (sched and guard):
        return "pass"
    if not synced:
        return "pass" if fail_open else "unsync"
    return "pass" if allowed else "slot"


@cocotb.test()
async def test_scheduling_on_unsynchronized(dut):
    """Scheduling turned on while the engine is unsynchronized. Sync is lost
    once with scheduling off and once with it on, and scheduling is turned
    on again in each case before the resynchronizing code."""
    tb, sb, rng = await setup(dut, seed=84)
    apb = ApbWatch(dut)
    errors = []
    await routes(tb)
    fail_open = {1: True, 2: False}
    await guards(tb, fail_open, fail_open=[p for p, o in fail_open.items() if o])
    rows = [mask(1, 2, 3, 4, 5)] * 4
    await configure_slots(tb, 1024, 4, k=2)
    await write_rows(tb, rows)
    await swap_tables(tb)
    engine = SlotEngine(SlotConfig(dts=1024 * FRACTION, cts=4, k=2, tol=16))
    changes = []
    sched = {"on": False}

    async def set_sched(on):
        await tb.set_ctrl(sched=on)
        changes.append(apb.last_write(REGS.CTRL) + WRITE_TO_GUARD_EFFECT)
        sched["on"] = on
        await tb.clocks(50)

    def published_synced(cycle):
        value = False
        for changed, state in engine.sync_changes:
            if changed + SLOT_LEAD <= cycle:
                value = state
        return value

    async def lose_sync():
        # codes in slots 1 and 2 of an epoch are irrelevant
        engine.advance(tb.cycle)
        base = engine.epoch.start + 4096 * ((tb.cycle + 200 - engine.epoch.start) // 4096 + 1)
        for offset in (1500, 1700, 1900):
            sampled = await send_code(tb, 3, base + offset - CODE_TO_ENGINE, engine)
        await tb.clocks(200)
        return sampled + CODE_TO_ENGINE

    async def resync(third):
        # measured from the third irrelevant code, dt gives D_TS = 1,024 again
        await send_code(tb, 3, third + 4096 - CODE_TO_ENGINE, engine)
        await tb.clocks(200)

    phases = []

    async def probes(name):
        before = await tb.global_counters()
        entries = {p: sb.send_link(p, ADDRESS + 3 + p % 2, 8, rng) for p in fail_open}
        for entry in entries.values():
            await wait_accepted(entry.link_packet, tb.dut.clk)
        await tb.clocks(300)
        after = await tb.global_counters()
        phases.append((name, sched["on"], entries, {n: after[n] - before[n] for n in after}))

    await set_sched(True)
    await send_code(tb, 3, tb.cycle + 10, engine)
    await tb.clocks(200)
    await probes("synchronized, scheduling on")
    await set_sched(False)
    third = await lose_sync()
    await probes("lost with scheduling off")
    await set_sched(True)
    await probes("scheduling turned on while unsynchronized")
    await resync(third)
    await probes("resynchronized")
    third = await lose_sync()
    await probes("lost with scheduling on")
    await set_sched(False)
    await set_sched(True)
    await probes("scheduling off and on while unsynchronized")
    await resync(third)
    await probes("resynchronized again")
    await tb.idle(timeout=20000)
    sb.check()
    errors += sb.errors

    for name, on, entries, moved in phases:
        want = {"unsync": 0, "slot": 0}
        outcome = {}
        for port, entry in entries.items():
            lead = entry.link_packet.lead_cycle
            near_sync = any(abs(lead - c - SLOT_LEAD) < 100 for c, _ in engine.sync_changes)
            if near_sync or any(abs(lead - c) < 20 for c in changes):
                errors.append(f"{name}: port {port} lead in {lead} too close to a change to judge")
                continue
            synced = published_synced(lead)
            verdict = rule_verdict(on, True, fail_open[port], synced, rows[0] >> (port - 1) & 1)
            if verdict != "pass":
                want[verdict] += 1
            delivered = bool(entry.deliveries)
            outcome[port] = (verdict, "synced" if synced else "unsynced",
                             "delivered" if delivered else "not delivered")
            if delivered != (verdict == "pass"):
                errors.append(f"{name}: port {port} lead in {lead}, rule gives {verdict},"
                              f" {'delivered' if delivered else 'not delivered'}")
        report(tb, name, outcome)
        if moved["GUARD_UNSYNC"] != want["unsync"] or moved["GUARD_SLOT"] != want["slot"]:
            errors.append(f"{name}: GUARD_UNSYNC +{moved['GUARD_UNSYNC']} GUARD_SLOT +{moved['GUARD_SLOT']},"
                          f" rule gives {want}")
    counts = engine.counts()
    if counts.get("sync_lost") != 2 or counts.get("range"):
        errors.append(f"the codes did not take the engine model through two losses: {counts}")
    finish(tb, errors)
