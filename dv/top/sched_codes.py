import cocotb
from cocotb.triggers import RisingEdge

from sched_common import (
    CODE_TO_ENGINE,
    CODE_TO_PUBLISHED,
    SLOT_LEAD,
    WRITE_TO_EFFECT,
    ApbWatch,
    SlotEngine,
    SlotWatch,
    configure_slots,
    finish,
    report,
    setup,
    write_rows,
)
from sched_timing import compare_with_model, send_code, to_cycle
from sywmodel import REGS
from sywmodel.slot import FRACTION, SlotConfig


def slave_model(dts, cts, k=2, tol=16):
    return SlotEngine(SlotConfig(dts=dts * FRACTION, cts=cts, k=k, tol=tol))


async def first_code(tb, cts):
    """Slots of 1,024 cycles, `cts` to an epoch, and a first code 20 cycles
    on. Returns the slave model and the code's cycle."""
    await configure_slots(tb, 1024, cts, k=2)
    model = slave_model(1024, cts)
    first = await send_code(tb, 1, tb.cycle + 20, model)
    await tb.clear_counters()
    return model, first


@cocotb.test()
async def test_code_at_expiry(dut):
    """A code that reaches the engine in the cycle the last slot expires is on
    time and gives exactly one epoch start."""
    tb, sb, rng = await setup(dut, seed=101)
    watch = SlotWatch(dut)
    errors = []
    model, first = await first_code(tb, 4)
    code = first
    for _ in range(4):
        code = model.epoch.end - CODE_TO_ENGINE
        await send_code(tb, 1, code, model)
    end = code + 2000
    await to_cycle(tb, end)
    starts = [c for c in watch.epoch_starts if c > first + CODE_TO_PUBLISHED]
    want = [first + CODE_TO_PUBLISHED + 4096 * n for n in range(1, 5)]
    report(tb, "epoch starts after codes at expiry", starts)
    if starts[:4] != want:
        errors.append(f"epoch starts {starts[:6]}, expected exactly {want}")
    counters = await tb.global_counters()
    for name in ("SLOT_IRRELEVANT", "SLOT_EARLY", "SLOT_LATE", "SLOT_SYNC_LOST", "SLOT_RANGE"):
        if counters[name]:
            errors.append(f"counter {name} is {counters[name]} after on-time codes")
    errors += compare_with_model(tb, watch, model, first, end, "codes at expiry")
    finish(tb, errors)


@cocotb.test()
async def test_forwarding_loops(dut):
    """Codes looped back from link 2 into link 3, and equal values on two
    links in one cycle, reach the engine once."""
    tb, sb, rng = await setup(dut, seed=102)
    watch = SlotWatch(dut)
    errors = []
    await configure_slots(tb, 1024, 2, k=2)
    model = slave_model(1024, 2)
    looped = []

    async def loop_back():
        seen = 0
        while True:
            await RisingEdge(dut.clk)
            while seen < len(tb.links.tc_received):
                cycle, link, value, flags = tb.links.tc_received[seen]
                seen += 1
                if link == 2:
                    looped.append(value)
                    tb.tcode.receive(3, value, flags)
                    tb.links.time_code(3, value, flags)

    cocotb.start_soon(loop_back())
    await tb.clear_counters()
    start = tb.cycle
    first = None
    cycle = tb.cycle + 20
    for n in range(6):
        if n % 2:
            # the same value on link 4 in the same cycle: link 1 wins, link 4 is equal
            await to_cycle(tb, cycle - 2)
            value = (tb.tcode.counter + 1) % 64
            actions = tb.tcode.receive_many([(1, value, 0), (4, value, 0)])
            tb.links.time_code(1, value, 0)
            tb.links.time_code(4, value, 0)
            await to_cycle(tb, cycle)
            ticks = [(c, link) for c, link, v, _ in tb.links.tc_sent if v == value]
            if ticks != [(cycle, 1), (cycle, 4)]:
                errors.append(f"testbench: equal codes sampled as {ticks}, planned in {cycle}")
            if [a.kind for _, _, a in actions] != ["forward", "ignore"]:
                errors.append(f"model actions {[a.kind for _, _, a in actions]}")
            model.code(cycle + CODE_TO_ENGINE)
            sampled = cycle
        else:
            sampled = await send_code(tb, 1, cycle, model)
        first = first if first is not None else sampled
        cycle = sampled + 2048
    end = cycle
    await to_cycle(tb, end)
    received = {}
    for c, link, value, flags in tb.links.tc_received:
        if c > start:
            received.setdefault(value, []).append(link)
    report(tb, "links each value was sent on", received)
    report(tb, "values looped back from link 2 into link 3", looped)
    for value, links in received.items():
        if sorted(links) != [2, 3, 4]:
            errors.append(f"value {value} sent on links {sorted(links)}, expected 2, 3 and 4 once each")
    counters = await tb.global_counters()
    for name in ("TC_OUT_OF_SEQ", "SLOT_IRRELEVANT", "SLOT_SYNC_LOST"):
        if counters[name]:
            errors.append(f"counter {name} is {counters[name]}")
    errors += compare_with_model(tb, watch, model, first, end, "forwarding loops")
    finish(tb, errors)


async def timed_write(tb, apb, address, value, effect, latency):
    """A write whose effect cycle is aimed at `effect`. Returns the real
    effect cycle."""
    await to_cycle(tb, effect - WRITE_TO_EFFECT - latency)
    await tb.write(address, value)
    return apb.last_write(address) + WRITE_TO_EFFECT


@cocotb.test()
async def test_swap_timing(dut):
    """Swap requests in the last slot, just before and in the cycle of an
    internal epoch start."""
    tb, sb, rng = await setup(dut, seed=103)
    watch = SlotWatch(dut)
    apb = ApbWatch(dut)
    errors = []
    bank = [[0x01, 0x02, 0x03, 0x04], [0x11, 0x12, 0x13, 0x14]]
    await configure_slots(tb, 1024, 4, k=2)
    await write_rows(tb, bank[0])
    await tb.write(REGS.SWAP, 1)
    await tb.set_ctrl(master=True)
    await tb.clocks(100)
    await write_rows(tb, bank[1])
    active = 0

    # latency from the call to the completion of a write
    await to_cycle(tb, tb.cycle + 5)
    call = tb.cycle
    await tb.write(REGS.TOL, 16)
    latency = apb.last_write(REGS.TOL) - call
    report(tb, "APB write latency from the call (cycles)", latency)

    anchor = watch.epoch_starts[0] - SLOT_LEAD
    for name, offset in [("last slot", -500), ("cycle before the epoch start", -1),
                         ("cycle of the epoch start", 0), ("cycle after the epoch start", 1)]:
        epoch = anchor + 4096 * ((tb.cycle - anchor) // 4096 + 2)
        effect = await timed_write(tb, apb, REGS.SWAP, 1, epoch + offset, latency)
        # a request in the cycle of an internal epoch start waits for the next one
        internal = epoch if effect < epoch else epoch + 4096
        await to_cycle(tb, internal + 4096 + 50)
        status = await tb.read(REGS.STATUS)
        new = 1 - active
        changed = [c for c, k, row in watch.slot_starts
                   if k == 0 and row & 0x1F == bank[new][0] and c > effect]
        seen = changed[0] if changed else None
        report(tb, f"swap requested {effect - epoch:+d} from the internal epoch start {epoch}",
               f"row 0 of the new bank published at {seen}, expected {internal + SLOT_LEAD}")
        if seen != internal + SLOT_LEAD:
            errors.append(
                f"swap {name}: request effective in {effect} (epoch start {epoch}), new rows "
                f"published at {seen}, expected {internal + SLOT_LEAD}"
            )
        if status & REGS.STATUS_SWAP_PENDING:
            errors.append(f"swap {name}: SWAP_PENDING still set after the swap")
        active = new
    finish(tb, errors)


@cocotb.test()
async def test_range_rule(dut):
    """A computed D_TS below 1,014 cycles is not applied, the epoch still ends."""
    tb, sb, rng = await setup(dut, seed=104)
    watch = SlotWatch(dut)
    errors = []
    model, first = await first_code(tb, 64)
    # early by 700: 1024 - 700 / 64 = 1013.06 cycles is rejected
    rejected = await send_code(tb, 1, model.epoch.end - CODE_TO_ENGINE - 700, model)
    await tb.clocks(200)
    dts = await tb.read(REGS.DTS_CUR_INT) * FRACTION + await tb.read(REGS.DTS_CUR_FRAC)
    counters = await tb.global_counters()
    report(tb, "after the early code by 700 cycles", {
        "DTS_CUR": dts / FRACTION, "SLOT_RANGE": counters["SLOT_RANGE"],
        "SLOT_IRRELEVANT": counters["SLOT_IRRELEVANT"]})
    if dts != 1024 * FRACTION or counters["SLOT_RANGE"] != 1 or counters["SLOT_IRRELEVANT"] != 1:
        errors.append(f"rejected correction: DTS_CUR {dts / FRACTION}, SLOT_RANGE "
                      f"{counters['SLOT_RANGE']}, SLOT_IRRELEVANT {counters['SLOT_IRRELEVANT']}")
    if rejected + CODE_TO_PUBLISHED not in watch.epoch_starts:
        errors.append(f"the rejected code did not end the epoch at {rejected + CODE_TO_PUBLISHED}")
    # early by 600: 1014.625 cycles is applied
    await send_code(tb, 1, model.epoch.end - CODE_TO_ENGINE - 600, model)
    await tb.clocks(200)
    dts = await tb.read(REGS.DTS_CUR_INT) * FRACTION + await tb.read(REGS.DTS_CUR_FRAC)
    report(tb, "after the early code by 600 cycles, DTS_CUR", dts / FRACTION)
    if dts != model.dts:
        errors.append(f"DTS_CUR {dts / FRACTION}, expected {model.dts / FRACTION}")
    end = tb.cycle + 70000
    await to_cycle(tb, end)
    errors += compare_with_model(tb, watch, model, first, end, "range rule")
    finish(tb, errors)


@cocotb.test()
async def test_swap_in_last_slot(dut):
    """Swap requests at the start, the middle and near the end of the last
    published slot of an epoch. The new bank must be published from the next
    slot 0, with the last slot still showing the old one."""
    tb, sb, rng = await setup(dut, seed=105)
    watch = SlotWatch(dut)
    apb = ApbWatch(dut)
    errors = []
    bank = [[0x01, 0x02, 0x03, 0x04], [0x11, 0x12, 0x13, 0x14]]
    slot = 1024
    epoch = slot * len(bank[0])
    await configure_slots(tb, slot, len(bank[0]), k=2)
    await write_rows(tb, bank[0])
    await tb.write(REGS.SWAP, 1)
    await tb.set_ctrl(master=True)
    await tb.clocks(100)
    await write_rows(tb, bank[1])
    await to_cycle(tb, tb.cycle + 5)
    call = tb.cycle
    await tb.write(REGS.TOL, 16)
    latency = apb.last_write(REGS.TOL) - call
    active = 0
    ports = (1 << (tb.n + 1)) - 1

    for into in (1, 500, 1000):
        await tb.write(REGS.IRQ_STATUS, 0xFFFFFFFF)
        last = watch.epoch_starts[-1] + 3 * slot
        while last + into - latency - 20 < tb.cycle:
            last += epoch
        effect = await timed_write(tb, apb, REGS.SWAP, 1, last + into, latency)
        pending = None
        if into < 900:
            pending = await tb.read(REGS.SWAP) & 1
        await to_cycle(tb, last + slot + 50)
        status = await tb.read(REGS.STATUS)
        irq = await tb.read(REGS.IRQ_STATUS)
        new = 1 - active
        before = [(c, k, row & ports) for c, k, row in watch.slot_starts if c <= effect][-1:]
        after = [(c, k, row & ports) for c, k, row in watch.slot_starts if c > effect][:1]
        report(tb, f"swap requested {effect - last} cycles into the last published slot",
               {"slot": before, "next": after, "pending": pending})
        if before != [(last, 3, bank[active][3])]:
            errors.append(f"swap at +{into}: request in {effect}, published slot {before}, "
                          f"expected slot 3 of the old bank from {last}")
        if after != [(last + slot, 0, bank[new][0])]:
            errors.append(f"swap at +{into}: next published slot {after}, expected slot 0 of the "
                          f"new bank at {last + slot}")
        if pending is not None and pending != 1:
            errors.append(f"swap at +{into}: SWAP reads {pending} before the epoch start")
        if status & REGS.STATUS_SWAP_PENDING:
            errors.append(f"swap at +{into}: SWAP_PENDING still set after the epoch start")
        if not irq & REGS.IRQ_SWAP_DONE:
            errors.append(f"swap at +{into}: IRQ_STATUS swap done bit not set")
        active = new
    finish(tb, errors)
