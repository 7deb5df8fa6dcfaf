import random

import cocotb
from cocotb.triggers import RisingEdge, Timer

from sched_common import (
    CODE_TO_ENGINE,
    CODE_TO_PUBLISHED,
    SlotEngine,
    SlotWatch,
    configure_slots,
    finish,
    report,
    setup,
)
from sywmodel import REGS
from sywmodel.slot import FRACTION, SlotConfig
from sywtb.links import CLOCK_PS

LIMIT = 8
JITTER = 2
PPM = 200e-6


async def to_cycle(tb, cycle):
    """Return half a period after the rising edge of `cycle`. A stimulus
    given there is driven by its model at the next edge whether or not the
    model was asleep, so it is sampled in `cycle` + 2."""
    await RisingEdge(tb.dut.clk)
    now = tb.cycle
    if cycle - now > 2:
        await Timer((cycle - now - 1) * CLOCK_PS - CLOCK_PS // 2, unit="ps")
    while tb.cycle < cycle:
        await RisingEdge(tb.dut.clk)
    await Timer(CLOCK_PS // 2, unit="ps")


async def send_code(tb, link, cycle, model=None, flags=0):
    """A time-code on `link` sampled in `cycle`, the link model's own tick.
    Returns the cycle in which it was sampled."""
    await to_cycle(tb, cycle - 2)
    value = (tb.tcode.counter + 1) % 64
    action = tb.tcode.receive(link, value, flags)
    before = len(tb.links.tc_sent)
    tb.links.time_code(link, value, flags)
    while len(tb.links.tc_sent) == before:
        await RisingEdge(tb.dut.clk)
    sampled = tb.links.tc_sent[-1][0]
    if model is not None:
        if action.kind == "forward":
            model.code(sampled + CODE_TO_ENGINE)
        elif action.kind == "jump":
            model.jump(sampled + CODE_TO_ENGINE)
    return sampled


def compare_with_model(tb, watch, model, start, end, name):
    errors = []
    model.advance(end)
    want = [(c, k) for c, k, _ in model.slot_starts(end) if c >= start]
    seen = [(c, k) for c, k, _ in watch.slot_starts if start <= c <= end]
    if want != seen:
        missing = [b for b in want if b not in seen]
        extra = [b for b in seen if b not in want]
        errors.append(
            f"{name}: slot starts differ from the model, {len(seen)} seen, {len(want)} expected,"
            f" missing {missing[:4]}, unexpected {extra[:4]}"
        )
    report(tb, f"{name} slot starts compared with the model", f"{len(seen)}")
    return errors


async def timing_run(dut, dts_cycles, cts, epochs, seed, name):
    tb, sb, rng = await setup(dut, seed=seed)
    watch = SlotWatch(dut)
    errors = []
    rng = random.Random(seed)
    await configure_slots(tb, dts_cycles, cts, k=2, tol=16)
    model = SlotEngine(SlotConfig(dts=dts_cycles * FRACTION, cts=cts, k=2, tol=16))
    nominal = dts_cycles * cts

    # master periods: nominal, +200 ppm, nominal, -200 ppm
    periods = []
    steps = []
    for factor in (1.0, 1 + PPM, 1.0, 1 - PPM):
        steps.append(len(periods))
        periods += [nominal * factor] * epochs
    start = tb.cycle + 200
    ideal = [float(start)]
    for period in periods:
        ideal.append(ideal[-1] + period)

    sampled = []
    jitters = []
    for n, time in enumerate(ideal):
        jitter = rng.randint(-JITTER, JITTER)
        cycle = await send_code(tb, 1, int(round(time)) + jitter, model)
        sampled.append(cycle)
        jitters.append(cycle - time)
    end = tb.cycle + 50
    await to_cycle(tb, end)

    report(tb, f"{name} code jitter against the ideal master (cycles)",
           f"{min(jitters):+.2f} to {max(jitters):+.2f}")
    if max(abs(j) for j in jitters) > JITTER + 0.5:
        errors.append(f"{name}: testbench jitter {max(abs(j) for j in jitters):.2f} beyond {JITTER}")

    # the fixed path delay, from the first code
    first = sampled[0]
    if not watch.epoch_starts or watch.epoch_starts[0] != first + CODE_TO_PUBLISHED:
        errors.append(
            f"{name}: first epoch start published at {watch.epoch_starts[:1]}, expected "
            f"{first + CODE_TO_PUBLISHED} (code sampled in {first}, path delay {CODE_TO_PUBLISHED})"
        )

    # every boundary against the master's ideal one plus the path delay
    by_index = {}
    for cycle, k, _ in watch.slot_starts:
        by_index.setdefault(k, []).append(cycle)
    phase_worst = {}
    for n in range(1, len(periods)):
        phase = max(i for i, s in enumerate(steps) if s <= n)
        counted = n >= steps[phase] + 2 or phase == 0
        for k in range(cts):
            target = ideal[n] + k * periods[n] / cts + CODE_TO_PUBLISHED
            candidates = by_index.get(k, [])
            if not candidates:
                errors.append(f"{name}: no slot {k} seen")
                continue
            nearest = min(candidates, key=lambda c: abs(c - target))
            error = nearest - target
            if abs(error) > periods[n] / cts / 2:
                errors.append(f"{name}: epoch {n} slot {k} missing near {target:.1f}")
                continue
            key = (phase, counted)
            phase_worst[key] = max(phase_worst.get(key, 0.0), abs(error))
            if counted and abs(error) > LIMIT:
                errors.append(
                    f"{name}: epoch {n} slot {k} at {nearest}, ideal {target:.2f}, error {error:+.2f}"
                )
    labels = ["nominal", "+200 ppm", "back to nominal", "-200 ppm"]
    for (phase, counted), worst in sorted(phase_worst.items()):
        what = "from the second code" if counted else "before the second code"
        report(tb, f"{name} worst boundary error, {labels[phase]}, {what} (cycles)", f"{worst:.2f}")

    errors += compare_with_model(tb, watch, model, first, end, name)
    counters = await tb.global_counters()
    report(tb, f"{name} slot engine counters",
           {n: counters[n] for n in ("SLOT_IRRELEVANT", "SLOT_SYNC_LOST", "SLOT_SYNC_GAINED",
                                     "SLOT_EARLY", "SLOT_LATE", "SLOT_RANGE")})
    if counters["SLOT_SYNC_LOST"] or counters["SLOT_RANGE"]:
        errors.append(f"{name}: synchronization lost {counters['SLOT_SYNC_LOST']} times, "
                      f"{counters['SLOT_RANGE']} corrections rejected")
    status = await tb.read(REGS.STATUS)
    if not status & REGS.STATUS_SYNCED:
        errors.append(f"{name}: not synchronized at the end")
    dts = (await tb.read(REGS.DTS_CUR_INT)) * FRACTION + await tb.read(REGS.DTS_CUR_FRAC)
    report(tb, f"{name} running D_TS at the end (cycles)", f"{dts / FRACTION:.4f}, model {model.dts / FRACTION:.4f}")
    if dts != model.dts:
        errors.append(f"{name}: DTS_CUR {dts / FRACTION:.4f}, model {model.dts / FRACTION:.4f}")
    return tb, errors


@cocotb.test()
async def test_slot_timing_1024(dut):
    """1,024-cycle slots, the master 200 ppm slow and then 200 ppm fast."""
    tb, errors = await timing_run(dut, 1024, 8, 8, seed=71, name="1,024-cycle slots")
    finish(tb, errors)


@cocotb.test()
async def test_slot_timing_mid(dut):
    """A mid-range slot of 30,000 cycles, kept short for run time."""
    tb, errors = await timing_run(dut, 30_000, 2, 3, seed=72, name="30,000-cycle slots")
    finish(tb, errors)
