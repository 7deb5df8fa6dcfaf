import cocotb

from sched_common import (
    CODE_TO_ENGINE,
    CODE_TO_PUBLISHED,
    SLOT_LEAD,
    SlotWatch,
    configure_slots,
    finish,
    report,
    setup,
)
from sched_codes import slave_model
from sched_timing import compare_with_model, to_cycle
from sywmodel import REGS
from sywmodel.slot import DIVIDE_CYCLES, FRACTION

COUNTERS = {
    "irrelevant": "SLOT_IRRELEVANT",
    "sync_lost": "SLOT_SYNC_LOST",
    "sync_gained": "SLOT_SYNC_GAINED",
    "early": "SLOT_EARLY",
    "late": "SLOT_LATE",
    "range": "SLOT_RANGE",
    "jump": "TC_OUT_OF_SEQ",
}
CTS = 2
SPACING = 502
TO_A = 40
TO_C = 3000
# results are read this long after the last code, so that its division is over
SETTLE = DIVIDE_CYCLES + 20
FOLLOWER_GAPS = (1, 2, 5, 12, 30, 50, 63, 64, 66, 69, 70, 80)


class DivisionBench:
    """Codes on link 1 at planned cycles, with the slave model fed in step
    and the counters, DTS_CUR and STATUS compared with it at each check.
    Every run starts from reset with its own model."""

    def __init__(self, tb, watch):
        self.tb = tb
        self.watch = watch
        self.model = None
        self.planned = []
        self.jumps = 0
        self.seen = {}
        self.expected = {}
        self.first = None

    @classmethod
    async def start(cls, dut, seed):
        tb, sb, rng = await setup(dut, seed=seed)
        return cls(tb, SlotWatch(dut))

    async def run(self, dts):
        """Reset, slots of `dts` cycles, C_TS 2 and a first code. Returns the
        cycle of the first code."""
        tb = self.tb
        if self.model is not None:
            await tb.reset()
        await configure_slots(tb, dts, CTS, k=2)
        self.model = slave_model(dts, CTS)
        self.jumps = 0
        self.seen = await self.counters()
        self.expected = self.expected_counts()
        self.first = await self.code(tb.cycle + 20)
        return self.first

    async def code(self, cycle, jump=False):
        """A code sampled in `cycle`, the next value or, for `jump`, one out of
        sequence."""
        tb = self.tb
        if tb.cycle >= cycle - 2:
            raise AssertionError(f"testbench: code for cycle {cycle} planned in cycle {tb.cycle}")
        await to_cycle(tb, cycle - 2)
        value = (tb.tcode.counter + (9 if jump else 1)) % 64
        action = tb.tcode.receive(1, value, 0)
        tb.links.time_code(1, value, 0)
        self.planned.append((cycle, value))
        if action.kind == "forward":
            self.model.code(cycle + CODE_TO_ENGINE)
        elif action.kind == "jump":
            self.jumps += 1
            self.model.jump(cycle + CODE_TO_ENGINE)
        else:
            raise AssertionError(f"testbench: code {value} in {cycle} is {action.kind}")
        return cycle

    async def lose_sync(self, start):
        """Three irrelevant codes in the epoch that a code started in `start`.
        Returns the cycle of the third."""
        cycle = start
        for n in range(3):
            cycle = await self.code(start + 10 + n * SPACING)
        return cycle

    async def epoch_end(self):
        """Wait until the end of the running epoch is published. Returns the
        sampled cycle of a code that would reach the engine as it ends."""
        end = self.model.epoch.end
        await to_cycle(self.tb, end + SLOT_LEAD + 2)
        self.model.advance(end)
        return end - CODE_TO_ENGINE

    def expected_counts(self):
        counts = self.model.counts()
        counts["jump"] = self.jumps
        return {name: counts.get(event, 0) for event, name in COUNTERS.items()}

    async def counters(self):
        return {name: await self.tb.global_counter(name) for name in COUNTERS.values()}

    async def check(self, name, cycle):
        """Counter rises since the last check, DTS_CUR and STATUS, read from
        `cycle` on, against the model. Returns the errors and the rises."""
        tb = self.tb
        await to_cycle(tb, cycle)
        self.model.advance(cycle)
        errors = self.sampling_errors()
        seen = await self.counters()
        expected = self.expected_counts()
        rises = {n: seen[n] - self.seen[n] for n in seen}
        for counter, rise in rises.items():
            want = expected[counter] - self.expected[counter]
            if rise != want:
                errors.append(f"{name}: {counter} rose by {rise}, model {want}")
        self.seen, self.expected = seen, expected
        dts = await tb.read(REGS.DTS_CUR_INT) * FRACTION + await tb.read(REGS.DTS_CUR_FRAC)
        if dts != self.model.dts:
            errors.append(f"{name}: DTS_CUR {dts / FRACTION}, model {self.model.dts / FRACTION}")
        synced = bool(await tb.read(REGS.STATUS) & REGS.STATUS_SYNCED)
        if synced != self.model.synced:
            errors.append(f"{name}: STATUS synced {int(synced)}, model {int(self.model.synced)}")
        return errors, rises

    def sampling_errors(self):
        sent = [(c, v) for c, link, v, _ in self.tb.links.tc_sent if link == 1]
        if sent != self.planned:
            wrong = [(p, s) for p, s in zip(self.planned, sent) if p != s][:1]
            return [f"testbench: codes sampled off plan, first (planned, sampled) {wrong}, "
                    f"{len(sent)} sampled, {len(self.planned)} planned"]
        return []

    def published(self, start, end, name):
        """Slot starts and changes of `synced` published from `start` to
        `end`, against the model."""
        errors = compare_with_model(self.tb, self.watch, self.model, start, end, name)

        # only a rise may wait for the division
        want = [(c + SLOT_LEAD, v) for c, v in self.model.sync_changes if start <= c + SLOT_LEAD <= end]
        seen = self.watch.synced.changes(start, end)
        paired = len(want) == len(seen) and all(
            value == bool(s[1]) and 0 <= s[0] - cycle <= (DIVIDE_CYCLES if value else 0)
            for (cycle, value), s in zip(want, seen))
        if not paired:
            errors.append(f"{name}: synced changes {seen}, model {want} (a rise may be up to "
                          f"{DIVIDE_CYCLES} cycles late)")
        return errors


async def rejected_pair(bench, start, gap, name, jump=False):
    """From an epoch that a code started in `start`: three irrelevant codes,
    A 40 cycles after the third, B `gap` cycles after A and C 3,000 cycles
    after B. B is out of sequence for `jump`."""
    last = await bench.lose_sync(start)
    a = await bench.code(last + TO_A)
    b = await bench.code(a + gap, jump=jump)
    errors, _ = await bench.check(f"{name}, after A and B", b + SETTLE)
    c = await bench.code(b + TO_C)
    more, _ = await bench.check(f"{name}, after C", c + SETTLE)
    return errors + more


async def rejected_correction(bench, start, gap, name, jump=False):
    """From an epoch that a code started in `start`: two irrelevant codes,
    an early code whose corrected D_TS of 1,000 cycles is rejected as the
    third of the run, a code `gap` cycles later and C 3,000 cycles after
    that."""
    for n in range(2):
        await bench.code(start + 10 + n * SPACING)
    epoch = bench.model.epoch
    early = (epoch.dts - 1000 * FRACTION) * CTS // FRACTION
    rejected = await bench.code(epoch.end - CODE_TO_ENGINE - early)
    follower = await bench.code(rejected + gap, jump=jump)
    errors, _ = await bench.check(f"{name}, after the early code", follower + SETTLE)
    c = await bench.code(follower + TO_C)
    more, _ = await bench.check(f"{name}, after C", c + SETTLE)
    return errors + more


@cocotb.test()
async def test_rejected_pair(dut):
    """Two epoch codes 20 cycles apart after an irrelevant run are both
    rejected, and the next code 3,000 cycles on resynchronizes from B."""
    bench = await DivisionBench.start(dut, seed=121)
    tb = bench.tb
    errors = []
    first = await bench.run(1024)
    last = await bench.lose_sync(first)
    a = await bench.code(last + TO_A)
    b = await bench.code(a + 20)
    found, rises = await bench.check("after A and B", b + SETTLE)
    errors += found
    report(tb, "counter rises from the first code to after B", rises)
    if rises["SLOT_RANGE"] != 2:
        errors.append(f"SLOT_RANGE rose by {rises['SLOT_RANGE']} over A and B, expected 2")

    c = await bench.code(b + TO_C)
    found, rises = await bench.check("after C", c + SETTLE)
    errors += found
    dts = await tb.read(REGS.DTS_CUR_INT) * FRACTION + await tb.read(REGS.DTS_CUR_FRAC)
    report(tb, "DTS_CUR after C (cycles)", dts / FRACTION)
    if dts != TO_C * FRACTION // CTS:
        errors.append(f"DTS_CUR {dts / FRACTION} after C, expected {TO_C / CTS}")

    end = c + 3 * TO_C + CODE_TO_PUBLISHED + 2
    await to_cycle(tb, end)
    starts = [s for s in bench.watch.epoch_starts if s > last + CODE_TO_PUBLISHED]
    want = [x + CODE_TO_PUBLISHED for x in (a, b, c, c + TO_C, c + 2 * TO_C, c + 3 * TO_C)]
    report(tb, "epoch starts published from A on", starts)
    if starts != want:
        errors.append(f"epoch starts {starts}, expected {want}")
    slot_one = [s for s, k, _ in bench.watch.slot_starts if k == 1 and s > c]
    if slot_one[:1] != [c + CODE_TO_PUBLISHED + TO_C // CTS]:
        errors.append(f"first slot 1 after C at {slot_one[:1]}, expected {c + CODE_TO_PUBLISHED + TO_C // CTS}")
    errors += bench.published(first, end, "rejected pair")
    finish(tb, errors)


async def sweep(dut, seed, run, gaps, what, jump=False):
    """`run` from reset at each gap, until the end of the epoch that C
    started is published."""
    bench = await DivisionBench.start(dut, seed=seed)
    tb = bench.tb
    errors = []
    failing = []
    for gap in gaps:
        name = f"{what} {gap} cycles"
        first = await bench.run(1024)
        found = await run(bench, first, gap, name, jump)
        await bench.epoch_end()
        found += bench.published(first, tb.cycle, name)
        if found:
            failing.append(gap)
        errors += found
    report(tb, f"gaps of {what} that differ from the model", failing)
    finish(tb, errors)


@cocotb.test()
async def test_rejected_pair_gaps_short(dut):
    await sweep(dut, 122, rejected_pair, range(1, 41), "B after A")


@cocotb.test()
async def test_rejected_pair_gaps_long(dut):
    await sweep(dut, 123, rejected_pair, range(41, 81), "B after A")


@cocotb.test()
async def test_jump_in_rejected_division(dut):
    await sweep(dut, 127, rejected_pair, range(1, 81), "an out-of-sequence code after A", jump=True)


@cocotb.test()
async def test_code_in_rejected_correction_division(dut):
    await sweep(dut, 128, rejected_correction, range(1, 81), "an epoch code after the rejected early code")


@cocotb.test()
async def test_jump_in_rejected_correction_division(dut):
    await sweep(dut, 129, rejected_correction, range(1, 81),
                "an out-of-sequence code after the rejected early code", jump=True)


async def follower_sweep(dut, lead, seed):
    """From reset on slots of 2,000 cycles, an epoch code that forces an
    epoch, then an epoch code or an out-of-sequence code at each gap while
    its division runs."""
    bench = await DivisionBench.start(dut, seed=seed)
    tb = bench.tb
    errors = []
    failing = []
    for jump in (False, True):
        for gap in FOLLOWER_GAPS:
            first = await bench.run(2000)
            if lead == "resync":
                lead_code = await bench.code(await bench.lose_sync(first) + TO_C)
            elif lead == "late":
                lead_code = await bench.code(await bench.epoch_end() + 40)
            else:
                lead_code = await bench.code(bench.model.epoch.end - CODE_TO_ENGINE - 40)
            follower = "out-of-sequence code" if jump else "epoch code"
            name = f"{follower} {gap} cycles after the {lead} code"
            await bench.code(lead_code + gap, jump=jump)
            found, _ = await bench.check(name, lead_code + gap + SETTLE)
            await bench.epoch_end()
            found += bench.published(first, tb.cycle, name)
            if found:
                failing.append((follower, gap))
            errors += found
    report(tb, f"codes after the {lead} code that differ from the model", failing)
    finish(tb, errors)


@cocotb.test()
async def test_code_in_resync_division(dut):
    await follower_sweep(dut, "resync", seed=124)


@cocotb.test()
async def test_code_in_early_division(dut):
    await follower_sweep(dut, "early", seed=125)


@cocotb.test()
async def test_code_in_late_division(dut):
    await follower_sweep(dut, "late", seed=126)
