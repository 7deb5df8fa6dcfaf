import math

import cocotb
from cocotb.triggers import ClockCycles

from backbone_common import (
    MARK_TO_CODE,
    backbone_bench,
    beat_count,
    check_backbone,
    line_pacing,
)
from common import spill_checks
from sched_common import finish, report
from sched_timing import LIMIT, PPM, to_cycle
from sywmodel import backbone_ideal_epoch_start, due_offset
from tunnel_common import (
    RX_COUNTERS,
    WINDOW,
    busy_fraction,
    tunnel_on,
    watch_outputs,
)
from tunnel_rx import (
    BUSY_LIMIT,
    FRAME_BYTES,
    SETTLE,
    check_all,
    route_links,
    target_frames,
)

NOMINAL_RATE = 0.425
RATE_UNIT = 1 << 24
NS_FRACTION = 1 << 16
CORRECTION_MAX_NS = 5000.0

# mark error terms of the slot-timing budget (cycles)
STAMP_LATE = 1.0
ROUNDING = 0.5
QUANTIZATION = 0.002


def clock_rate_register(rate=NOMINAL_RATE):
    """Nearest CLOCK_RATE value of a rate in cycles per nanosecond."""
    return int(round(rate * RATE_UNIT))


def backbone_permanence(permanence, ns_cycles):
    """PERMANENCE counted in the backbone's nanoseconds, each `ns_cycles`
    router cycles long (cycles, real)."""
    return permanence / NS_FRACTION * ns_cycles


def mark_bounds(permanence_ns, offset=PPM):
    """Budget bounds of a mark's error e(n) with corrections from 0 up, and
    of every slot boundary from them, for a backbone rate offset of either
    sign."""
    rate = permanence_ns * NOMINAL_RATE * offset
    early = -ROUNDING - rate - QUANTIZATION
    late = STAMP_LATE + ROUNDING + rate + QUANTIZATION
    return early, late, (2 * early - late - 1, 2 * late - early + 1)


def ideal_boundaries(dispatch, permanences, cts):
    """Ideal epoch starts, with each mark's PERMANENCE in cycles, and the
    slot length of every epoch between two consecutive planned dispatches
    (cycles, real)."""
    starts = [backbone_ideal_epoch_start(d, p) for d, p in zip(dispatch, permanences)]
    lengths = [(b - a) / cts for a, b in zip(dispatch, dispatch[1:])]
    return starts, lengths


def boundary_deviations(starts, ideal, lengths, checked, cts, name):
    """Every published slot start (cycle, index) inside a checked epoch
    against its ideal, and every ideal boundary of a checked epoch against
    the published starts. Returns (errors, worst deviation, deviations)."""
    errors = []
    deviations = []
    for n, slot in enumerate(lengths):
        low = ideal[n] - slot / 2
        high = ideal[n + 1] - slot / 2
        inside = [(c, k) for c, k in starts if low <= c < high]
        if n not in checked:
            continue

        # published to ideal
        for cycle, index in inside:
            target = ideal[n] + index * slot
            deviation = cycle - target
            deviations.append((n, index, cycle, deviation))
            if abs(deviation) > slot / 2:
                errors.append(f"{name}: epoch {n} slot {index} published at {cycle}, no ideal "
                              f"boundary of that slot near it ({target:.2f})")
            elif abs(deviation) > LIMIT:
                errors.append(f"{name}: epoch {n} slot {index} at {cycle}, ideal {target:.2f}, "
                              f"deviation {deviation:+.2f} cycles")

        # ideal to published
        for index in range(cts):
            target = ideal[n] + index * slot
            near = [c for c, k in inside if k == index and abs(c - target) <= LIMIT]
            if not near:
                errors.append(f"{name}: epoch {n} slot {index}, no boundary published within "
                              f"{LIMIT} cycles of {target:.2f}")
    worst = max((abs(d[3]) for d in deviations), default=None)
    return errors, worst, deviations


def step_windows(steps, count):
    """Epochs whose boundaries are checked: every epoch from the second mark
    after the start of the run and after each step. A step at interval m
    makes mark m + 1 the first mark after it."""
    skipped = {0}
    for m in steps:
        skipped.add(m + 1)
    return {n for n in range(count) if n not in skipped}


def spread(values):
    return f"{min(values):+.3f} to {max(values):+.3f}" if values else "none"


@cocotb.test()
async def test_backbone_slot_timing(dut):
    """Sync frames once per integration cycle with random corrections of 0
    to 5 us, a 1-cycle first-beat jitter and the backbone 200 ppm slow, then
    nominal, then 200 ppm fast. The backbone's nanosecond follows its rate,
    so PERMANENCE less the correction, which the router converts at
    CLOCK_RATE, reaches it with that rate error."""
    seed = 91
    dts = 2048
    cts = 4
    marks_per_phase = 6
    permanence_ns = 6000.0
    bench = await backbone_bench(dut, seed, dts=dts, cts=cts, k=2, tol=16,
                                 permanence_ns=permanence_ns)
    tb = bench.tb
    rng = bench.rng
    name = "backbone slot timing"
    errors = []
    effect = await bench.configure(clock_rate=clock_rate_register())
    cfg = bench.config_at(effect)
    mark_early, mark_late, boundary_bound = mark_bounds(permanence_ns)

    # backbone schedule
    nominal = dts * cts
    factors = [1.0, 1 + PPM, 1.0, 1 - PPM]
    rates = []
    steps = []
    for phase, factor in enumerate(factors):
        if phase:
            steps.append(len(rates))
        rates += [factor] * marks_per_phase
    rates.append(factors[-1])
    dispatch = [float(tb.cycle + 400)]
    for factor in rates[:-1]:
        dispatch.append(dispatch[-1] + nominal * factor)
    permanences = [backbone_permanence(cfg.permanence, NOMINAL_RATE * factor)
                   for factor in rates]

    # frames
    stamp_errors = []
    corrections = []
    rate_errors = []
    flags_seen = []
    for n, d in enumerate(dispatch):
        ns_cycles = NOMINAL_RATE * rates[n]
        reach = CORRECTION_MAX_NS * ns_cycles
        if n % 5 == 1:
            wanted = 0.0
        elif n % 5 == 3:
            wanted = reach
        else:
            wanted = rng.uniform(0.0, reach)
        arrival = min(math.ceil(d + wanted), math.floor(d + reach))
        correction = math.floor((arrival - d) / ns_cycles * NS_FRACTION)
        instant = d + correction / NS_FRACTION * ns_cycles
        first = arrival + rng.randint(0, 1)
        stamp_errors.append(first - instant)
        corrections.append(correction / NS_FRACTION)
        converted = (cfg.permanence - correction) / NS_FRACTION
        rate_errors.append(converted * (cfg.clock_rate / RATE_UNIT - ns_cycles))
        flags = rng.randint(0, 3)
        flags_seen.append(flags)
        destination = cfg.sync_group if n % 2 else cfg.mac_local
        await bench.send_sync(n + 1, first, correction, flags=flags, dst=destination)

    end = backbone_ideal_epoch_start(dispatch[-1], permanences[-1]) + nominal
    await to_cycle(tb, int(end))

    report(tb, f"{name}: corrections (ns)", f"{min(corrections):.1f} to {max(corrections):.1f}")
    report(tb, f"{name}: first-beat stamp against the frame's arrival (cycles)",
           spread(stamp_errors))
    report(tb, f"{name}: rate error of PERMANENCE less the correction (cycles)",
           spread(rate_errors))

    # stimulus as taken
    frames = bench.mac.since(bench.start)
    if len(frames) != len(dispatch):
        errors.append(f"{name}: {len(frames)} frames taken on the MAC port, {len(dispatch)} sent")

    # exact prediction of the model
    model_errors, (model, engine, rule, log) = await check_backbone(bench, name)
    errors += model_errors
    epochs = [entry for entry in log if entry[3] == "epoch"]
    if len(epochs) != len(dispatch):
        errors.append(f"{name}: {len(epochs)} epoch marks in the model, {len(dispatch)} frames sent")

    # each mark's due against planned dispatch + PERMANENCE of backbone time
    codes = sorted(c for c, link, _, _ in tb.links.tc_received if link == 1 and c >= bench.start)
    dues = [c - MARK_TO_CODE for c in codes]
    if len(dues) != len(dispatch):
        errors.append(f"{name}: {len(dues)} time-codes on link 1, {len(dispatch)} marks planned")
    mark_errors = [due - (d + p) for due, d, p in zip(dues, dispatch, permanences)]
    for n, error in enumerate(mark_errors):
        if not mark_early <= error <= mark_late:
            errors.append(f"{name}: mark {n + 1} due {dues[n]}, {error:+.3f} cycles from "
                          f"{dispatch[n] + permanences[n]:.3f}, outside {mark_early:+.3f} to "
                          f"{mark_late:+.3f}")
    report(tb, f"{name}: mark error e(n) against the ideal due (cycles)", spread(mark_errors))
    report(tb, f"{name}: budget of e(n) and of a boundary (cycles)",
           f"{mark_early:+.3f} to {mark_late:+.3f}, {boundary_bound[0]:+.3f} to "
           f"{boundary_bound[1]:+.3f}")

    # independent ideal: planned dispatch + PERMANENCE + path delay
    ideal, lengths = ideal_boundaries(dispatch, permanences, cts)
    checked = step_windows(steps, len(lengths))
    published = [(c, k) for c, k, _ in bench.watch.slot_starts if c >= bench.start]
    ideal_errors, worst, deviations = boundary_deviations(published, ideal, lengths, checked,
                                                          cts, name)
    errors += ideal_errors
    if worst is None:
        errors.append(f"{name}: no slot boundary in a checked epoch")
    for n, index, cycle, deviation in deviations:
        if not boundary_bound[0] <= deviation <= boundary_bound[1]:
            errors.append(f"{name}: epoch {n} slot {index} at {cycle}, deviation "
                          f"{deviation:+.2f} cycles outside the budget")
    unchecked = set(range(len(lengths))) - checked
    _, worst_unchecked, _ = boundary_deviations(published, ideal, lengths, unchecked, cts, name)
    predicted = [(c, k) for c, k, _ in engine.slot_starts(bench.tb.cycle) if c >= bench.start]
    _, worst_model, _ = boundary_deviations(predicted, ideal, lengths, checked, cts, name)

    labels = ["nominal", "+200 ppm", "nominal again", "-200 ppm"]
    for phase, label in enumerate(labels):
        first = phase * marks_per_phase
        last = first + marks_per_phase
        values = [abs(d) for n, _, _, d in deviations if first <= n < last]
        if values:
            report(tb, f"{name}: worst deviation, {label}, checked epochs (cycles)",
                   f"{max(values):.2f}")
    report(tb, f"{name}: boundaries checked against the ideal", len(deviations))
    if worst_unchecked is not None:
        report(tb, f"{name}: worst deviation before the second mark after a step (cycles)",
               f"{worst_unchecked:.2f}")
    if worst_model is not None:
        report(tb, f"{name}: worst deviation of the model's prediction (cycles)",
               f"{worst_model:.2f}")
    if worst is not None:
        tb.log.info(f"backbone slot timing worst deviation: {worst:.2f} cycles")
    finish(tb, errors)


def place_sync_frames(tunnel_firsts, tunnel_beats, sync_beats, dispatch_first, period, reach,
                      tail):
    """Planned bursts as (first cycle, kinds) and the dispatch of every sync
    frame. Each sync frame leads a tunnel frame, trails it with no idle
    cycle, or sits alone in the gap after it, in turn, at the first tunnel
    frame whose position lies within the correction's reach of the
    dispatch."""
    pattern = ("before", "after", "alone")
    bursts = {first: ["tunnel"] for first in tunnel_firsts}
    placed = []
    dispatch = dispatch_first
    n = 0
    while dispatch + reach < tunnel_firsts[-1] + tail:
        kind = pattern[n % len(pattern)]
        found = None
        for index, first in enumerate(tunnel_firsts):
            if kind == "before":
                position = first
            elif kind == "after":
                position = first + line_pacing(tunnel_beats + sync_beats)[tunnel_beats]
            else:
                position = first + tail
            if dispatch <= position <= dispatch + reach:
                found = (index, first, position)
                break
        if found is None:
            break
        index, first, position = found
        if kind == "before":
            bursts[first] = ["sync"] + bursts[first]
        elif kind == "after":
            bursts[first] = bursts[first] + ["sync"]
        else:
            bursts[position] = ["sync"]
        placed.append((dispatch, position, kind))
        dispatch += period
        n += 1
    return sorted(bursts.items()), placed


@cocotb.test()
async def test_sync_between_tunnel_frames(dut):
    """The tunnel receive target's stream of 1,514-byte frames at 95% of the
    links' capacity with a sync frame every integration cycle placed ahead
    of a tunnel frame, right behind one, or alone between two."""
    seed = 92
    dts = 1024
    cts = 4
    permanence_ns = 9500.0
    bench = await backbone_bench(dut, seed, dts=dts, cts=cts, k=2, tol=16,
                                 permanence_ns=permanence_ns, mode=None)
    tb = bench.tb
    sb = bench.sb
    rng = bench.rng
    name = "sync frames in the tunnel stream"
    errors = []
    if not await tunnel_on(tb):
        errors.append(f"{name}: STATUS.TUNNEL_RUNNING not set")
    await route_links(tb)
    outputs = watch_outputs(tb)
    effect = await bench.configure(clock_rate=clock_rate_register())
    cfg = bench.config_at(effect)
    permanence = backbone_permanence(cfg.permanence, NOMINAL_RATE)
    await bench.set_mode("backbone")

    # tunnel frames as in the receive target test
    spacing, tunnel_frames, receiver, total = target_frames(tb, sb, rng)

    # sync frames, one per integration cycle
    start = tb.cycle + 200
    firsts = [start + int(index * spacing) for index in range(len(tunnel_frames))]
    tunnel_beats = beat_count(tunnel_frames[0])
    sync_beats = beat_count(bench.frame(1))
    reach = int(permanence_ns - 100) * NOMINAL_RATE
    period = dts * cts
    tail = int(spacing / 2)
    plan, placed = place_sync_frames(firsts, tunnel_beats, sync_beats, start - 300, period, reach,
                                     tail)
    report(tb, f"{name}: placement", [kind for _, _, kind in placed])
    tb.log.info(f"{len(tunnel_frames)} tunnel frames of {FRAME_BYTES} bytes every "
                f"{spacing:.1f} cycles, {total} packets, {len(placed)} sync frames")

    # corrections that carry each sync frame from its dispatch to its place
    sync_data = []
    for n, (dispatch, position, _) in enumerate(placed):
        correction = math.floor((position - dispatch) / NOMINAL_RATE * NS_FRACTION)
        destination = cfg.sync_group if n % 2 else cfg.mac_local
        data = bench.frame(n + 1, correction, dst=destination, flags=rng.randint(0, 3))
        sync_data.append((dispatch, position, correction, data))

    # one sender for both streams
    async def sender():
        tunnel = iter(tunnel_frames)
        sync = iter(sync_data)
        for first, kinds in plan:
            frames = [(next(tunnel) if kind == "tunnel" else next(sync)[3], False)
                      for kind in kinds]
            await bench.driver.send_burst(frames, first)

    window_start = tb.cycle
    if window_start > start - 2:
        errors.append(f"{name}: set-up ran until {window_start}, past the planned start {start}")
    task = cocotb.start_soon(sender())
    await ClockCycles(tb.dut.clk, start + WINDOW - tb.cycle)
    stop = start + WINDOW
    busy = {link: busy_fraction(outputs[link], start + SETTLE, stop)
            for link in range(1, tb.n + 1)}
    low = min(busy, key=busy.get)
    tb.log.info(f"transmitters busy from 10 to 100 us: min {busy[low]:.4f} (link {low}), "
                f"mean {sum(busy.values()) / tb.n:.4f}, max {max(busy.values()):.4f}")
    for link, value in busy.items():
        if value < BUSY_LIMIT:
            errors.append(f"{name}: link {link} transmitter busy {value:.4f} from 10 to 100 us")
    await task
    await tb.idle(timeout=4 * WINDOW, quiet=400)

    # stimulus as taken: every sync frame stamped where it was planned
    taken = {bytes(f.data): f for f in bench.mac.since(bench.start)}
    for n, (dispatch, position, correction, data) in enumerate(sync_data):
        frame = taken.get(bytes(data))
        if frame is None:
            errors.append(f"{name}: sync frame {n + 1} not seen on the MAC port")
            continue
        if frame.first != position:
            errors.append(f"{name}: sync frame {n + 1} first beat in {frame.first}, planned "
                          f"{position}")

    # counters are read once the last mark is handled
    expected_dues = [position + due_offset(cfg.permanence, correction, cfg.clock_rate)
                     for _, position, correction, _ in sync_data]
    await to_cycle(tb, max(tb.cycle, max(expected_dues) + 100))

    # tunnel: every packet, no gap and no ignored frame
    summary, counters = await check_all(tb, sb, receiver, errors, total)
    errors += await spill_checks(tb, summary)
    for counter in ("RX_GAP", "RX_IGNORED"):
        report(tb, f"{name}: {counter}", counters[counter])

    # marks: each due from the planned stamp and correction, then the model
    # each epoch mark leaves on the idle tunnel as a frame of one time-code record
    extra = {n: receiver.counts.get(key, 0) for n, key in RX_COUNTERS.items()}
    extra["TX_FRAME"] = len(sync_data)
    model_errors, (model, engine, rule, log) = await check_backbone(bench, name,
                                                                     extra_counters=extra)
    errors += model_errors
    dues = [due for due, _, _, kind in log]
    kinds = [kind for _, _, _, kind in log]
    if dues != expected_dues:
        errors.append(f"{name}: marks due {dues}, expected {expected_dues}")
    if kinds != ["epoch"] * len(sync_data):
        errors.append(f"{name}: marks handled as {kinds}, expected every one an epoch mark")

    # slot boundaries against the ideal of the regular dispatches
    dispatch = [d for d, _, _, _ in sync_data]
    ideal, lengths = ideal_boundaries(dispatch, [permanence] * len(dispatch), cts)
    published = [(c, k) for c, k, _ in bench.watch.slot_starts if c >= bench.start]
    ideal_errors, worst, _ = boundary_deviations(published, ideal, lengths,
                                                 set(range(1, len(lengths))), cts, name)
    errors += ideal_errors
    if worst is not None:
        report(tb, f"{name}: worst slot boundary deviation (cycles)", f"{worst:.2f}")
    finish(tb, errors)

