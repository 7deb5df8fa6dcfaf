import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from common import finish, setup, spill_checks
from ecc_common import (
    ECC_IRQ,
    Banks,
    apb_access,
    class_counters,
    clear_all,
    clear_class_counters,
    clear_ecc,
    clear_log_irq,
    counter_errors,
    inject_errors,
    log_irq_errors,
    port_mode,
    route_read_errors,
    sched_read_errors,
    scrub_passes,
    set_guard_class,
    status_bank_errors,
)
from sched_common import SlotWatch, configure_slots
from sywmodel import REGS, DataRecord, Router, build_frame
from sywmodel.ecc import (
    CLASS,
    CLASS_WORD_BITS,
    IRQ_SPILL,
    LINKS_PER_GROUP,
    MASK,
    PROTOCOL,
    ROUTE_FIRST,
    SWEEP_CYCLES,
    class_groups,
    code_width,
    inject_value,
    link_classes,
    mask_data_bits,
    routing_copies,
    routing_data_bits,
    scrub_race,
)
from sywtb import EOP
from sywtb.env import counter_names
from tunnel_common import tunnel_on, watch_outputs

DTS = 1024
# grant to output: the latency bound and two characters waiting in the
# output stage for the codec
LEAVE_SLACK = 10 + 2 * 11 + 4
# a guarded packet waits behind the one before it, of at most 26 characters
# at about 11 cycles each, before its request is ready
WINDOW_REACH = 26 * 11 + LEAVE_SLACK


def judge_race(tb, results, errors):
    """Race trials (write offset, corrected count, ...) against the model's single step."""
    # the model gives 0 before the read and 1 after it: one step, both sides seen
    counts = [trial[1] for trial in sorted(results)]
    first = counts.index(1) if 1 in counts else None
    if first is None or first == 0 or any(c != 0 for c in counts[:first]) or any(c != 1 for c in counts[first:]):
        errors.append(f"corrected counts by write offset {counts}, expected 0 before one offset and 1 from it")
    else:
        read_cycle = sorted(results)[first][0]
        for offset, count, *_ in results:
            if scrub_race(offset, read_cycle)[0] != count:
                errors.append(f"offset {offset}: count {count}, model {scrub_race(offset, read_cycle)[0]}")
        tb.log.info(f"window writes from {read_cycle} cycles after the SCRUB write came after the scrub read")
    if len({trial[0] for trial in results}) != len(results):
        errors.append("two trials completed their window write at the same offset")


def mask(*ports):
    value = 0
    for port in ports:
        value |= 1 << (port - 1)
    return value


async def send_local(tb, sb, address, length, rng):
    seq, chars = sb.payload(tb.local_port, address, length, rng)
    sb.add(tb.local_port, seq, chars)
    await tb.ln_send(0, chars)


async def send_tunnel(tb, sb, sequence, source, address, length, rng):
    """One packet from remote port `source`, alone in tunnel frame `sequence`."""
    seq, chars = sb.payload(tb.tunnel_port, address, length, rng)
    sb.add(tb.tunnel_port, seq, chars)
    frame = build_frame(tb.tunnel, sequence, [DataRecord(source, bytes(chars))],
                        dst=tb.tunnel.local, src=tb.tunnel.remote)
    await tb.mac_rx.send(frame)


def copy_sources(tb):
    """One source port served by each routing copy."""
    sources = {copy: [8 * copy + 1] for copy in routing_copies(tb.n) if copy < 3}
    sources[3] = [tb.local_port, tb.tunnel_port]
    return sources


# routing copies

@cocotb.test()
async def test_routing_copies(dut):
    """Single and double errors planted in each routing copy, looked up from
    a source of every copy and read through the window."""
    tb, sb, rng = await setup(dut, seed=201)
    errors = []
    await clear_all(tb)
    sources = copy_sources(tb)
    tunnel_ok = await tunnel_on(tb)
    if not tunnel_ok:
        errors.append("STATUS.TUNNEL_RUNNING not set")
    sequence = 0
    width = code_width(routing_data_bits(tb.n))

    async def lookups(address):
        nonlocal sequence
        for copy, ports in sources.items():
            for source in ports:
                if source <= tb.n:
                    sb.send_link(source, address, 12, rng)
                elif source == tb.local_port:
                    await send_local(tb, sb, address, 12, rng)
                else:
                    await send_tunnel(tb, sb, sequence, 1, address, 12, rng)
                    sequence += 1
        await tb.mac_rx.wait()
        await tb.idle(timeout=100000)

    for copy in routing_copies(tb.n):
        for double in (False, True):
            label = f"copy {copy} {'double' if double else 'single'}"
            address = ROUTE_FIRST + 8 + 2 * copy + double
            bit_a = rng.randrange(width)
            bit_b = (bit_a + rng.randrange(1, width)) % width if double else None
            await clear_log_irq(tb)
            await tb.inject(inject_value(bit_a, bit_b, copy=copy))
            await tb.set_route(address, [2])
            errors += await inject_errors(tb, label)
            await lookups(address)
            errors += await route_read_errors(tb, address, label)
            errors += await counter_errors(tb, label)
            errors += await log_irq_errors(tb, label, ECC_IRQ | IRQ_SPILL)
            tb.log.info(f"{label}: bits {bit_a} {bit_b}, log {tb.protection.log:#06x}")

    # rewriting the entry repairs every copy
    for copy in routing_copies(tb.n):
        await tb.set_route(ROUTE_FIRST + 8 + 2 * copy + 1, [3])
        await lookups(ROUTE_FIRST + 8 + 2 * copy + 1)
    errors += await counter_errors(tb, "after the rewrite")

    summary = sb.check()
    errors += sb.errors
    errors += await spill_checks(tb, summary)
    tunnel_spills = await tb.read(REGS.PCNT_SPILL(tb.tunnel_port))
    if tunnel_spills != tb.protection.port_spills.get(tb.tunnel_port, 0):
        errors.append(f"port {tb.tunnel_port} SPILL {tunnel_spills}, model {tb.protection.port_spills.get(tb.tunnel_port, 0)}")
    tb.log.info(f"spill reasons {summary['reasons']}, counters {tb.protection.counter_values()}")
    finish(tb, errors)


@cocotb.test()
async def test_injection_register(dut):
    """ARM, DOUBLE, STORE and COPY rules: bits outside the word, equal bits,
    a copy that does not exist and the store that clears ARM."""
    tb, sb, rng = await setup(dut, seed=202)
    errors = []
    banks = Banks(tb)
    await clear_all(tb)
    width = code_width(routing_data_bits(tb.n))
    absent = [c for c in range(3) if c not in routing_copies(tb.n)]
    cases = [
        ("bit outside the word", inject_value(width, copy=0)),
        ("last bit of the word", inject_value(width - 1, copy=0)),
        ("equal bits", inject_value(5, 5, copy=0)),
        ("second bit outside", inject_value(2, 63, copy=0)),
        ("overall parity bit and a data bit", inject_value(width - 1, 0, copy=3)),
    ]
    if absent:
        cases.append(("absent copy", inject_value(1, 2, copy=absent[0])))
    for index, (label, value) in enumerate(cases):
        address = 100 + index
        await tb.inject(value)
        errors += await inject_errors(tb, f"{label} before the write")
        # a schedule write leaves a routing arm in place
        await banks.write(10 + index, MASK, mask(1))
        errors += await inject_errors(tb, f"{label} after a schedule write")
        await tb.set_route(address, [3])
        errors += await inject_errors(tb, f"{label} after the write")
        sb.send_link(1, address, 10, rng)
        await send_local(tb, sb, address, 10, rng)
        await tb.idle(timeout=50000)
        errors += await route_read_errors(tb, address, label)
        errors += await counter_errors(tb, label)

    # a schedule arm is not taken by a routing write
    await tb.inject(inject_value(3, schedule=True))
    await tb.set_route(120, [2])
    errors += await inject_errors(tb, "schedule arm after a routing write")
    await banks.write(20, PROTOCOL, 5)
    errors += await inject_errors(tb, "schedule arm after a schedule write")
    errors += await sched_read_errors(tb, banks, 20, PROTOCOL, "schedule arm")
    errors += await counter_errors(tb, "schedule arm")
    summary = sb.check()
    errors += sb.errors
    errors += await spill_checks(tb, summary)
    finish(tb, errors)


# schedule banks, window side

@cocotb.test()
async def test_schedule_banks(dut):
    """Single and double errors in both fields of a row of each bank, read
    through the window, with the log and interrupts, and repaired by a write."""
    tb, sb, rng = await setup(dut, seed=203)
    errors = []
    banks = Banks(tb)
    await clear_all(tb)
    await configure_slots(tb, DTS, 4)
    await tb.set_ctrl(master=True)
    widths = {MASK: code_width(mask_data_bits(tb.n)), PROTOCOL: code_width(3)}
    values = {MASK: mask(1, 3, tb.local_port), PROTOCOL: 0b110}
    for round_ in range(2):
        errors += await status_bank_errors(tb, f"round {round_}")
        bank = banks.shadow
        for which in (MASK, PROTOCOL):
            for double in (False, True):
                row = 8 + 4 * which + 2 * double + round_ * 16
                label = f"bank {bank} row {row} field {which} {'double' if double else 'single'}"
                bit_a = rng.randrange(widths[which])
                bit_b = (bit_a + rng.randrange(1, widths[which])) % widths[which] if double else None
                await clear_log_irq(tb)
                await banks.write(row, which, values[which], inject_value(bit_a, bit_b, schedule=True))
                errors += await inject_errors(tb, label)
                for _ in range(2):
                    errors += await sched_read_errors(tb, banks, row, which, label)
                errors += await sched_read_errors(tb, banks, row, 1 - which, label + ", other field")
                errors += await counter_errors(tb, label)
                errors += await log_irq_errors(tb, label)
                await banks.write(row, which, values[which])
                errors += await sched_read_errors(tb, banks, row, which, label + ", rewritten")
                errors += await counter_errors(tb, label + ", rewritten")
        if not await banks.swap():
            errors.append("SWAP_PENDING did not fall")
    errors += await status_bank_errors(tb, "end")
    finish(tb, errors)


@cocotb.test()
async def test_half_row_write(dut):
    """Double errors in both fields of a row. Writing the mask alone repairs
    only the mask, the protocol field still reports its error on the next
    read, and writing it repairs the row."""
    tb, sb, rng = await setup(dut, seed=204)
    errors = []
    banks = Banks(tb)
    await clear_all(tb)
    row = 21
    await banks.write(row, MASK, mask(2), inject_value(0, 4, schedule=True))
    await banks.write(row, PROTOCOL, 0b101, inject_value(1, 6, schedule=True))
    for which in (MASK, PROTOCOL):
        errors += await sched_read_errors(tb, banks, row, which, "both fields bad")
    await banks.write(row, MASK, mask(2, 3))
    errors += await sched_read_errors(tb, banks, row, MASK, "mask written")
    errors += await sched_read_errors(tb, banks, row, PROTOCOL, "mask written, protocol field")
    await clear_log_irq(tb)
    errors += await sched_read_errors(tb, banks, row, PROTOCOL, "protocol field read again")
    errors += await log_irq_errors(tb, "protocol field read again")
    await banks.write(row, PROTOCOL, 0b110)
    for which in (MASK, PROTOCOL):
        errors += await sched_read_errors(tb, banks, row, which, "both written")
    errors += await counter_errors(tb, "end")
    if tb.protection.counters.get(47 + banks.shadow) != 4:
        errors.append(f"model counts {tb.protection.counters}, expected four uncorrectable reads")
    finish(tb, errors)


# table error spills by reason

@cocotb.test()
async def test_table_error_spills(dut):
    """Table-error spills from a link, the local node and the tunnel, each
    counted by reason and at its input, next to an unmapped spill."""
    tb, sb, rng = await setup(dut, seed=205)
    errors = []
    await clear_all(tb)
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    link_bad, local_bad = 50, 51
    await tb.inject(inject_value(2, 9, copy=0))
    await tb.set_route(link_bad, [3])
    await tb.inject(inject_value(0, 11, copy=3))
    await tb.set_route(local_bad, [3])
    sequence = 0
    for address in (link_bad, local_bad, 52):
        sb.send_link(1, address, 9, rng)
        sb.send_link(2, address, 9, rng)
        await send_local(tb, sb, address, 9, rng)
        await send_tunnel(tb, sb, sequence, 2, address, 9, rng)
        sequence += 1
    await tb.mac_rx.wait()
    await tb.idle(timeout=100000)
    summary = sb.check()
    errors += sb.errors
    errors += await spill_checks(tb, summary)
    reasons = summary["reasons"]
    tb.log.info(f"spill reasons {reasons}, model counters {tb.protection.counter_values()}")
    if reasons.get("table") != 4 or tb.protection.counters.get(35) != 3 or tb.protection.counters.get(36) != 1:
        errors.append(f"model: reasons {reasons}, counters {tb.protection.counters}, expected 4 table spills")
    errors += await counter_errors(tb, "spills")
    counters = await tb.global_counters()
    for name, key in (("SPILL_UNMAPPED", "unmapped"),):
        want = sum(1 for e in sb.expected.values() if e.source <= tb.local_port and e.result.reason == key)
        if counters[name] != want:
            errors.append(f"counter {name} {counters[name]}, model {want}")
    rx_unmapped = sum(1 for e in sb.expected.values() if e.source == tb.tunnel_port and e.result.reason == "unmapped")
    if counters["RX_SPILL"] != rx_unmapped:
        errors.append(f"counter RX_SPILL {counters['RX_SPILL']}, model {rx_unmapped} (table errors apart)")
    port26 = await tb.read(REGS.PCNT_SPILL(tb.tunnel_port))
    want26 = tb.protection.port_spills.get(tb.tunnel_port, 0) + rx_unmapped
    if port26 != want26:
        errors.append(f"port {tb.tunnel_port} SPILL {port26}, model {want26}")
    errors += await log_irq_errors(tb, "spills", ECC_IRQ | IRQ_SPILL)
    finish(tb, errors)


# scrubber

@cocotb.test()
async def test_scrub_repair(dut):
    """Single errors in every copy and both fields of both banks are found
    once and repaired within a pass, an uncorrectable word is counted once a
    pass, and lookups then find nothing."""
    tb, sb, rng = await setup(dut, seed=206)
    errors = []
    banks = Banks(tb)
    await clear_all(tb)
    interval = 8
    bad_route = 150
    planted = []
    for copy in routing_copies(tb.n):
        address = 60 + copy
        await tb.inject(inject_value(rng.randrange(code_width(routing_data_bits(tb.n))), copy=copy))
        await tb.set_route(address, [2])
        planted.append(address)
    await tb.inject(inject_value(1, 3, copy=0))
    await tb.set_route(bad_route, [2])
    for bank_round in range(2):
        for which, value in ((MASK, mask(1, 2)), (PROTOCOL, 0b100)):
            row = 30 + which
            width = code_width(mask_data_bits(tb.n) if which == MASK else 3)
            await banks.write(row, which, value, inject_value(rng.randrange(width), schedule=True))
        if bank_round == 0:
            await configure_slots(tb, DTS, 4)
            await tb.set_ctrl(master=True)
            if not await banks.swap():
                errors.append("SWAP_PENDING did not fall")
    await tb.set_ctrl(master=False)
    tb.log.info(f"planted {tb.protection.bad_words()}")

    # two passes: every word is read at least once after the plant
    await tb.write(REGS.SCRUB, interval)
    _, marks = await scrub_passes(tb, 2, interval)
    await tb.write(REGS.SCRUB, 0)
    steps = tb.protection.pass_steps
    if len(marks) < 2:
        errors.append(f"SCRUB_PASS advanced {len(marks)} times in the time of three passes")
    else:
        took = marks[-1] - marks[-2]
        tb.log.info(f"a pass took about {took} cycles, {steps} steps of {interval}")
        # SCRUB_PASS is polled every 64 cycles, so each end is seen up to
        # about 80 cycles late
        if abs(took - steps * interval) > 160:
            errors.append(f"a pass took about {took} cycles, expected {steps} steps of {interval} cycles")
    counters = await tb.global_counters()
    for copy in routing_copies(tb.n):
        name = f"ECC_ROUTE_CORRECTED_{copy}"
        if counters[name] != 1:
            errors.append(f"{name} {counters[name]} after two passes, one single error planted")
    for bank in (0, 1):
        name = f"ECC_SCHED_CORRECTED_{bank}"
        if counters[name] != 2:
            errors.append(f"{name} {counters[name]} after two passes, two single errors planted")
    # where the scrubber starts after reset is not stated, so the bad word is
    # read once or twice in two passes, and three times if a third began
    uncorrectable = counters["ECC_ROUTE_UNCORRECTABLE_0"]
    if not 1 <= uncorrectable <= 3:
        errors.append(f"ECC_ROUTE_UNCORRECTABLE_0 {uncorrectable} over two passes of one bad word")
    # whatever the start, the uncorrectable word replaces a logged single
    tb.protection.scrub_pass()
    errors += await log_irq_errors(tb, "two passes")

    # one exact pass: counters cleared just after a pass ends, scrubber
    # stopped just after the next, and no planted word near either end
    await tb.write(REGS.SCRUB, interval)
    await scrub_passes(tb, 1, interval)
    await clear_ecc(tb)
    await scrub_passes(tb, 1, interval)
    await tb.write(REGS.SCRUB, 0)
    tb.protection.scrub_pass()
    errors += await counter_errors(tb, "one pass after the repair")
    errors += await log_irq_errors(tb, "one pass after the repair")

    # lookups find the repaired words
    await clear_all(tb)
    for address in planted:
        sb.send_link(1, address, 10, rng)
        await send_local(tb, sb, address, 10, rng)
    await tb.idle(timeout=50000)
    for row, which in ((30, MASK), (31, PROTOCOL)):
        errors += await sched_read_errors(tb, banks, row, which, "after the scrub")
    errors += await counter_errors(tb, "lookups after the scrub")
    summary = sb.check()
    errors += sb.errors
    errors += await spill_checks(tb, summary)
    finish(tb, errors)


async def scrub_read_bounds(tb, started, interval, counter):
    """Poll global counter `counter` until the scrub read has counted the
    planted error. Returns the cycles from the SCRUB write to the reads
    before and after it, or None after two passes."""
    before = started
    for _ in range(2 * tb.protection.pass_steps * interval // 4):
        count, _, done = await apb_access(tb, REGS.GCNT(counter))
        if count:
            return before - started, done - started
        before = done
    return None


async def wait_to_write(tb, target):
    # the setup phase takes one cycle, a routing write waits one more
    while tb.cycle < target - 3:
        await RisingEdge(tb.dut.clk)
    await FallingEdge(tb.dut.clk)


async def window_write_race(tb, what, counter, interval, trial, observe, verdict, seen, read):
    """Window writes to `what` at every cycle offset around its scrub read.
    `trial(offset)` runs one trial from reset and returns the offset of the
    write, or with None the bounds of the read. After each trial `observe()`
    reads the word back, the `read`, and global counter `counter` must not
    change across it. `verdict(written, observed)` returns the value logged
    as `seen` and the errors of the trial."""
    errors = []
    bounds = await trial(None)
    if bounds is None:
        finish(tb, [f"no scrub read of {what} in two passes"])
        return
    low, high = bounds
    tb.log.info(f"scrub read of {what} between {low} and {high} cycles after the SCRUB write")
    results = []
    for offset in range(low - 6, high + 3 * interval):
        written = await trial(offset)
        await tb.clocks(4 * interval)
        await apb_access(tb, REGS.SCRUB, 0)
        corrected = await tb.read(REGS.GCNT(counter))
        observed = await observe()
        after = await tb.read(REGS.GCNT(counter))
        value, trial_errors = verdict(written, observed)
        results.append((written, corrected, value, after - corrected))
        errors += trial_errors
        if after != corrected:
            errors.append(f"write {written} cycles after the SCRUB write: the {read} found an error")
    tb.log.info(f"(write offset, corrected count, {seen}, {read} count) {results}")

    judge_race(tb, results, errors)
    finish(tb, errors)


async def race_trial(tb, address, interval, offset=None):
    """Reset, a single error planted in `address` of copy 0, the scrubber
    started. With `offset`, the window write of the entry is completed that
    many cycles after the SCRUB write. Without it, the corrected counter is
    polled until the scrub read has found the error, and the two reads
    around it bound the read cycle. Returns the cycles from the SCRUB write
    to the window write, or the bounds."""
    await tb.reset()
    await tb.flush_links()
    await tb.inject(inject_value(4, copy=0))
    await tb.set_route(address, [2])
    _, _, started = await apb_access(tb, REGS.SCRUB, interval)
    if offset is None:
        return await scrub_read_bounds(tb, started, interval, 37)
    await wait_to_write(tb, started + offset)
    _, _, written = await apb_access(tb, REGS.ROUTE(address), REGS.ROUTE_VALID | mask(3))
    tb.router.set_entry(address, mask(3))
    tb.protection.route_write(address)
    return written - started


@cocotb.test()
async def test_scrub_write_back_race(dut):
    """A window write to a word that holds a single error, at every cycle
    offset around the scrub step that reads it.

    The scrub read cycle is internal, and where the scrubber starts after a
    reset is not specified. Every trial repeats the same sequence from a
    reset (sweep, plant, SCRUB write), so the read falls the same number of
    cycles after the SCRUB write in each. A first trial bounds that number
    by polling the corrected counter. The later trials complete the window
    write one cycle further each, from several cycles before the lower bound
    to three scrub intervals past the upper one, well past any write-back.
    Writes before the read must leave nothing to count, writes after it must
    count one corrected error, and every trial must end with the window's
    word in copy 0, which a lookup from link 1 shows."""
    tb, sb, rng = await setup(dut, seed=207)
    interval = 8
    address = ROUTE_FIRST + 2

    async def lookup():
        board = type(sb)(tb)
        board.send_link(1, address, 10, rng)
        await tb.idle(timeout=20000)
        return board

    def verdict(written, board):
        board.check()
        delivered = [p for e in board.expected.values() for p in e.deliveries]
        if board.errors or delivered != [3]:
            return delivered, [f"write {written} cycles after the SCRUB write: packet left at {delivered},"
                               f" the window wrote port 3 ({board.errors[:1]})"]
        return delivered, []

    await window_write_race(tb, f"entry {address}", 37, interval,
                            lambda offset: race_trial(tb, address, interval, offset),
                            lookup, verdict, "outputs", "lookup")


# sweep and reset

@cocotb.test()
async def test_window_write_after_reset(dut):
    """Reset in mid-traffic. A routing window write starts in the first cycle
    after reset, waits for the sweep, and a lookup right behind it uses the
    written entry. A packet sent during the sweep is unmapped, and a scrub
    pass afterwards finds every word clean."""
    tb, sb, rng = await setup(dut, seed=208)
    errors = []
    address = 77
    await tb.set_route(address, [4])
    for link in range(1, tb.n + 1):
        sb.send_link(link, address if link != 4 else 2, 200, rng)
    await tb.clocks(600)

    dut.rst_n.value = 0
    await tb.clocks(6)
    for link in range(1, tb.n + 1):
        tb.links.sources[link - 1].queue.clear()
        tb.links.abandon(link)
    tb.protection.reset()
    tb.router = Router(tb.n, protection=tb.protection)
    tb.ctrl = 0
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    release = tb.cycle
    tb.resets += 1
    sweep = cocotb.start_soon(tb._sweep())
    writer = cocotb.start_soon(apb_access(tb, REGS.ROUTE(address), REGS.ROUTE_VALID | mask(3)))
    await tb.clocks(30)
    for link in range(1, tb.n + 1):
        tb.links.send(link, [EOP])
    await tb.clocks(40)
    sb.collect()
    sb = type(sb)(tb)
    for sink in tb.links.sinks:
        sink.packets.clear()
    early = sb.send_link(2, address, 8, rng)
    _, error, written = await writer
    await sweep
    tb.router.set_entry(address, mask(3))
    tb.protection.route_write(address)
    behind = sb.send_link(1, address, 8, rng)
    took = written - release
    tb.log.info(f"write issued in the first cycle after reset completed {took} cycles after the release")
    if error:
        errors.append("routing write after reset completed with pslverr")
    if took < SWEEP_CYCLES:
        errors.append(f"routing write completed {took} cycles after reset, before the sweep ends ({SWEEP_CYCLES})")
    if took > SWEEP_CYCLES + 16:
        errors.append(f"routing write completed {took} cycles after reset, long after the sweep ({SWEEP_CYCLES})")
    if early.link_packet.lead_cycle is None or early.link_packet.lead_cycle - release >= SWEEP_CYCLES:
        errors.append(f"the early packet's address was accepted at {early.link_packet.lead_cycle}, not during the sweep")
    status = await tb.read(REGS.STATUS)
    if not status & REGS.STATUS_TABLES_READY:
        errors.append(f"STATUS {status:#x}: TABLES_READY not set after the sweep")
    await tb.idle(timeout=50000)
    sb.check()
    errors += sb.errors
    if early.result.reason != "unmapped" or behind.result.ports != (3,):
        errors.append(f"model: early {early.result}, behind {behind.result}")
    if list(behind.deliveries) != [3]:
        errors.append(f"lookup right behind the write left at {list(behind.deliveries)}, expected port 3")
    counters = await tb.global_counters()
    if counters["SPILL_UNMAPPED"] != 1:
        errors.append(f"SPILL_UNMAPPED {counters['SPILL_UNMAPPED']}, expected the packet sent during the sweep")

    await tb.write(REGS.SCRUB, 4)
    await scrub_passes(tb, 2, 4)
    await tb.write(REGS.SCRUB, 0)
    tb.protection.scrub_pass()
    errors += await counter_errors(tb, "scrub after reset")
    errors += await log_irq_errors(tb, "scrub after reset")
    finish(tb, errors)


@cocotb.test()
async def test_tables_ready(dut):
    """TABLES_READY is clear in the sweep and set 224 cycles after reset,
    and a routing read started in the first cycle after reset waits for it."""
    tb, sb, rng = await setup(dut, seed=209)
    errors = []
    dut.rst_n.value = 0
    await tb.clocks(6)
    tb.protection.reset()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    release = tb.cycle
    data, error, done = await apb_access(tb, REGS.STATUS)
    if data & REGS.STATUS_TABLES_READY:
        errors.append(f"STATUS {data:#x} in the first access after reset: TABLES_READY set")
    if data & REGS.STATUS_ACTIVE_BANK:
        errors.append(f"STATUS {data:#x}: ACTIVE_BANK not 0 after reset")
    data, error, done = await apb_access(tb, REGS.ROUTE(40))
    tb.protection.sweep()
    if error or data != 0:
        errors.append(f"routing read after reset: {data:#x} pslverr {int(error)}, expected zero")
    if done - release < SWEEP_CYCLES:
        errors.append(f"routing read completed {done - release} cycles after reset, before the sweep ends")
    data, _, _ = await apb_access(tb, REGS.STATUS)
    if not data & REGS.STATUS_TABLES_READY:
        errors.append(f"STATUS {data:#x} after the sweep: TABLES_READY clear")
    finish(tb, errors)


# schedule rows in use

class RowUse:
    """Published slot starts of the slot engine instance. The model counts a
    row use once per slot start of that row."""

    def __init__(self, watch):
        self.watch = watch

    def slot_at(self, cycle):
        index = None
        for start, slot, _ in self.watch.slot_starts:
            if start > cycle:
                break
            index = slot
        return index

    def starts(self, slot, begin, end):
        return [c for c, k, _ in self.watch.slot_starts if k == slot and begin <= c < end]


async def mid_slot(tb, watch):
    """Waits for a slot start and then half a slot, so that counter reads and
    clears fall far from any row use."""
    count = len(watch.slot_starts)
    while len(watch.slot_starts) == count:
        await tb.clocks(16)
    await tb.clocks(DTS // 2)


async def clear_for_slots(tb, names):
    """Table error counters, log, interrupts and the named counters, in a
    few dozen cycles, so that the clear stays inside one slot."""
    await clear_ecc(tb)
    numbers = {name: number for number, name in counter_names().items()}
    for name in names:
        await tb.write(REGS.GCNT(numbers[name]), 0)


async def row_use_errors(tb, watch, bad_row, bank, begin, label):
    """Row uses of `bad_row` since `begin` into the model, then the table
    error counters, log and interrupts against it, read in the middle of a
    slot."""
    uses = len(RowUse(watch).starts(bad_row, begin, tb.cycle))
    for _ in range(uses):
        tb.protection.row_use(bad_row, bank)
    errors = await counter_errors(tb, "row uses")
    errors += await log_irq_errors(tb, "row uses")
    return uses, [f"{label}: {e}" for e in errors]


async def end_of_run(tb, sb, watch, bad_row, bank, begin, label):
    """Row uses and table error counters read in the middle of a slot, then
    the scoreboard once the links are idle. Returns the end cycle, the row
    uses, the scoreboard summary and the errors."""
    await mid_slot(tb, watch)
    end = tb.cycle
    uses, errors = await row_use_errors(tb, watch, bad_row, bank, begin, label)
    await tb.idle(timeout=50000)
    summary = sb.check()
    errors += [f"{label}: {e}" for e in sb.errors]
    return end, uses, summary, errors


async def guarded_run(tb, sb, rng, banks, watch, bad_row, plant, epochs, label):
    """Link 1 guarded, every row allowing it. `plant` is written into
    `bad_row` of the shadow bank before the swap that activates it. Returns
    the errors found."""
    errors = []
    cts = 4
    local = tb.local_port
    rows = [(mask(1, 2, 3, 4, local), 0b100)] * cts
    await tb.port_ctrl(1, guard=True)
    await tb.set_route(41, [2])
    await configure_slots(tb, DTS, cts)
    await tb.set_ctrl(master=True)
    await banks.write_all(rows)
    await banks.write(bad_row, MASK, rows[bad_row][0], plant)
    if not await banks.swap():
        return [f"{label}: SWAP_PENDING did not fall"]
    await tb.set_ctrl(sched=True)
    await mid_slot(tb, watch)
    begin = tb.cycle
    await clear_for_slots(tb, ["GUARD_SLOT", "SPILL_WINDOW"])
    bank = banks.active
    closed = not banks.effective(bank, bad_row) & 1
    until = begin + epochs * cts * DTS
    while tb.cycle < until:
        entry = sb.send_link(1, 41, rng.randint(3, 24), rng)
        for _ in range(2000):
            if entry.link_packet.lead_cycle is not None:
                break
            await tb.clocks(4)
        await tb.clocks(rng.choice([1, 20, 90, 300]))
    end, uses, _, run_errors = await end_of_run(tb, sb, watch, bad_row, bank, begin, label)
    errors += run_errors
    use = RowUse(watch)
    refused = 0
    window = 0
    for entry in sb.expected.values():
        lead = entry.link_packet.lead_cycle
        if lead is None or lead < begin:
            continue
        slot = use.slot_at(lead)
        delivered = bool(entry.deliveries)
        if slot == bad_row and closed:
            refused += 1
            if delivered:
                errors.append(f"{label}: packet {entry.key} accepted in {lead}, slot {slot} closed, left")
        elif not delivered:
            near = any(0 < c - lead <= WINDOW_REACH for c in use.starts(bad_row, begin, end + DTS))
            if closed and near:
                window += 1
            else:
                errors.append(f"{label}: packet {entry.key} accepted in {lead} in slot {slot}, never left")
    counters = await tb.global_counters()
    tb.log.info(f"{label}: {refused} refused, {window} missed the window, {uses} uses of row {bad_row},"
                f" GUARD_SLOT {counters['GUARD_SLOT']} SPILL_WINDOW {counters['SPILL_WINDOW']}")
    if counters["GUARD_SLOT"] != refused:
        errors.append(f"{label}: GUARD_SLOT {counters['GUARD_SLOT']}, model {refused}")
    if counters["SPILL_WINDOW"] != window:
        errors.append(f"{label}: SPILL_WINDOW {counters['SPILL_WINDOW']}, model {window}")
    if closed and not refused:
        errors.append(f"{label}: no leading character fell into the closed slot")
    await tb.set_ctrl(sched=False, master=False)
    return errors


@cocotb.test()
async def test_row0_active_bank(dut):
    """Row 0 of the active bank with a single error (corrected at every use)
    and a double error (slot 0 closed to the guard), once in each bank."""
    tb, sb, rng = await setup(dut, seed=210)
    watch = SlotWatch(dut)
    banks = Banks(tb)
    errors = []
    width = code_width(mask_data_bits(tb.n))
    errors += await guarded_run(tb, sb, rng, banks, watch, 0, inject_value(rng.randrange(width), schedule=True),
                                3, "row 0 single")
    sb = type(sb)(tb)
    errors += await guarded_run(tb, sb, rng, banks, watch, 0, inject_value(0, width - 1, schedule=True),
                                3, "row 0 double")
    finish(tb, errors)


@cocotb.test()
async def test_closed_slot_guard(dut):
    """A double error in row 2 of the active bank closes slot 2 to a guarded
    link, in both banks."""
    tb, sb, rng = await setup(dut, seed=211)
    watch = SlotWatch(dut)
    banks = Banks(tb)
    errors = []
    for round_ in range(2):
        errors += await guarded_run(tb, sb, rng, banks, watch, 2, inject_value(3, 7, schedule=True),
                                    3, f"row 2 double, round {round_}")
        sb = type(sb)(tb)
    finish(tb, errors)


async def local_run(tb, sb, rng, banks, watch, share_prio, bad_field, label):
    """Local stream 0 saturated towards link 2, every row allowing the local
    node and naming stream 0. Row 1 carries a double error in `bad_field`."""
    errors = []
    cts = 4
    bad_row = 1
    local = tb.local_port
    rows = [(mask(1, 2, local), 0b100)] * cts
    await tb.set_route(43, [2])
    await configure_slots(tb, DTS, cts)
    await tb.set_ctrl(master=True, share_prio=share_prio)
    await banks.write_all(rows)
    await banks.write(bad_row, bad_field, rows[bad_row][bad_field], inject_value(1, 2, schedule=True))
    if not await banks.swap():
        return [f"{label}: SWAP_PENDING did not fall"]
    log = watch_outputs(tb)
    await tb.set_ctrl(sched=True)
    await mid_slot(tb, watch)
    begin = tb.cycle
    await clear_for_slots(tb, [])
    bank = banks.active
    running = [True]

    async def feed():
        source = tb.ln_tx[0]
        while running[0]:
            while source.queue_occupancy_frames < 3:
                await send_local(tb, sb, 43, rng.randint(4, 12), rng)
            await tb.clocks(8)

    feeder = cocotb.start_soon(feed())
    await tb.clocks(3 * cts * DTS)
    await mid_slot(tb, watch)
    end = tb.cycle
    uses, use_errors = await row_use_errors(tb, watch, bad_row, bank, begin, label)
    errors += use_errors
    running[0] = False
    await feeder
    await tb.idle(timeout=50000)
    use = RowUse(watch)

    leads = []
    in_packet = False
    for cycle, char in log[2]:
        if not in_packet and char < 0x100 and cycle >= begin:
            leads.append(cycle)
        in_packet = char < 0x100
    closed_starts = use.starts(bad_row, begin, end)
    for start in closed_starts:
        following = [c for c, _, _ in watch.slot_starts if c > start]
        stop = following[0] if following else start + DTS
        inside = [c for c in leads if start + LEAVE_SLACK <= c < stop]
        if inside:
            errors.append(f"{label}: local packets started in closed slot {bad_row} from {start}: first at {inside[0]}")
    if len(leads) < 20:
        errors.append(f"{label}: only {len(leads)} local packets left link 2")
    sb.check()
    errors += [f"{label}: {e}" for e in sb.errors]
    tb.log.info(f"{label}: {len(leads)} local packets, {uses} uses of row {bad_row}, closed starts {closed_starts}")
    await tb.set_ctrl(sched=False, master=False)
    await tb.idle(timeout=50000)
    return errors


@cocotb.test()
async def test_closed_slot_local_node(dut):
    """A closed slot at the local node, whole-slot sharing with a bad mask
    field and priority sharing with a bad protocol field."""
    tb, sb, rng = await setup(dut, seed=212)
    watch = SlotWatch(dut)
    banks = Banks(tb)
    errors = []
    errors += await local_run(tb, sb, rng, banks, watch, False, MASK, "whole-slot, mask field bad")
    sb = type(sb)(tb)
    errors += await local_run(tb, sb, rng, banks, watch, True, PROTOCOL, "priority, protocol field bad")
    finish(tb, errors)


@cocotb.test()
async def test_active_row_repair(dut):
    """A bad row of the active bank repaired by the sequence of the manual:
    whole schedule into the shadow bank, swap, wait for SWAP_PENDING to fall,
    the bad row written again in the new shadow bank. A full scrub pass then
    finds no error."""
    tb, sb, rng = await setup(dut, seed=213)
    banks = Banks(tb)
    errors = []
    cts = 4
    rows = [(mask(1, 2, tb.local_port), 0b100 | r % 4) for r in range(cts)]
    await configure_slots(tb, DTS, cts)
    await tb.set_ctrl(master=True)
    await banks.write_all(rows)
    await banks.write(3, MASK, rows[3][0], inject_value(2, 5, schedule=True))
    await banks.write(3, PROTOCOL, rows[3][1], inject_value(0, schedule=True))
    if not await banks.swap():
        errors.append("first swap: SWAP_PENDING did not fall")
    bad_bank = banks.active
    if tb.protection.row_status(bad_bank, 3) != "uncorrectable":
        errors.append("model: row 3 of the active bank is not bad")

    # repair
    await banks.write_all(rows)
    if not await banks.swap():
        errors.append("repair swap: SWAP_PENDING did not fall")
    if banks.shadow != bad_bank:
        errors.append("the bad bank is not the shadow bank after the swap")
    await banks.write(3, MASK, rows[3][0])
    await banks.write(3, PROTOCOL, rows[3][1])
    errors += await status_bank_errors(tb, "after the repair")

    await tb.set_ctrl(master=False)
    await clear_all(tb)
    await tb.write(REGS.SCRUB, 4)
    _, marks = await scrub_passes(tb, 2, 4)
    await tb.write(REGS.SCRUB, 0)
    if len(marks) < 2:
        errors.append(f"SCRUB_PASS advanced {len(marks)} times")
    if tb.protection.bad_words():
        errors.append(f"model: words still bad after the repair {tb.protection.bad_words()}")
    tb.protection.scrub_pass()
    errors += await counter_errors(tb, "scrub after the repair")
    errors += await log_irq_errors(tb, "scrub after the repair")
    for row in range(cts):
        for which in (MASK, PROTOCOL):
            errors += await sched_read_errors(tb, banks, row, which, "after the repair")
    finish(tb, errors)


@cocotb.test()
async def test_window_read_errors(dut):
    """Routing reads come from copy 3: a double error there completes with
    pslverr and reads zero, one in copy 0 does not show. Schedule reads come
    from the shadow bank."""
    tb, sb, rng = await setup(dut, seed=214)
    banks = Banks(tb)
    errors = []
    await clear_all(tb)
    await tb.inject(inject_value(3, 8, copy=3))
    await tb.set_route(90, [1, 2])
    await tb.inject(inject_value(3, 8, copy=0))
    await tb.set_route(91, [1, 2])
    await banks.write(12, MASK, mask(2), inject_value(0, 1, schedule=True))
    for _ in range(2):
        errors += await route_read_errors(tb, 90, "copy 3 double")
        errors += await route_read_errors(tb, 91, "copy 0 double")
        errors += await sched_read_errors(tb, banks, 12, MASK, "shadow double")
    data, error, _ = await apb_access(tb, REGS.SCHED_MASK(13))
    if error or data:
        errors.append(f"clean row 13: {data:#x} pslverr {int(error)}")
    errors += await counter_errors(tb, "window reads")
    errors += await log_irq_errors(tb, "window reads")
    finish(tb, errors)


# class mask words

def class_plant_width(tb):
    """Bits planted at random in a class mask word. At four links they stay
    below 22, the width the word would have if only the class bits of
    existing links were coded, so that only test_class_word_window depends
    on the 30-bit width of the specification."""
    return code_width(min(CLASS_WORD_BITS, 4 * tb.n))


def plant(rng, width, double):
    bit_a = rng.randrange(width)
    bit_b = (bit_a + rng.randrange(1, width)) % width if double else None
    return inject_value(bit_a, bit_b, schedule=True)


def word_name(which):
    return {MASK: "mask", PROTOCOL: "protocol field"}.get(which, f"class word {which - CLASS}")


async def class_word_round(tb, banks, watch, rng, cases, label):
    """Four rows written into the shadow bank with the errors of `cases`
    ({row: {word: double}}) planted, every planted word read through the
    window, then the bank swapped in and every row use over two epochs
    checked against the model in the middle of the slot after it."""
    errors = []
    cts = 4
    widths = {MASK: code_width(mask_data_bits(tb.n)), PROTOCOL: code_width(3)}
    bank = banks.shadow
    for row in range(cts):
        await banks.write(row, MASK, mask(1, 2, tb.local_port))
        await banks.write(row, PROTOCOL, 0b100 | row)
        await banks.write_classes(row, rng.getrandbits(4 * tb.n))
    for row, planted in cases.items():
        for which, double in planted.items():
            width = widths.get(which, class_plant_width(tb))
            await banks.write(row, which, banks.field(bank, row, which), plant(rng, width, double))

    # window reads, each logged on its own
    for row, planted in cases.items():
        for which in planted:
            name = f"{label}: window read of row {row} {word_name(which)}"
            await clear_log_irq(tb)
            errors += await sched_read_errors(tb, banks, row, which, name)
            errors += await log_irq_errors(tb, name)
    errors += await counter_errors(tb, f"{label}: window reads")

    # row uses
    if not await banks.swap():
        return errors + [f"{label}: SWAP_PENDING did not fall"]
    if banks.active != bank:
        errors.append(f"{label}: model bank {banks.active} active, planted in {bank}")
    await mid_slot(tb, watch)
    await clear_ecc(tb)
    begin = tb.cycle
    used = {}
    for _ in range(2 * cts + 1):
        await mid_slot(tb, watch)
        end = tb.cycle
        for cycle, slot, _ in watch.slot_starts:
            if begin <= cycle < end:
                status = tb.protection.row_use(slot, bank)
                used[(slot, status)] = used.get((slot, status), 0) + 1
        errors += await counter_errors(tb, f"{label}: row uses to {end}")
        errors += await log_irq_errors(tb, f"{label}: row uses to {end}")
        await clear_log_irq(tb)
        begin = end
    tb.log.info(f"{label}: row uses {used}, counters {tb.protection.counter_values()}")
    for row, planted in cases.items():
        if not any(r == row and status != "ok" for r, status in used):
            errors.append(f"{label}: row {row} with {planted} never taken into use")
    return errors


@cocotb.test()
async def test_class_word_errors(dut):
    """Single and double errors planted in class mask words of the shadow
    bank, alone and beside errors in the allowed mask or the protocol field,
    read through the window and then swapped in: each row use counts one
    event on its bank and logs the first word of the reported kind, once in
    each bank."""
    tb, sb, rng = await setup(dut, seed=215)
    watch = SlotWatch(dut)
    banks = Banks(tb)
    errors = []
    await clear_all(tb)
    await configure_slots(tb, DTS, 4)
    await tb.set_ctrl(master=True)
    last = CLASS + class_groups(tb.n) - 1
    rounds = [
        {1: {CLASS: False}, 2: {last: True}, 3: {MASK: False, last: True}},
        {0: {last: False}, 1: {PROTOCOL: False, CLASS: False}, 2: {last: True, PROTOCOL: True},
         3: {CLASS: False, MASK: True}},
    ]
    if class_groups(tb.n) > 2:
        rounds.append({0: {CLASS + 1: False, CLASS + 3: True}, 1: {CLASS + 2: False},
                       2: {CLASS + 2: True, CLASS + 1: True}, 3: {CLASS + 3: False, PROTOCOL: False}})
    for index, cases in enumerate(rounds):
        errors += await class_word_round(tb, banks, watch, rng, cases, f"round {index}, bank {banks.shadow}")
    errors += await status_bank_errors(tb, "end")
    finish(tb, errors)


@cocotb.test()
async def test_class_word_window(dut):
    """Class mask word window: links above N_LINKS read zero, an injected
    error in the top bit of the 30-bit word, an uncorrectable word read with
    pslverr and zero, and the words of groups that do not exist unmapped,
    taking no injection and writing nothing."""
    tb, sb, rng = await setup(dut, seed=216)
    banks = Banks(tb)
    errors = []
    await clear_all(tb)
    groups = class_groups(tb.n)
    width = code_width(CLASS_WORD_BITS)
    row = 17

    # every bit written, only the links that exist stored
    await banks.write(row, MASK, mask(*range(1, tb.local_port + 1)))
    await banks.write(row, PROTOCOL, 0b111)
    for group in range(groups):
        await banks.write(row, CLASS + group, 0xFFFFFF)
        errors += await sched_read_errors(tb, banks, row, CLASS + group, f"word {group} all ones")
    for which in (MASK, PROTOCOL):
        errors += await sched_read_errors(tb, banks, row, which, f"{word_name(which)} beside the class words")

    # top bit of the code word, then one past it
    for bit, label in ((width - 1, "parity bit of the class word"), (width, "bit past the class word")):
        await clear_log_irq(tb)
        value = rng.getrandbits(4 * min(tb.n, LINKS_PER_GROUP))
        await banks.write(row, CLASS, value, inject_value(bit, schedule=True))
        errors += await inject_errors(tb, label)
        errors += await sched_read_errors(tb, banks, row, CLASS, label)
        errors += await counter_errors(tb, label)
        errors += await log_irq_errors(tb, label)

    # uncorrectable: pslverr and zero at every read, repaired by a write
    await clear_log_irq(tb)
    await banks.write(row, CLASS, 0x5A5A & (1 << 4 * min(tb.n, 6)) - 1, plant(rng, class_plant_width(tb), True))
    for _ in range(2):
        errors += await sched_read_errors(tb, banks, row, CLASS, "uncorrectable class word")
    errors += await sched_read_errors(tb, banks, row, MASK, "mask beside an uncorrectable class word")
    errors += await counter_errors(tb, "uncorrectable class word")
    errors += await log_irq_errors(tb, "uncorrectable class word")
    await banks.write(row, CLASS, 0x1234 & (1 << 4 * min(tb.n, 6)) - 1)
    errors += await sched_read_errors(tb, banks, row, CLASS, "class word written again")
    errors += await counter_errors(tb, "class word written again")

    # groups that do not exist, with a schedule error armed
    arm = inject_value(1, 2, schedule=True)
    await tb.inject(arm)
    for group in range(groups, 4):
        for target in (0, row, 63):
            data, error, _ = await apb_access(tb, REGS.SCHED_CLASS(target, group))
            if not error or data:
                errors.append(f"read of class word {group} of row {target}: {data:#x} pslverr {int(error)},"
                              " expected pslverr and zero")
            _, error, _ = await apb_access(tb, REGS.SCHED_CLASS(target, group), 0xFFFFFF)
            if not error:
                errors.append(f"write of class word {group} of row {target} completed without pslverr")
    errors += await inject_errors(tb, "after writes to unmapped class words")
    errors += await sched_read_errors(tb, banks, row, CLASS, "class word 0 after writes to unmapped words")
    for target in (0, 63):
        for which in (MASK, PROTOCOL, CLASS):
            errors += await sched_read_errors(tb, banks, target, which, f"row {target} after unmapped writes")
    errors += await counter_errors(tb, "unmapped class words")
    await banks.write(5, CLASS, 0)
    errors += await inject_errors(tb, "arm taken by the next class word write")
    errors += await sched_read_errors(tb, banks, 5, CLASS, "class word written with the arm")
    errors += await counter_errors(tb, "end")
    errors += await log_irq_errors(tb, "end")
    finish(tb, errors)


# class mask words at a row use, per-protocol traffic

async def link_sender(tb, sb, rng, link, address, until, sent):
    while tb.cycle < until:
        entry = sb.send_link(link, address, rng.randint(3, 24), rng)
        sent.append(entry)
        for _ in range(2000):
            if entry.link_packet.lead_cycle is not None or entry.link_packet.cut is not None:
                break
            await tb.clocks(4)
        await tb.clocks(rng.choice([1, 20, 90, 300]))


async def class_word_guard_run(tb, sb, rng, banks, watch, layout, bad_row, label):
    """Per-protocol links, a guarded and a free link in the released mode
    and the local node send in every slot of an epoch of four. Row 3 lacks
    the class of one per-protocol link, and `bad_row` of the active bank
    holds a double error in the class mask word of `layout['bad_group']`.
    In a use of that row the per-protocol packets of that word's links are
    discarded for their class, and nothing else changes."""
    errors = []
    cts = 4
    local = tb.local_port
    per_protocol = layout["per_protocol"]
    guarded = layout["guarded"]
    free = layout["free"]
    routes = layout["routes"]
    links = sorted(routes)
    bad_group = layout["bad_group"]
    lacking = layout["lacking"]

    for link in links:
        await port_mode(tb, link, guard=link in per_protocol or link in guarded,
                        per_protocol=link in per_protocol)
        await tb.set_route(40 + link, [routes[link]])
    await tb.set_route(40 + local, [layout["local_dest"]])
    # the identifier of a packet with one logical address is its source byte
    for link, klass in per_protocol.items():
        await set_guard_class(tb, link, klass)

    rows = [(mask(*links, local), 0b100)] * cts
    classes = []
    for row in range(cts):
        value = 0
        for link, klass in per_protocol.items():
            bits = rng.getrandbits(4) | 1 << klass
            if row == 3 and link == lacking:
                bits &= ~(1 << klass)
            value |= bits << 4 * (link - 1)
        classes.append(value)
    await configure_slots(tb, DTS, cts)
    await tb.set_ctrl(master=True)
    await banks.write_all(rows)
    for row in range(cts):
        await banks.write_classes(row, classes[row])
    word = CLASS + bad_group
    await banks.write(bad_row, word, banks.field(banks.shadow, bad_row, word),
                      plant(rng, class_plant_width(tb), True))
    if not await banks.swap():
        return [f"{label}: SWAP_PENDING did not fall"]
    bank = banks.active
    await tb.set_ctrl(sched=True)

    def opens(link, slot):
        bits = link_classes(banks.effective_classes(bank, slot), link)
        return bool(banks.effective(bank, slot) >> (link - 1) & 1 and bits >> per_protocol[link] & 1)

    affected = [link for link in per_protocol if not opens(link, bad_row)]
    expected_affected = [link for link in per_protocol if (link - 1) // LINKS_PER_GROUP == bad_group]
    if sorted(affected) != sorted(expected_affected):
        errors.append(f"{label}: model closes slot {bad_row} to {affected}, expected {expected_affected}")

    await mid_slot(tb, watch)
    begin = tb.cycle
    await clear_for_slots(tb, ["GUARD_SLOT", "SPILL_WINDOW"])
    await clear_class_counters(tb, per_protocol)
    for link in links:
        await tb.write(REGS.PCNT_GUARD(link), 0)
    await tb.write(REGS.IRQ_STATUS, REGS.IRQ_GUARD_DROP)
    until = begin + 3 * cts * DTS
    sent = []
    tasks = [cocotb.start_soon(link_sender(tb, sb, rng, link, 40 + link, until, sent)) for link in links]
    running = [True]

    async def feed():
        source = tb.ln_tx[0]
        while running[0]:
            while source.queue_occupancy_frames < 2:
                await send_local(tb, sb, 40 + local, rng.randint(4, 12), rng)
            await tb.clocks(8)

    feeder = cocotb.start_soon(feed())
    for task in tasks:
        await task
    running[0] = False
    await feeder
    end, uses, summary, run_errors = await end_of_run(tb, sb, watch, bad_row, bank, begin, label)
    errors += run_errors
    use = RowUse(watch)

    discards = {}
    window = 0
    released_in_bad = 0
    pp_in_bad = {}
    for entry in sb.expected.values():
        packet = entry.link_packet
        if packet is None or packet.lead_cycle is None or packet.lead_cycle < begin:
            continue
        lead = packet.lead_cycle
        slot = use.slot_at(lead)
        link = entry.source
        delivered = bool(entry.deliveries)
        if link not in per_protocol:
            released_in_bad += slot == bad_row
            if not delivered:
                errors.append(f"{label}: released-mode packet {entry.key} accepted in {lead}, slot {slot},"
                              " never left")
            continue
        if slot == bad_row:
            pp_in_bad[link] = pp_in_bad.get(link, 0) + 1
        if not opens(link, slot):
            discards[link] = discards.get(link, 0) + 1
            if delivered:
                errors.append(f"{label}: packet {entry.key} of class {per_protocol[link]} accepted in {lead},"
                              f" slot {slot} without its class, left at {list(entry.deliveries)}")
        elif not delivered:
            closing = [c for c, k, _ in watch.slot_starts if not opens(link, k) and 0 < c - lead <= WINDOW_REACH]
            if closing:
                window += 1
            else:
                errors.append(f"{label}: packet {entry.key} accepted in {lead} in slot {slot}, never left")
    for link in expected_affected:
        if not pp_in_bad.get(link):
            errors.append(f"{label}: no leading character of link {link} fell into slot {bad_row}")
    if not released_in_bad:
        errors.append(f"{label}: no released-mode leading character fell into slot {bad_row}")

    # the local node keeps sending in the slot
    local_firsts = sorted(seen.cycle for e in sb.expected.values() if e.source == local
                          for seen in e.deliveries.values() if seen.cycle is not None)
    for start in use.starts(bad_row, begin, end):
        following = [c for c, _, _ in watch.slot_starts if c > start]
        stop = following[0] if following else start + DTS
        if not any(start + LEAVE_SLACK <= c < stop for c in local_firsts):
            errors.append(f"{label}: no local packet left in slot {bad_row} from {start}")
    if summary["whole_missing"].get(local):
        errors.append(f"{label}: {summary['whole_missing'][local]} local packets never left")

    counters = await tb.global_counters()
    found = await class_counters(tb, per_protocol)
    total = sum(discards.values())
    tb.log.info(f"{label}: {len(sent)} link packets, class discards {discards}, {window} missed the window,"
                f" {uses} uses of row {bad_row}, counters {found}")
    if counters["GUARD_SLOT"]:
        errors.append(f"{label}: GUARD_SLOT {counters['GUARD_SLOT']}, no allowed bit is clear")
    if counters["SPILL_WINDOW"] != window:
        errors.append(f"{label}: SPILL_WINDOW {counters['SPILL_WINDOW']}, model {window}")
    if found["GUARD_CLASS"] != total or found["GUARD_UNCLASSIFIED"]:
        errors.append(f"{label}: GUARD_CLASS and GUARD_UNCLASSIFIED read"
                      f" {found['GUARD_CLASS']} and {found['GUARD_UNCLASSIFIED']}, model {total} and 0")
    for link in links:
        want = discards.get(link, 0)
        guard = await tb.read(REGS.PCNT_GUARD(link))
        if guard != want:
            errors.append(f"{label}: port {link} GUARD {guard}, model {want}")
        if link in per_protocol and (found[("CLASS", link)] != want or found[("UNCLASSIFIED", link)]):
            errors.append(f"{label}: link {link} CLASS {found[('CLASS', link)]} UNCLASSIFIED"
                          f" {found[('UNCLASSIFIED', link)]}, model {want} and 0")
    if total and not await tb.read(REGS.IRQ_STATUS) & REGS.IRQ_GUARD_DROP:
        errors.append(f"{label}: guard discard interrupt not set")
    if not discards.get(lacking):
        errors.append(f"{label}: link {lacking} had no packet in row 3, which lacks its class")
    await tb.set_ctrl(sched=False, master=False)
    await tb.idle(timeout=50000)
    return errors


def class_word_layout(tb):
    if tb.n < 2 * LINKS_PER_GROUP:
        return {"per_protocol": {1: 0, 2: 2}, "guarded": [3], "free": [4],
                "routes": {1: 2, 2: 1, 3: 4, 4: 3}, "local_dest": 3, "bad_group": 0, "lacking": 2}
    return {"per_protocol": {1: 0, 2: 2, 7: 1, 8: 3}, "guarded": [3], "free": [4],
            "routes": {1: 2, 2: 1, 3: 4, 4: 3, 7: 8, 8: 7}, "local_dest": 3, "bad_group": 0, "lacking": 8}


@cocotb.test()
async def test_class_word_in_use(dut):
    """A double error in a class mask word of the active bank while
    per-protocol links, released-mode links and the local node send: row 2
    of one bank, then row 0 of the other."""
    tb, sb, rng = await setup(dut, seed=217)
    watch = SlotWatch(dut)
    banks = Banks(tb)
    errors = []
    layout = class_word_layout(tb)
    for bad_row in (2, 0):
        errors += await class_word_guard_run(tb, sb, rng, banks, watch, layout, bad_row,
                                             f"row {bad_row} of bank {banks.shadow}")
        sb = type(sb)(tb)
    finish(tb, errors)


# class mask words under the scrubber

async def pass_marks(tb, count, interval, poll_from=64):
    """Cycles at which SCRUB_PASS was seen to advance, `count` times. Each
    pass is awaited mostly asleep, and polled back to back from `poll_from`
    cycles before its expected end, so each mark is late by at most one
    register read."""
    steps = tb.protection.pass_steps
    last, _, _ = await apb_access(tb, REGS.SCRUB_PASS)
    marks = []
    expected = None
    limit = tb.cycle + (count + 2) * steps * interval * 2
    while len(marks) < count and tb.cycle < limit:
        if expected is not None and expected - poll_from > tb.cycle:
            await tb.clocks(expected - poll_from - tb.cycle)
        value, _, done = await apb_access(tb, REGS.SCRUB_PASS)
        if value != last:
            marks += [done] * ((value - last) & 0xFFFFFFFF)
            last = value
            expected = done + steps * interval
    return marks


def pass_length_errors(tb, marks, interval, label):
    """Every whole pass against the model's steps at a step every INTERVAL
    cycles. A step that is not held up starts exactly INTERVAL cycles after
    the previous one, so the slack covers the read that saw each end and a
    cycle or two at each change of unit."""
    steps = tb.protection.pass_steps
    lengths = [b - a for a, b in zip(marks, marks[1:])]
    tb.log.info(f"{label}: passes of {lengths} cycles, model {steps} steps of {interval}")
    if not lengths:
        return [f"{label}: SCRUB_PASS advanced {len(marks)} times"]
    return [f"{label}: a pass took {length} cycles, model {steps} steps of {interval} cycles"
            for length in lengths if abs(length - steps * interval) > 12]


@cocotb.test()
async def test_scrub_class_words(dut):
    """Single errors in class mask words of both banks are found once and
    repaired within a pass, a double error is counted once a pass and left,
    and a pass takes 128 (2 + G) schedule steps beside the routing steps."""
    tb, sb, rng = await setup(dut, seed=218)
    banks = Banks(tb)
    errors = []
    await clear_all(tb)
    interval = 8
    width = class_plant_width(tb)
    last = CLASS + class_groups(tb.n) - 1
    await banks.write(5, CLASS, 0x321, plant(rng, width, False))
    await banks.write(40, last, 0x7, plant(rng, width, False))
    await banks.write(41, CLASS, 0xC, plant(rng, width, True))
    await configure_slots(tb, DTS, 4)
    await tb.set_ctrl(master=True)
    if not await banks.swap():
        errors.append("SWAP_PENDING did not fall")
    await tb.set_ctrl(master=False)
    await banks.write(63, last, 0x9, plant(rng, width, False))
    tb.log.info(f"planted {tb.protection.bad_words()}")

    # the scrubber has not run since reset, so it starts at the first word
    await clear_all(tb)
    await tb.write(REGS.SCRUB, interval)
    marks = await pass_marks(tb, 2, interval)
    await tb.write(REGS.SCRUB, 0)
    for _ in marks:
        tb.protection.scrub_pass()
    errors += pass_length_errors(tb, marks, interval, "two passes")
    errors += await counter_errors(tb, "two passes")
    errors += await log_irq_errors(tb, "two passes")

    # the rest of the third pass, then one exact pass
    await tb.write(REGS.SCRUB, interval)
    await pass_marks(tb, 1, interval)
    await clear_ecc(tb)
    await pass_marks(tb, 1, interval)
    await tb.write(REGS.SCRUB, 0)
    tb.protection.scrub_pass()
    errors += await counter_errors(tb, "one pass after the repair")
    errors += await log_irq_errors(tb, "one pass after the repair")
    errors += await sched_read_errors(tb, banks, 63, last, "repaired word of the shadow bank")
    errors += await counter_errors(tb, "end")
    finish(tb, errors)


@cocotb.test()
async def test_scrub_pass_length(dut):
    """Pass length with the scrubber alone: 224 steps per routing copy and
    128 (2 + G) for the schedule, at a step every INTERVAL cycles."""
    tb, sb, rng = await setup(dut, seed=219)
    interval = 8
    await tb.write(REGS.SCRUB, interval)
    marks = await pass_marks(tb, 3, interval)
    await tb.write(REGS.SCRUB, 0)
    errors = pass_length_errors(tb, marks, interval, f"{tb.n} links")
    finish(tb, errors)


async def class_race_trial(tb, row, interval, value, offset=None):
    """Reset, a single error planted in class mask word 0 of `row` of the
    shadow bank (bank 1), the scrubber started. With `offset`, the window
    writes `value` into the word that many cycles after the SCRUB write
    completed. Without it, the bank's corrected counter is polled until the
    scrub read has found the error. Returns the offset of the write, or the
    bounds of the read."""
    await tb.reset()
    await tb.flush_links()
    banks = Banks(tb)
    await banks.write(row, CLASS, 0x5, inject_value(4, schedule=True))
    _, _, started = await apb_access(tb, REGS.SCRUB, interval)
    if offset is None:
        return await scrub_read_bounds(tb, started, interval, 46)
    await wait_to_write(tb, started + offset)
    _, _, written = await apb_access(tb, REGS.SCHED_CLASS(row, 0), value)
    banks.classes[banks.shadow][row] = value
    tb.protection.sched_write(row, CLASS)
    return written - started


@cocotb.test()
async def test_scrub_class_word_race(dut):
    """A window write to a class mask word that holds a single error, at
    every cycle offset around the scrub step that reads it, as in
    test_scrub_write_back_race. Writes before the read leave nothing to
    count, writes after it count one corrected error, and the word always
    ends as the window wrote it, which a window read shows without an
    error."""
    tb, sb, rng = await setup(dut, seed=220)
    interval = 8
    row = 0
    value = 0xA6 & (1 << 4 * min(tb.n, 6)) - 1

    async def window_read():
        data, error, _ = await apb_access(tb, REGS.SCHED_CLASS(row, 0))
        return data, error

    def verdict(written, read):
        data, error = read
        if error or data != value:
            return data, [f"write {written} cycles after the SCRUB write: the word reads {data:#x}"
                          f" pslverr {int(error)}, the window wrote {value:#x}"]
        return data, []

    await window_write_race(tb, f"row {row} class word 0", 46, interval,
                            lambda offset: class_race_trial(tb, row, interval, value, offset),
                            window_read, verdict, "word", "window read")


@cocotb.test()
async def test_scrub_held_class_words(dut):
    """Single errors in class mask words of rows 0 and 1 of the active bank,
    which the slot engine holds for the epoch start and the next slot. Row
    uses count them until the scrubber repairs them, and the held copies are
    reloaded with the repaired words, so later uses find nothing."""
    tb, sb, rng = await setup(dut, seed=221)
    watch = SlotWatch(dut)
    banks = Banks(tb)
    errors = []
    cts = 4
    await clear_all(tb)
    await configure_slots(tb, DTS, cts)
    await tb.set_ctrl(master=True)
    last = CLASS + class_groups(tb.n) - 1
    for row in range(cts):
        await banks.write(row, MASK, mask(1, tb.local_port))
        await banks.write(row, PROTOCOL, 0b100)
        await banks.write_classes(row, rng.getrandbits(4 * tb.n))
    width = class_plant_width(tb)
    await banks.write(0, last, banks.field(banks.shadow, 0, last), plant(rng, width, False))
    await banks.write(1, CLASS, banks.field(banks.shadow, 1, CLASS), plant(rng, width, False))
    if not await banks.swap():
        finish(tb, ["SWAP_PENDING did not fall"])
        return
    bank = banks.active

    async def uses(label, epochs):
        await mid_slot(tb, watch)
        await clear_ecc(tb)
        begin = tb.cycle
        await tb.clocks(epochs * cts * DTS)
        await mid_slot(tb, watch)
        end = tb.cycle
        count = 0
        for cycle, slot, _ in watch.slot_starts:
            if begin <= cycle < end:
                count += tb.protection.row_use(slot, bank) != "ok"
        found = await counter_errors(tb, label)
        found += await log_irq_errors(tb, label)
        return count, found

    count, found = await uses("before the scrub", 1)
    errors += found
    if count < 2:
        errors.append(f"before the scrub: {count} row uses with an error, expected rows 0 and 1 each epoch")

    await tb.write(REGS.SCRUB, 8)
    _, marks = await scrub_passes(tb, 2, 8)
    await tb.write(REGS.SCRUB, 0)
    if len(marks) < 2:
        errors.append(f"SCRUB_PASS advanced {len(marks)} times")
    tb.protection.scrub_pass()
    count, found = await uses("after the scrub", 2)
    errors += found
    if count:
        errors.append(f"after the scrub: {count} row uses found an error in the model")
    finish(tb, errors)
