from dataclasses import dataclass, field

import cocotb

from backbone_common import (
    MARK_TO_CODE,
    MARK_TO_PUBLISHED,
    backbone_bench,
    check_backbone,
    line_pacing,
    read_status,
    running_dts,
    seen_codes,
)
from sched_common import finish, report
from sched_timing import to_cycle
from sywmodel import REGS, SyncConfig, TunnelReceiver, due_offset
from sywmodel.backbone import KNOWN_DELAY
from sywmodel.slot import FRACTION, SLOT_LEAD
from tunnel_common import RX_COUNTERS, tunnel_on

VARIANT_FLAGS = 1
PLAIN_FLAGS = 2
MASTER_FLAGS = 2
BROADCAST = 0xFFFFFFFFFFFF
RESET = SyncConfig()

# lead of the planned dispatch over the first frame of an epoch, so that
# APB accesses between epochs never delay a frame
DISPATCH_LEAD = 300


def correction_for(cfg, delay):
    """Correction that brings a frame stamped `delay` cycles after the
    dispatch to the same due as a frame stamped at the dispatch with none."""
    target = due_offset(cfg.permanence, 0, cfg.clock_rate) - delay
    low, high = 0, cfg.permanence - 1
    while low < high:
        middle = (low + high) // 2
        if due_offset(cfg.permanence, middle, cfg.clock_rate) <= target:
            high = middle
        else:
            low = middle + 1
    if due_offset(cfg.permanence, low, cfg.clock_rate) != target:
        raise ValueError(f"no correction gives a due {delay} cycles earlier")
    return low


def plain_fields(cfg):
    fields = {"domain": cfg.domain}
    if cfg.vlan_en:
        fields["vid"] = cfg.vlan_tci
    return fields


def span_offsets(beats, span):
    """Line pacing for every beat but the last, which comes `span` cycles
    after the first."""
    return line_pacing(beats - 1) + [span]


def outcomes(bench, model):
    """(frame bytes, outcome) of every frame taken since the bench started."""
    return [(f.data, o.outcome) for f, o in zip(bench.mac.since(bench.start), model.frames)]


def tunnel_counts(tb, model):
    """RX counters the tunnel receiver model gives for the frames that are
    not sync frames. Sync frames never reach its filter."""
    receiver = TunnelReceiver(tb.tunnel, tb.router)
    receiver.set_on(bool(tb.ctrl & REGS.CTRL_TUNNEL_EN))
    for frame in model.frames:
        if frame.outcome == "not_sync":
            receiver.frame(frame.data, frame.bad)
    return {name: receiver.counts.get(key, 0) for name, key in RX_COUNTERS.items()}


def mark_errors(name, log, planned):
    """Marks handled against (due, number, flags, kind) planned by the case."""
    if log == planned:
        return []
    errors = []
    for index in range(max(len(log), len(planned))):
        seen = log[index] if index < len(log) else None
        want = planned[index] if index < len(planned) else None
        if seen != want:
            errors.append(f"{name}: mark {index}: handled {seen}, planned {want}")
    return errors


def epoch_start_errors(bench, name, log, starting, silent, read):
    """A mark whose number is in `starting` must give a published epoch start
    4 cycles after its due, and one in `silent` must not. Any other mark
    meets a start of the timer there."""
    errors = []
    starts = {c for c in bench.watch.epoch_starts if bench.start <= c <= read}
    for due, number, _, kind in log:
        published = due + MARK_TO_PUBLISHED
        if number in starting and published not in starts:
            errors.append(f"{name}: mark {number} due {due}, no epoch start published in "
                          f"{published}")
        if number in silent and published in starts:
            errors.append(f"{name}: mark {number} ({kind}) due {due}, epoch start published in "
                          f"{published}")
    return errors


def code_alignment(bench, name, log, read):
    """Every code on a link comes from an epoch mark, one cycle after its due,
    and every published epoch start either follows such a code by 3 cycles
    or has no code near it at all."""
    tb = bench.tb
    errors = []
    marks = {due + MARK_TO_CODE: number & 0x3F for due, number, _, kind in log if kind == "epoch"}
    codes = seen_codes(tb, bench.start, read)
    for cycle, link, value, _ in codes:
        if marks.get(cycle) != value:
            errors.append(f"{name}: code {value} on link {link} in {cycle} matches no epoch mark")
    code_cycles = {c for c, *_ in codes}
    lag = MARK_TO_PUBLISHED - MARK_TO_CODE
    with_code = 0
    for start in (c for c in bench.watch.epoch_starts if bench.start <= c <= read):
        near = sorted(c for c in code_cycles if start - 2 * lag <= c <= start + lag)
        if near == [start - lag]:
            with_code += 1
        elif near:
            errors.append(f"{name}: epoch start {start} with codes in {near}")
    report(tb, f"{name}: published epoch starts with a code 3 cycles ahead", with_code)
    return errors


# rejected and accepted sync frames, one a cycle of the backbone
@dataclass
class Variant:
    """A frame sent at the dispatch of its cycle, ahead of a plain valid
    frame of the same number. `verdict` is 'rejected', 'mark' or 'not_sync'.
    `cut` keeps that many bytes of the frame, and `last_keep` is the tkeep
    of its last beat."""

    name: str
    verdict: str
    fields: dict = field(default_factory=dict)
    bad: bool = False
    span: int = None
    cut: int = None
    last_keep: int = None


@dataclass
class Configure:
    values: dict


async def run_variants(bench, name, steps, epoch, follow_gap=40):
    """Cycle 1 carries a plain frame alone, each later cycle one variant and
    the plain frame behind it with the correction of its delay, so that both
    would give the same due. A variant that forms the mark turns the plain
    frame into a duplicate, told apart by its flags. Returns (errors,
    planned verdicts, planned marks, variant names by number)."""
    tb = bench.tb
    errors = []
    verdicts = []
    marks = []
    names = {}
    dispatch = tb.cycle + DISPATCH_LEAD
    number = 1

    # a lone mark synchronizes the engine
    cfg = bench.config_at(dispatch)
    offset = due_offset(cfg.permanence, 0, cfg.clock_rate)
    await bench.send_sync(number, dispatch, flags=PLAIN_FLAGS, **plain_fields(cfg))
    verdicts.append(("plain 1", "waiting"))
    marks.append((dispatch + offset, number, PLAIN_FLAGS, "epoch"))
    names[number] = "alone"

    for step in steps:
        if isinstance(step, Configure):
            await to_cycle(tb, marks[-1][0] + 50)
            await bench.configure(**step.values)
            continue
        number += 1
        dispatch += epoch
        if tb.cycle > dispatch - 20:
            errors.append(f"{name}: set-up ran to {tb.cycle}, past the dispatch {dispatch}")
            dispatch = tb.cycle + DISPATCH_LEAD
        cfg = bench.config_at(dispatch)
        offset = due_offset(cfg.permanence, 0, cfg.clock_rate)
        names[number] = step.name

        # variant at the dispatch
        fields = {**plain_fields(cfg), **step.fields}
        data = bench.frame(number, 0, flags=VARIANT_FLAGS, **fields)
        if step.cut is not None:
            data = data[:step.cut]
        beats = (len(data) + 7) // 8
        offsets = span_offsets(beats, step.span) if step.span is not None else None
        cycles = await bench.driver.send(data, dispatch, offsets, step.bad, step.last_keep)
        variant = "waiting" if step.verdict == "mark" else step.verdict
        verdicts.append((step.name, variant))

        # plain frame behind it
        delay = cycles[-1] - dispatch + follow_gap
        correction = correction_for(cfg, delay)
        await bench.send_sync(number, dispatch + delay, correction, flags=PLAIN_FLAGS,
                              **plain_fields(cfg))
        verdicts.append((f"plain {number}", "duplicate" if step.verdict == "mark" else "waiting"))
        flags = VARIANT_FLAGS if step.verdict == "mark" else PLAIN_FLAGS
        marks.append((dispatch + offset, number, flags, "epoch"))
    return errors, verdicts, marks, names


async def variants_case(dut, name, seed, steps, dts, cts, permanence_ns, domain=None,
                        tunnel=False):
    bench = await backbone_bench(dut, seed, dts=dts, cts=cts, k=2, tol=16,
                                 permanence_ns=permanence_ns, mode=None)
    tb = bench.tb
    errors = []
    if domain is not None:
        await bench.configure(domain=domain)
    if tunnel and not await tunnel_on(tb):
        errors.append(f"{name}: STATUS.TUNNEL_RUNNING not set")
    await bench.set_mode("backbone")
    run_errors, verdicts, planned, names = await run_variants(bench, name, steps, dts * cts)
    errors += run_errors
    await to_cycle(tb, planned[-1][0] + 100)

    # verdicts the case intends, against the model
    model = bench.sync_model()
    taken = outcomes(bench, model)
    if len(taken) != len(verdicts):
        errors.append(f"{name}: {len(taken)} frames taken on the MAC port, {len(verdicts)} sent")
    for (label, want), (data, seen) in zip(verdicts, taken):
        if seen != want:
            errors.append(f"{name}: frame '{label}' of {len(data)} bytes: model verdict {seen}, "
                          f"intended {want}")
    report(tb, f"{name}: verdicts",
           [(label, seen) for (label, _), (_, seen) in zip(verdicts, taken)])

    # the model against the design; with the tunnel on each epoch mark
    # leaves the idle transmitter as a frame of one time-code record
    rx = tunnel_counts(tb, model)
    extra = dict(rx)
    if tunnel:
        extra["TX_FRAME"] = sum(1 for *_, kind in planned if kind == "epoch")
    model_errors, (model, engine, rule, log) = await check_backbone(bench, name,
                                                                     extra_counters=extra)
    errors += model_errors
    read = tb.cycle
    errors += mark_errors(name, log, planned)
    errors += epoch_start_errors(bench, name, log, set(names), set(), read)
    for due, number, flags, _ in log:
        source = "variant" if flags == VARIANT_FLAGS else "plain frame"
        tb.log.info(f"{name}: mark {number} ({names.get(number)}) from the {source}, due {due}")

    # frames that are not sync frames reach the tunnel's filter
    ignored = rx["RX_IGNORED"]
    bit = bool(await tb.read(REGS.IRQ_STATUS) & REGS.IRQ_TUN_RX_ERROR)
    if bit != bool(ignored):
        errors.append(f"{name}: IRQ_STATUS tunnel receive bit {int(bit)} with {ignored} ignored "
                      f"frames")
    rejected = sum(1 for step in steps if isinstance(step, Variant) and step.verdict == "rejected")
    if model.counters["rejected"] != rejected:
        errors.append(f"{name}: model counts {model.counters['rejected']} rejected frames, the "
                      f"case sends {rejected}")
    report(tb, f"{name}: frames ignored by the tunnel receiver", ignored)
    finish(tb, errors)


@cocotb.test()
async def test_rejected_content(dut):
    """Bad FCS, a foreign domain (the reset value, with SYNC_DOMAIN set to
    another), a wrong version, 59 and 65 bytes rejected; 60 and 64 bytes
    accepted, also when the last beat keeps only its highest byte."""
    steps = [
        Variant("bad FCS", "rejected", bad=True),
        Variant("foreign domain", "rejected", {"domain": 0x00}),
        Variant("version 2", "rejected", {"version": 0x02}),
        Variant("59 bytes", "rejected", {"length": 59}),
        Variant("65 bytes", "rejected", {"length": 65}),
        Variant("60 bytes", "mark", {"length": 60}),
        Variant("64 bytes", "mark", {"length": 64}),
        Variant("60 bytes to the highest tkeep bit, 57 kept", "mark", {"length": 60},
                last_keep=0x08),
        Variant("64 bytes to the highest tkeep bit, 57 kept", "mark", {"length": 64},
                last_keep=0x80),
        Variant("foreign domain, bad FCS", "rejected", {"domain": 0x3D}, bad=True),
    ]
    await variants_case(dut, "rejected content", 301, steps, dts=1024, cts=4,
                        permanence_ns=3000.0, domain=0x3C)


@cocotb.test()
async def test_rejected_address_and_tag(dut):
    """Broadcast and a group address one bit off SYNC_GROUP rejected,
    MAC_LOCAL and SYNC_GROUP accepted, a tag rejected without VLAN.EN; with
    VLAN.EN an untagged frame and a wrong VID rejected, the right VID with
    other priority bits accepted."""
    steps = [
        Variant("broadcast", "rejected", {"dst": BROADCAST}),
        Variant("group one bit off", "rejected", {"dst": RESET.sync_group ^ 1 << 40}),
        Variant("MAC_LOCAL", "mark", {"dst": RESET.mac_local}),
        Variant("SYNC_GROUP", "mark", {"dst": RESET.sync_group}),
        Variant("tag without VLAN.EN", "rejected", {"vid": 0x0123}),
        Configure({"vlan_en": True, "vlan_tci": 0x6123}),
        Variant("no tag with VLAN.EN", "rejected", {"vid": None}),
        Variant("wrong VID", "rejected", {"vid": 0x6124}),
        Variant("VID 0x123 at priority 0", "mark", {"vid": 0x0123}),
    ]
    await variants_case(dut, "rejected address and tag", 302, steps, dts=1024, cts=4,
                        permanence_ns=3000.0)


@cocotb.test()
async def test_rejected_span_and_truncated(dut):
    """Last beat 4,096 cycles after the first rejected and 4,095 accepted.
    With the tunnel on, frames to MAC_LOCAL that end before their EtherType,
    untagged and tagged, are not sync frames and are ignored by the tunnel
    receiver. Frames that end right after it are rejected sync frames, and
    every sync frame passes the tunnel receiver uncounted."""
    steps = [
        Variant("span 4,096 cycles", "rejected", span=4096),
        Variant("span 4,095 cycles", "mark", span=4095),
        Variant("13 bytes", "not_sync", {"dst": RESET.mac_local}, cut=13),
        Variant("17 bytes behind a tag", "not_sync", {"dst": RESET.mac_local, "vid": 0x0123},
                cut=17),
        Variant("14 bytes", "rejected", {"dst": RESET.mac_local}, cut=14),
        Variant("18 bytes behind a tag", "rejected", {"dst": RESET.mac_local, "vid": 0x0123},
                cut=18),
        Variant("span 4,200 cycles, 64 bytes", "rejected", {"length": 64}, span=4200),
    ]
    await variants_case(dut, "rejected span and truncated", 303, steps, dts=2048, cts=4,
                        permanence_ns=12000.0, tunnel=True)


# valid and rejected frames outside backbone mode
def mode_burst(cfg, first, number):
    """(first beat, number, correction, fields, bad, verdict) of frames that
    in backbone mode would give a mark, a rejection, a duplicate, an overlap,
    a late frame and a second rejection."""
    fields = plain_fields(cfg)
    return [
        (first, number, 0, fields, False, "valid"),
        (first + 150, number, 0, {**fields, "domain": cfg.domain ^ 0x80}, False, "rejected"),
        (first + 300, number, correction_for(cfg, 300), fields, False, "valid"),
        (first + 450, number + 1, correction_for(cfg, 450), fields, False, "valid"),
        (first + 600, number + 2, cfg.permanence, {**fields, "dst": cfg.mac_local}, False, "valid"),
        (first + 750, number + 2, 0, fields, True, "rejected"),
    ]


async def send_burst(bench, plan, flags):
    for first, number, correction, fields, bad, _ in plan:
        await bench.send_sync(number, first, correction, bad=bad, flags=flags, **fields)
    return [verdict for *_, verdict in plan]


def master_codes(tb, engine, start, end, flags):
    """Codes a master sends at each epoch start it publishes, counting from
    zero after reset."""
    codes = []
    value = 0
    for epoch in engine.epochs:
        if start <= epoch.start < end:
            value = (value + 1) % 64
            cycle = epoch.start + SLOT_LEAD
            codes += [(cycle, link, value, flags) for link in range(1, tb.n + 1)]
    return codes


@cocotb.test()
async def test_frames_in_master_and_slave(dut):
    """The same burst of valid and rejected frames in master mode and in
    slave mode: counted, never late, duplicate or overlap, no mark and no
    code. A valid frame in slave mode whose due is known before backbone
    mode is entered and falls after it forms no mark either, so the first
    frames in backbone mode give epoch marks 1 and 2."""
    name = "frames in master and slave mode"
    dts, cts = 1024, 4
    epoch = dts * cts
    bench = await backbone_bench(dut, 304, dts=dts, cts=cts, k=2, tol=16, permanence_ns=3000.0,
                                 mode=None)
    tb = bench.tb
    errors = []
    verdicts = []
    cfg = bench.config_at(tb.cycle)
    offset = due_offset(cfg.permanence, 0, cfg.clock_rate)

    # master
    master = await bench.set_mode("master", tc_flags=MASTER_FLAGS)
    verdicts += await send_burst(bench, mode_burst(cfg, master + epoch // 2, 5), VARIANT_FLAGS)
    await to_cycle(tb, master + 2 * epoch + epoch // 2)
    slave = await bench.set_mode("slave")

    # slave
    verdicts += await send_burst(bench, mode_burst(cfg, slave + 300, 5), VARIANT_FLAGS)

    # a valid frame judged in slave mode, due in backbone mode
    first = tb.cycle + DISPATCH_LEAD
    data = await bench.send_sync(1, first, flags=VARIANT_FLAGS, **plain_fields(cfg))
    verdicts.append("valid")
    frame = bench.mac.frames[-1]
    known = frame.last + KNOWN_DELAY
    await to_cycle(tb, known)
    backbone = await bench.set_mode("backbone")
    report(tb, f"{name}: frame across the mode change", {"known": known, "backbone": backbone,
                                                           "due": first + offset})
    if not known < backbone < first + offset:
        errors.append(f"{name}: backbone mode entered in {backbone}, planned between the due "
                      f"known in {known} and the due {first + offset}")
    if bytes(frame.data) != bytes(data):
        errors.append(f"{name}: last frame taken is not the frame sent across the mode change")

    # backbone
    planned = []
    dispatch = first + offset + 500
    for number in (1, 2):
        await bench.send_sync(number, dispatch, flags=PLAIN_FLAGS, **plain_fields(cfg))
        verdicts.append("waiting")
        planned.append((dispatch + offset, number, PLAIN_FLAGS, "epoch"))
        dispatch += epoch
    await to_cycle(tb, planned[-1][0] + 100)

    # verdicts the case intends, against the model
    model = bench.sync_model()
    taken = [outcome for _, outcome in outcomes(bench, model)]
    report(tb, f"{name}: verdicts", taken)
    if taken != verdicts:
        errors.append(f"{name}: model verdicts {taken}, intended {verdicts}")
    for counter in ("late", "duplicate", "overlap", "mode_drop"):
        if model.counters[counter]:
            errors.append(f"{name}: model counts {model.counters[counter]} {counter} frames")

    # master codes, then the model against the design
    _, engine, _, _ = bench.expected(tb.cycle)
    codes = master_codes(tb, engine, master, slave, MASTER_FLAGS)
    report(tb, f"{name}: master codes", len(codes) // tb.n)
    if len(codes) < 3 * tb.n:
        errors.append(f"{name}: {len(codes) // tb.n} master epochs, the case spans three")
    model_errors, (model, engine, rule, log) = await check_backbone(bench, name)
    errors += model_errors
    seen = [c for c in seen_codes(tb, master, tb.cycle) if c[0] < slave + SLOT_LEAD]
    if seen != sorted(codes):
        errors.append(f"{name}: codes of the master phase differ from a master's, "
                      f"{len(seen)} seen, {len(codes)} expected")
    errors += mark_errors(name, log, planned)
    errors += epoch_start_errors(bench, name, log, {1, 2}, set(), tb.cycle)
    finish(tb, errors)


# missing marks
async def run_marks_plan(bench, plan, probes):
    """Sends a plain frame of each (number, first) and reads STATUS and
    DTS_CUR at each probe cycle. Returns the probes' readings by label."""
    tb = bench.tb
    cfg = bench.config_at(tb.cycle)
    events = [(first, "frame", number) for number, first in plan]
    events += [(cycle, "probe", label) for cycle, label in probes]
    readings = {}
    for cycle, kind, item in sorted(events, key=lambda e: e[0]):
        if kind == "frame":
            await bench.send_sync(item, cycle, flags=PLAIN_FLAGS, **plain_fields(cfg))
            continue
        await to_cycle(tb, cycle)
        readings[item] = {**await read_status(tb), "dts": await running_dts(tb)}
        report(tb, f"probe {item}", readings[item])
    return readings


def probe_errors(name, readings, wanted):
    errors = []
    for label, want in wanted.items():
        seen = readings.get(label)
        if seen is None:
            errors.append(f"{name}: no reading {label}")
            continue
        wrong = {key: seen[key] for key, value in want.items() if seen[key] != value}
        if wrong:
            errors.append(f"{name}: {label}: read {wrong}, expected "
                          f"{ {key: want[key] for key in wrong} }")
    return errors


def event_counts(engine, start):
    counts = {}
    for cycle, event in engine.events:
        if cycle >= start:
            counts[event] = counts.get(event, 0) + 1
    return counts


async def missing_marks_case(dut, name, seed, resumed, shift, probes, starting, silent, kinds,
                             events, moved=None):
    """Marks 1 to 4 once an epoch, none for cycles 5 to 7, then the numbers in
    `resumed` at their cycles' dispatch moved on by `shift` cycles, and those
    in `moved` by their own number of cycles more."""
    moved = moved or {}
    dts, cts = 1024, 4
    epoch = dts * cts
    bench = await backbone_bench(dut, seed, dts=dts, cts=cts, k=2, tol=16, permanence_ns=3000.0)
    tb = bench.tb
    errors = []
    cfg = bench.config_at(tb.cycle)
    offset = due_offset(cfg.permanence, 0, cfg.clock_rate)
    origin = tb.cycle + DISPATCH_LEAD

    def dispatch(number):
        return origin + (number - 1) * epoch + (shift if number in resumed else 0) + \
            moved.get(number, 0)

    numbers = [1, 2, 3, 4] + list(resumed)
    plan = [(n, dispatch(n)) for n in numbers]
    cycles = [(dispatch(n) + offset + part * epoch // 8, label) for n, part, label, _ in probes]
    readings = await run_marks_plan(bench, plan, cycles)
    await to_cycle(tb, plan[-1][1] + offset + 100)

    model_errors, (model, engine, rule, log) = await check_backbone(bench, name)
    errors += model_errors
    read = tb.cycle

    # marks, the epoch starts they made and the probes
    planned = [(d + offset, n, PLAIN_FLAGS, kinds.get(n, "epoch")) for n, d in plan]
    errors += mark_errors(name, log, planned)
    errors += epoch_start_errors(bench, name, log, starting, silent, read)
    errors += probe_errors(name, readings, {label: want for _, _, label, want in probes})

    # no code while marks are missing, and the timer's epochs meanwhile
    last = dispatch(4) + offset
    resume = dispatch(resumed[0]) + offset
    gap_codes = seen_codes(tb, last + MARK_TO_CODE + 1, resume + MARK_TO_CODE)
    if gap_codes:
        errors.append(f"{name}: codes {gap_codes[:4]} while marks are missing")
    gap_starts = [c for c in bench.watch.epoch_starts
                  if last + MARK_TO_PUBLISHED < c < resume + MARK_TO_PUBLISHED]
    report(tb, f"{name}: epoch starts of the timer while marks are missing", gap_starts)
    if len(gap_starts) < 3:
        errors.append(f"{name}: {len(gap_starts)} epoch starts while marks are missing")
    errors += code_alignment(bench, name, log, read)

    # slot engine events the case intends, against the model
    counts = event_counts(engine, bench.start)
    report(tb, f"{name}: slot engine events", counts)
    for event, want in events.items():
        if counts.get(event, 0) != want:
            errors.append(f"{name}: model gives {counts.get(event, 0)} {event} events, the case "
                          f"intends {want}")
    finish(tb, errors)


@cocotb.test()
async def test_missing_marks_in_phase(dut):
    """Marks stop for three epochs and resume on the old phase: the timer
    keeps the epochs, each missed window counts a late event, mark 8 is out
    of sequence and changes nothing while synchronized, and mark 9 is on
    time again."""
    probes = [
        (6, 4, "while marks are missing", {"synced": True, "late": True, "early": False}),
        (9, 4, "after mark 9", {"synced": True, "late": False, "early": False,
                                "dts": 1024 * FRACTION}),
    ]
    await missing_marks_case(
        dut, "missing marks in phase", 305, resumed=(8, 9, 10), shift=0, probes=probes,
        starting={1, 2, 3, 4, 9, 10}, silent=set(), kinds={8: "out_of_sequence"},
        events={"late": 4, "sync_lost": 0, "sync_gained": 1, "irrelevant": 0})


@cocotb.test()
async def test_missing_marks_off_phase(dut):
    """Marks stop for three epochs and resume half an epoch off: mark 8 is
    out of sequence, marks 9 to 11 are irrelevant and the third ends the
    synchronization, mark 12 is missing, mark 13 is out of sequence and
    restarts the measurement, and mark 14 synchronizes the engine again with
    D_TS measured from mark 13. Mark 14 comes 256 cycles late on its
    cycle and mark 15 one new epoch after it, so that the measured D_TS
    differs from the configured one."""
    epoch = 1024 * 4
    probes = [
        (11, 4, "after mark 11", {"synced": False}),
        (14, 4, "after mark 14", {"synced": True, "dts": (epoch + 256) // 4 * FRACTION}),
    ]
    await missing_marks_case(
        dut, "missing marks off phase", 306, resumed=(8, 9, 10, 11, 13, 14, 15),
        shift=epoch // 2, probes=probes, starting={1, 2, 3, 4, 11, 14, 15},
        silent={8, 9, 10, 13}, kinds={8: "out_of_sequence", 13: "out_of_sequence"},
        events={"late": 7, "sync_lost": 1, "sync_gained": 2, "irrelevant": 3},
        moved={14: 256, 15: 512})
