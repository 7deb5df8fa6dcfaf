from dataclasses import dataclass

import cocotb

from backbone_common import (
    MARK_TO_CODE,
    MARK_TO_PUBLISHED,
    backbone_bench,
    beat_count,
    check_backbone,
    contract_errors,
    line_pacing,
    nanoseconds,
    read_status,
    seen_codes,
)
from sched_common import finish, report
from sched_timing import to_cycle
from sywmodel import REGS
from sywmodel.backbone import KNOWN_DELAY
from sywmodel.slot import FRACTION, SLOT_LEAD, SlotConfig, SlotEngine
from sywmodel.slot import run as run_slave

DTS = 2048
CTS = 4
K = 2
TOL = 16
FIELD_MAX = 0xFFFFFFFF
RATE_MAX = 0x3FFFFFF
MARK_TO_ENGINE = MARK_TO_PUBLISHED - SLOT_LEAD
FIRST_MARGIN = 700
SETTLE = 40

# slot engine verdict of each planned case, and the cases that start an epoch
ENGINE_CASE = {
    "first": "first",
    "on_time": "on_time",
    "early": "early",
    "late": "late",
    "outside": "irrelevant",
    "lost": "irrelevant",
    "resync": "resync",
}
STARTS_EPOCH = {"first", "on_time", "early", "late", "lost", "resync"}

SYNC_NAMES = ("SYNC_VALID", "SYNC_LATE", "SYNC_DUPLICATE", "SYNC_OVERLAP")
MARK_NAMES = ("MARK_DUPLICATE", "MARK_OUT_OF_SEQ")


def spec_offset(permanence, correction, rate):
    """Cycles from the first beat to the due, by the formula of the
    specification. None when the correction is at or above PERMANENCE."""
    if correction >= permanence:
        return None
    return ((permanence - correction) * rate + 2 ** 39) // 2 ** 40


def difference_for(offset, rate):
    """Smallest PERMANENCE less correction that gives a due `offset` cycles
    after the first beat."""
    return max(1, -(-(offset * 2 ** 40 - 2 ** 39) // rate))


def tightest_pacing(beats):
    """Beat offsets as close as the MAC contract allows."""
    offsets = []
    for _ in range(beats):
        cycle = offsets[-1] + 1 if offsets else 0
        while contract_errors(offsets + [cycle]):
            cycle += 1
        offsets.append(cycle)
    return offsets


def frame_spans(frames, offsets):
    """(first, last) beat offset of each frame of a burst."""
    spans = []
    index = 0
    for data in frames:
        count = beat_count(data)
        spans.append((offsets[index], offsets[index + count - 1]))
        index += count
    return spans


@dataclass
class PlannedMark:
    due: int
    number: int
    kind: str
    case: str = None
    dt: int = None
    dts: int = None


class MarkRun:
    """Sync frames and marks of one case as planned. The slot engine's
    timeline is followed as each mark is placed, so that a mark can be put
    at, before or after the timer's next epoch start."""

    def __init__(self, bench, name):
        self.bench = bench
        self.tb = bench.tb
        self.name = name
        self.errors = []
        self.engine = SlotEngine(SlotConfig(**vars(bench.slots)), backbone=True)
        self.dts = bench.slots.dts
        self.last_arrival = None
        self.marks = []
        self.outcomes = []
        self.firsts = []

    # placement
    def config(self):
        return self.bench.config_at(self.tb.cycle + 10 ** 9)

    def start_arrival(self, margin=FIRST_MARGIN):
        return self.tb.cycle + margin

    def current(self):
        """The epoch in progress after the last mark."""
        self.engine.advance(self.last_arrival + 1)
        return self.engine.epoch

    def arrival(self, offset=0):
        """The timer's next epoch start after the last mark, moved by
        `offset` cycles."""
        return self.current().end + offset

    def next_boundary(self, slot, offset=0):
        """Boundary `slot` of the epoch the timer starts next."""
        return self.arrival() + slot * self.engine.dts // FRACTION + offset

    def mode(self, cycle, mode):
        self.engine.set_mode(cycle, mode)

    def apply(self, due, number, kind="epoch", case=None):
        """Records a handled mark and gives it to the planning engine."""
        arrival = due + MARK_TO_ENGINE
        mark = PlannedMark(due, number & FIELD_MAX, kind, case)
        if kind == "epoch":
            self.engine.advance(arrival - 1)
            epoch = self.engine.epoch
            if case == "early":
                mark.dt = epoch.end - arrival
                self.dts -= mark.dt * FRACTION // CTS
            elif case == "late":
                mark.dt = arrival - epoch.start
                self.dts += mark.dt * FRACTION // CTS
            elif case == "resync":
                mark.dt = arrival - self.engine.measure_from
                self.dts = mark.dt * FRACTION // CTS
            elif case == "first":
                self.dts = self.bench.slots.dts
            verdict = self.engine.code(arrival)
            if verdict != ENGINE_CASE[case]:
                raise AssertionError(f"{self.name}: mark {number:#x} reaching the engine in "
                                     f"{arrival} is {verdict} there, planned {case}")
            if case in STARTS_EPOCH and case != "lost":
                mark.dts = self.dts
        elif kind == "out_of_sequence":
            self.engine.jump(arrival)
        self.marks.append(mark)
        self.last_arrival = arrival
        return mark

    # stimulus
    async def mark(self, number, case, arrival, correction=0, flags=None, kind="epoch"):
        """A sync frame whose mark reaches the slot engine in `arrival`.
        Returns its due."""
        cfg = self.config()
        due = arrival - MARK_TO_ENGINE
        first = due - spec_offset(cfg.permanence, correction, cfg.clock_rate)
        self.apply(due, number, kind, case)
        await self.frame(number, first, correction, "waiting", flags)
        return due

    async def frame(self, number, first, correction, outcome, flags=None):
        """A sync frame with its verdict as planned. Returns (first, last)."""
        flags = number & 3 if flags is None else flags
        data = self.bench.frame(number, correction, flags=flags)
        cycles = await self.bench.driver.send(data, first)
        self.outcomes.append(outcome)
        self.firsts.append(cycles[0])
        return cycles[0], cycles[-1]

    async def burst(self, number, case, arrival, corrections, outcomes, offsets=None, flags=0):
        """Copies of one sync frame in one burst, each with its own
        correction. The first copy planned to wait gives the mark that
        reaches the engine in `arrival`, and a later copy planned to wait is
        handled as a duplicate mark. Returns the (first, last) of every copy."""
        cfg = self.config()
        frames = [self.bench.frame(number, c, flags=flags) for c in corrections]
        offsets = offsets or line_pacing(sum(beat_count(d) for d in frames))
        spans = frame_spans(frames, offsets)
        lead = outcomes.index("waiting")
        due = arrival - MARK_TO_ENGINE
        offset = spec_offset(cfg.permanence, corrections[lead], cfg.clock_rate)
        first = due - offset - spans[lead][0]
        spans = [(first + a, first + b) for a, b in spans]
        self.apply(due, number, "epoch", case)
        for index, outcome in enumerate(outcomes):
            if outcome == "waiting" and index != lead:
                copy_due = spans[index][0] + spec_offset(cfg.permanence, corrections[index],
                                                         cfg.clock_rate)
                self.apply(copy_due, number, "duplicate")
        self.outcomes += outcomes
        self.firsts += [a for a, _ in spans]
        await self.bench.driver.send_burst([(d, False) for d in frames], first, offsets)
        return spans

    # mid-run reads
    async def counters(self, names=SYNC_NAMES + MARK_NAMES):
        return {name: await self.tb.global_counter(name) for name in names}

    async def expect_counts(self, before, want, label):
        """Counter increments since `before` against `want` (names missing
        from it must not move)."""
        after = await self.counters(tuple(before))
        moved = {n: after[n] - before[n] for n in before}
        wanted = {n: want.get(n, 0) for n in before}
        if moved != wanted:
            self.errors.append(f"{self.name}: {label}: counters moved {moved}, expected {wanted}")
        return after

    async def expect_irq(self, bit, want, label):
        value = await self.tb.read(REGS.IRQ_STATUS)
        if bool(value & bit) != want:
            self.errors.append(f"{self.name}: {label}: IRQ_STATUS bit {bit.bit_length() - 1} "
                               f"{int(not want)}, expected {int(want)}")

    async def settle(self, cycle):
        await to_cycle(self.tb, max(cycle, self.tb.cycle))

    # checks
    def start_errors(self):
        """Each epoch mark's published epoch start and the slot 1 boundary
        its corrected D_TS gives."""
        errors = []
        starts = set(self.bench.watch.epoch_starts)
        slots = {(c, k) for c, k, _ in self.bench.watch.slot_starts}
        for mark in self.marks:
            if mark.kind != "epoch":
                continue
            start = mark.due + MARK_TO_PUBLISHED
            made = start in starts
            if made != (mark.case in STARTS_EPOCH):
                errors.append(f"{self.name}: {mark.case} mark {mark.number:#x} due {mark.due}, "
                              f"epoch start in {start} {'seen' if made else 'missing'}")
            boundary = start + mark.dts // FRACTION if mark.dts is not None else None
            if boundary is None or any(start < c <= boundary for c in starts):
                continue
            if (boundary, 1) not in slots:
                errors.append(f"{self.name}: {mark.case} mark {mark.number:#x}, no slot 1 start in "
                              f"{boundary} for D_TS {mark.dts / FRACTION}")
        return errors

    def slave_errors(self, end):
        """A slave on each link with the router's slot settings, driven by
        the codes it receives there, must start its slots in the cycles the
        router publishes."""
        tb = self.tb
        start = self.bench.start
        errors = []
        seen = [(c, k) for c, k, _ in self.bench.watch.slot_starts if start <= c <= end]
        for link in range(1, tb.n + 1):
            codes = sorted((c, v) for c, port, v, _ in tb.links.tc_received
                           if port == link and start <= c <= end)
            if not codes:
                continue
            events = []
            previous = None
            for cycle, value in codes:
                if previous is None or value == (previous + 1) % 64:
                    events.append((cycle, "seq"))
                elif value != previous:
                    events.append((cycle, "jump"))
                previous = value
            slave = run_slave(events, end, SlotConfig(**vars(self.bench.slots)))
            want = [(c, k) for c, k, _ in slave.slot_starts(end)]
            if want != seen:
                missing = [s for s in want if s not in seen]
                extra = [s for s in seen if s not in want]
                errors.append(f"{self.name}: link {link} slave slots differ from the router's, "
                              f"slave only {missing[:4]}, router only {extra[:4]}")
        return errors

    async def check(self, extra_counters=None, slave=False):
        bench = self.bench
        await self.settle(max(m.due + MARK_TO_PUBLISHED + (m.dts or 0) // FRACTION
                              for m in self.marks) + SETTLE)
        model_errors, (model, engine, rule, log) = await check_backbone(bench, self.name,
                                                                        extra_counters)
        self.errors += model_errors
        end = self.tb.cycle

        # frames as driven, and their verdicts
        taken = [f.first for f in bench.mac.since(bench.start)]
        if taken != self.firsts:
            self.errors.append(f"{self.name}: first beats {taken}, planned {self.firsts}")
        outcomes = [f.outcome for f in model.frames]
        if outcomes != self.outcomes:
            self.errors.append(f"{self.name}: model verdicts {outcomes}, planned {self.outcomes}")

        # marks handled
        handled = [(due, number, kind) for due, number, _, kind in log]
        planned = [(m.due, m.number, m.kind) for m in self.marks]
        if handled != planned:
            self.errors.append(f"{self.name}: marks handled {handled}, planned {planned}")
        self.errors += self.start_errors()
        if slave:
            self.errors += self.slave_errors(end)
        return model, engine, rule, log

    def finish(self):
        finish(self.tb, self.errors)


async def marks_bench(dut, seed, dts=DTS, **options):
    return await backbone_bench(dut, seed, dts=dts, cts=CTS, k=K, tol=TOL, **options)


@cocotb.test()
async def test_marks_in_window(dut):
    """Epoch marks on time, early and late by less and by more than TOL, and
    at both edges of the relevancy window."""
    bench = await marks_bench(dut, 301)
    run = MarkRun(bench, "marks in the window")
    number = 1
    await run.mark(number, "first", run.start_arrival())
    cases = [("on_time", 0), ("early", -10), ("on_time", 0), ("early", -300), ("late", 12),
             ("late", 150), ("on_time", 0)]
    for case, offset in cases:
        number += 1
        await run.mark(number, case, run.arrival(offset))

    # window edges
    number += 1
    await run.mark(number, "early", run.current().boundary(CTS - K // 2))
    number += 1
    await run.mark(number, "late", run.next_boundary(K // 2, -1))
    number += 1
    await run.mark(number, "on_time", run.arrival())

    await run.check(slave=True)
    report(run.tb, f"{run.name}: corrections (dt)", [(m.case, m.dt) for m in run.marks])
    run.finish()


@cocotb.test()
async def test_marks_outside_window(dut):
    """Epoch marks in the middle of a timer's epoch, one cycle before the
    early window, and in the cycle the late window closes; three in a row
    lose synchronization and the next mark resynchronizes."""
    bench = await marks_bench(dut, 302)
    run = MarkRun(bench, "marks outside the window")
    await run.mark(1, "first", run.start_arrival())
    await run.mark(2, "on_time", run.arrival())
    await run.mark(3, "outside", run.next_boundary(1, 100))

    # edges
    await run.mark(4, "outside", run.next_boundary(CTS - K // 2, -1))
    await run.mark(5, "on_time", run.arrival())
    await run.mark(6, "outside", run.next_boundary(K // 2))

    # third irrelevant mark, then resynchronization
    await run.mark(7, "outside", run.next_boundary(2))
    lost = run.next_boundary(2, 300)
    await run.mark(8, "lost", lost)
    resync_dts = 2100
    await run.mark(9, "resync", lost + CTS * resync_dts)
    await run.mark(10, "on_time", run.arrival())

    await run.check(slave=True)
    run.finish()


@cocotb.test()
async def test_late_after_timer_start(dut):
    """Marks due in the cycle the timer starts its epoch, 145 cycles and
    1,000 cycles after it, with link 2's transmit enable cleared. No
    time-code leaves at the timer's starts."""
    bench = await marks_bench(dut, 303)
    tb = bench.tb
    await tb.port_ctrl(2, tc_tx=False)
    run = MarkRun(bench, "late marks after the timer's start")
    await run.mark(1, "first", run.start_arrival())
    await run.mark(2, "on_time", run.arrival())
    for number, lateness in ((3, 1), (4, 145), (5, 1000), (6, 0), (7, 2)):
        case = "late" if lateness else "on_time"
        await run.mark(number, case, run.arrival(lateness))
    await run.check(slave=True)

    # the timer's start, then the mark's, and no code between the two marks
    published = bench.watch.epoch_starts
    previous = None
    for mark in run.marks:
        code = mark.due + MARK_TO_CODE
        if mark.case == "late":
            timer_start = code - mark.dt + SLOT_LEAD
            restart = mark.due + MARK_TO_PUBLISHED
            if timer_start not in published or restart not in published:
                near = [c for c in published if timer_start - 10 <= c <= restart + 10]
                run.errors.append(f"{run.name}: mark {mark.number} late by {mark.dt}, epoch "
                                  f"starts {near}, expected {timer_start} and {restart}")
            between = seen_codes(tb, previous + 1, code - 1)
            if between:
                run.errors.append(f"{run.name}: time-codes {between} before late mark "
                                  f"{mark.number} sent in {code}")
        previous = code
    disabled = [c for c in tb.links.tc_received if c[1] == 2 and c[0] >= bench.start]
    if disabled:
        run.errors.append(f"{run.name}: time-codes on link 2 with its transmit enable clear: "
                          f"{disabled[:4]}")
    run.finish()


@cocotb.test()
async def test_redundant_copies(dut):
    """Two and three copies of one sync frame back to back in one burst,
    copies with corrections of their own (one late), and a copy whose due is
    known in the waiting mark's due cycle and one cycle after it."""
    bench = await marks_bench(dut, 304)
    tb = bench.tb
    run = MarkRun(bench, "redundant copies")
    cfg = run.config()
    permanence = cfg.permanence
    counts = await run.counters()

    async def burst(number, case, corrections, outcomes, offsets=None, label=""):
        nonlocal counts
        arrival = run.start_arrival() if case == "first" else run.arrival()
        spans = await run.burst(number, case, arrival, corrections, outcomes, offsets,
                                flags=number & 3)
        await run.settle(max(m.due for m in run.marks) + SETTLE)
        want = {"SYNC_VALID": len(outcomes),
                "SYNC_LATE": outcomes.count("late"),
                "SYNC_DUPLICATE": outcomes.count("duplicate"),
                "MARK_DUPLICATE": outcomes.count("waiting") - 1}
        counts = await run.expect_counts(counts, want, label or f"burst of mark {number}")
        report(tb, f"{run.name}: copies of mark {number} (first, last)", spans)
        return spans

    await burst(1, "first", [0, 0], ["waiting", "duplicate"], label="two copies")
    await burst(2, "on_time", [0, 0, 0], ["waiting", "duplicate", "duplicate"],
                tightest_pacing(3 * 8), label="three copies, tightest pacing")
    await burst(3, "on_time", [0, permanence, nanoseconds(5.0)], ["waiting", "late", "duplicate"],
                label="three copies, the second late")
    await burst(4, "on_time", [permanence + 0x100, nanoseconds(20.0)], ["late", "waiting"],
                label="two copies, the first late")

    # second copy known in the first one's due cycle, then one cycle after it
    offsets = line_pacing(2 * 8)
    known = offsets[-1] - offsets[0] + KNOWN_DELAY
    for number, offset, outcomes in ((5, known, ["waiting", "duplicate"]),
                                     (6, known - 1, ["waiting", "waiting"])):
        correction = permanence - difference_for(offset, cfg.clock_rate)
        spans = await burst(number, "on_time", [correction, 0], outcomes, offsets,
                            label=f"second copy known {known - offset} cycles after the due")
        due = run.marks[-1 if number == 5 else -2].due
        if spans[1][1] + KNOWN_DELAY - due != known - offset:
            run.errors.append(f"{run.name}: plan of mark {number}: second copy known "
                              f"{spans[1][1] + KNOWN_DELAY}, first copy due {due}")

    await run.check()
    run.finish()


@cocotb.test()
async def test_overlap(dut):
    """Frames of other cycle numbers while a mark waits, one known in the
    mark's due cycle, and one known a cycle after it, which waits."""
    bench = await marks_bench(dut, 305)
    tb = bench.tb
    run = MarkRun(bench, "overlap")
    overlap = REGS.IRQ_SYNC_OVERLAP
    await run.mark(1, "first", run.start_arrival())
    await run.settle(run.marks[-1].due + SETTLE)
    counts = await run.counters()

    # two overlaps while mark 2 waits
    due = await run.mark(2, "on_time", run.arrival())
    first = run.firsts[-1]
    await run.expect_irq(overlap, False, "before the first overlap")
    _, last = await run.frame(3, first + 100, 0, "overlap")
    await run.settle(last + KNOWN_DELAY + 2)
    await run.expect_irq(overlap, True, "after the first overlap")
    await bench.clear_irq()
    await run.expect_irq(overlap, False, "after the clear")
    await run.frame(0xABCDEF, first + 240, nanoseconds(30.0), "overlap")
    await run.settle(due + SETTLE)
    counts = await run.expect_counts(counts, {"SYNC_VALID": 3, "SYNC_OVERLAP": 2}, "mark 2")

    # known in the due cycle of mark 3
    due = await run.mark(3, "on_time", run.arrival())
    await run.frame(9, due - KNOWN_DELAY - line_pacing(8)[-1], 0, "overlap")
    await run.settle(due + SETTLE)
    await run.expect_irq(overlap, True, "after the overlap known in the due cycle")
    counts = await run.expect_counts(counts, {"SYNC_VALID": 2, "SYNC_OVERLAP": 1}, "mark 3")
    await bench.clear_irq()

    # known a cycle after the due of mark 4, so no mark waits
    due = await run.mark(4, "on_time", run.arrival())
    cfg = run.config()
    first = due + 1 - KNOWN_DELAY - line_pacing(8)[-1]
    run.apply(first + spec_offset(cfg.permanence, 0, cfg.clock_rate), 5, "epoch", "late")
    await run.frame(5, first, 0, "waiting")
    await run.settle(run.marks[-1].due + SETTLE)
    counts = await run.expect_counts(counts, {"SYNC_VALID": 2}, "mark 4")
    await run.expect_irq(overlap, False, "after the frame known a cycle after the due")
    await run.mark(6, "on_time", run.arrival())

    await run.check()
    run.finish()


@cocotb.test()
async def test_mark_sequence(dut):
    """Mark numbers after entering backbone mode (0, then one other than 1),
    an equal number, a jump forward, a step back and the wrap from
    0xFFFFFFFF to 0, then backbone mode entered again."""
    bench = await marks_bench(dut, 306)
    tb = bench.tb
    run = MarkRun(bench, "mark sequence")
    status = {"last": 0, "value": 0, "flags": 0, "MARK_DUPLICATE": 0, "MARK_OUT_OF_SEQ": 0}
    sequence = [
        (0x00000000, "duplicate", None),
        (0x00001234, "out_of_sequence", None),
        (0x00001235, "epoch", "first"),
        (0x00001235, "duplicate", None),
        (0x00001236, "epoch", "on_time"),
        (0x00001240, "out_of_sequence", None),
        (0x00001241, "epoch", "on_time"),
        (0x00001238, "out_of_sequence", None),
        (0x00001239, "epoch", "on_time"),
        (0xFFFFFFFF, "out_of_sequence", None),
        (0x00000000, "epoch", "on_time"),
        (0x00000001, "epoch", "on_time"),
    ]

    async def expect(label):
        last = await tb.read(REGS.SYNC_LAST)
        value, flags = (await read_status(tb))["time"]
        seen = {"last": last, "value": value, "flags": flags}
        seen.update(await run.counters(MARK_NAMES))
        if seen != status:
            run.errors.append(f"{run.name}: {label}: {seen}, expected {status}")

    async def send(entries):
        arrival = run.start_arrival()
        for index, (number, kind, case) in enumerate(entries):
            if index:
                arrival = run.arrival() if run.engine.synced else arrival + CTS * DTS
            flags = 0xFC | (index & 3)
            await run.mark(number, case, arrival, flags=flags, kind=kind)
            if kind == "duplicate":
                status["MARK_DUPLICATE"] += 1
            else:
                status.update(last=number, value=number & 0x3F, flags=flags & 3)
                if kind == "out_of_sequence":
                    status["MARK_OUT_OF_SEQ"] += 1
            await run.settle(run.marks[-1].due + SETTLE)
            await expect(f"after mark {number:#x}")
            if kind == "out_of_sequence" and status["MARK_OUT_OF_SEQ"] == 1:
                await run.expect_irq(REGS.IRQ_TC_OUT_OF_SEQ, True,
                                     "after the first out-of-sequence mark")

    await expect("on entry")
    await run.expect_irq(REGS.IRQ_TC_OUT_OF_SEQ, False, "before the first out-of-sequence mark")
    await send(sequence)

    # leave and enter again, no mark waiting
    await run.settle(run.current().boundary(1) + SLOT_LEAD + SETTLE)
    run.mode(await bench.set_mode("slave"), "slave")
    run.mode(await bench.set_mode("backbone"), "backbone")
    status["last"] = 0
    await expect("after entering again")
    await send([(0x00000002, "out_of_sequence", None), (0x00000003, "epoch", "first"),
                (0x00000004, "epoch", "on_time")])

    await run.check()
    run.finish()


@cocotb.test()
async def test_late_rule(dut):
    """Corrections at PERMANENCE and one unit (2^-16 ns) below and above it,
    alone and while a mark waits, and dues in the cycle in which they are
    known and one cycle later."""
    bench = await marks_bench(dut, 307)
    run = MarkRun(bench, "late rule")
    cfg = run.config()
    permanence = cfg.permanence
    late_bit = REGS.IRQ_MARK_LATE
    await run.mark(1, "first", run.start_arrival())
    await run.settle(run.marks[-1].due + SETTLE)
    counts = await run.counters()
    await run.expect_irq(late_bit, False, "before the first late frame")

    # corrections around PERMANENCE, no mark waiting
    first = run.tb.cycle + 100
    for correction in (permanence, permanence - 1, permanence + 1):
        _, last = await run.frame(2, first, correction, "late")
        first = last + 60
    await run.settle(last + KNOWN_DELAY + 2)
    await run.expect_irq(late_bit, True, "after the late frames")
    counts = await run.expect_counts(counts, {"SYNC_VALID": 3, "SYNC_LATE": 3},
                                     "corrections at PERMANENCE")

    # due in its known cycle, then one cycle later, one unit of correction apart
    span = line_pacing(8)[-1]
    difference = difference_for(span + KNOWN_DELAY + 1, cfg.clock_rate)
    due = run.arrival() - MARK_TO_ENGINE
    first = due - (span + KNOWN_DELAY + 1)
    await run.frame(2, first - 2000, permanence - difference + 1, "late")
    await run.mark(2, "on_time", due + MARK_TO_ENGINE, permanence - difference)
    await run.settle(due + SETTLE)
    counts = await run.expect_counts(counts, {"SYNC_VALID": 2, "SYNC_LATE": 1}, "due boundary")
    seen = sorted(c for c, link, _, _ in run.tb.links.tc_received if link == 1 and c > first)
    known = run.firsts[-1] + span + KNOWN_DELAY
    if seen[:1] != [known + 1 + MARK_TO_CODE]:
        run.errors.append(f"{run.name}: mark due {known + 1} known in {known}, codes on link 1 "
                          f"{seen[:2]}")

    # late frames while mark 3 waits
    due = await run.mark(3, "on_time", run.arrival())
    first = run.firsts[-1] + 60
    for number, correction in ((3, permanence), (77, permanence + 1), (3, permanence - 1)):
        _, last = await run.frame(number, first, correction, "late")
        first = last + 60
    await run.settle(due + SETTLE)
    counts = await run.expect_counts(counts, {"SYNC_VALID": 4, "SYNC_LATE": 3},
                                     "late frames while a mark waits")
    await run.mark(4, "on_time", run.arrival())

    await run.check()
    run.finish()


@cocotb.test()
async def test_correction_range(dut):
    """PERMANENCE at its maximum with corrections at and one unit below it,
    a correction above PERMANENCE one unit under the maximum, and dues
    across the conversion's range: the whole 32-bit difference at a low
    CLOCK_RATE, CLOCK_RATE at its maximum, and a product exactly half a
    cycle above a whole cycle and one unit below that."""
    # 4 slots of 8,192 cycles are longer than the largest PERMANENCE (65.5 us)
    bench = await marks_bench(dut, 308, dts=4 * DTS, permanence_ns=None)
    tb = bench.tb
    run = MarkRun(bench, "correction range")
    await bench.configure(permanence=FIELD_MAX)
    cfg = run.config()
    counts = await run.counters()

    # late at the top of the field
    first = tb.cycle + 100
    for correction in (FIELD_MAX, FIELD_MAX - 1):
        _, last = await run.frame(1, first, correction, "late")
        first = last + 60
    await bench.configure(permanence=FIELD_MAX - 1)
    _, last = await run.frame(1, tb.cycle + 20, FIELD_MAX, "late")
    await run.settle(last + KNOWN_DELAY + 2)
    counts = await run.expect_counts(counts, {"SYNC_VALID": 3, "SYNC_LATE": 3}, "top of the field")
    await bench.configure(permanence=FIELD_MAX)

    # converted marks, each with its own CLOCK_RATE
    half_rate = 1 << 25
    steps = [
        (cfg.clock_rate, FIELD_MAX - difference_for(300, cfg.clock_rate)),
        (512_000, 0),
        (RATE_MAX, FIELD_MAX - difference_for(1500, RATE_MAX)),
        (half_rate, FIELD_MAX - (699 * 2 ** 15 + 2 ** 14)),
        (half_rate, FIELD_MAX - (699 * 2 ** 15 + 2 ** 14 - 1)),
    ]
    wanted = []
    for number, (rate, correction) in enumerate(steps, 1):
        if rate != run.config().clock_rate:
            await bench.configure(clock_rate=rate)
        case = "first" if number == 1 else "on_time"
        arrival = run.start_arrival(3000) if number == 1 else run.arrival()
        due = await run.mark(number, case, arrival, correction)
        wanted.append((number, rate, correction, spec_offset(FIELD_MAX, correction, rate)))
        await run.settle(due + SETTLE)

    await run.check()

    # each due from the first beat taken and the formula
    codes = sorted(c for c, link, _, _ in tb.links.tc_received if link == 1 and c >= bench.start)
    taken = bench.mac.since(bench.start)[-len(steps):]
    report(tb, f"{run.name}: offsets (number, CLOCK_RATE, correction, cycles)",
           [(n, hex(r), hex(c), o) for n, r, c, o in wanted])
    if [o for _, _, _, o in wanted[-2:]] != [700, 699]:
        run.errors.append(f"{run.name}: half-cycle products give {wanted[-2:]}, "
                          f"expected 700 and 699")
    if len(codes) != len(steps):
        run.errors.append(f"{run.name}: {len(codes)} time-codes on link 1, {len(steps)} marks")
    for (number, rate, correction, offset), frame, code in zip(wanted, taken, codes):
        due = code - MARK_TO_CODE
        if due != frame.first + offset:
            run.errors.append(f"{run.name}: mark {number} (CLOCK_RATE {rate:#x}, correction "
                              f"{correction:#x}) due {due}, formula gives {frame.first + offset}")
    run.finish()
