import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

PERIOD = 10
STEPS = PERIOD * 1000
LEAD = 3
SWEEP = 64
FRAC = 256
CALC_MIN = 1014 * FRAC
CALC_MAX = 42_925_000 * FRAC

EV_IRRELEVANT = 0
EV_SYNC_LOST = 1
EV_SYNC_GAINED = 2
EV_EARLY = 3
EV_LATE = 4
EV_RANGE = 5
EV_NAMES = ["irrelevant", "sync_lost", "sync_gained", "early", "late", "range"]

# inputs cleared at setup
ZEROED_INPUTS = ("cfg_backbone", "cfg_dts_write", "tc_seq", "tc_jump", "sch_read", "sch_write", "swap_req", "sch_row", "sch_wdata",
                 "sch_class_sel", "sch_class_wdata", "scrub_step", "inj_arm", "inj_double", "inj_bit_a", "inj_bit_b")


def fix(cycles):
    """D_TS in 1/256 cycle from a cycle count, which may be fractional."""
    return int(round(cycles * FRAC))


def schedule(start, dts, cts, epochs=1):
    """Published (cycle, slot, epoch start) of every boundary of `epochs` epochs
    that start internally in cycle `start`, boundary k at floor(k x D_TS)."""
    out = []
    for k in range(cts * epochs + 1):
        out.append((start + LEAD + (k * dts) // FRAC, k % cts, k % cts == 0))
    return out


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.starts = []
        self.events = []
        self.running = False

    def cycle(self):
        return int(get_sim_time(unit="step")) // STEPS

    async def goto(self, n):
        """Move to just after rising edge n, where inputs for cycle n are driven
        and the registered outputs of cycle n are read."""
        now = int(get_sim_time(unit="step"))
        target = n * STEPS + STEPS // 5
        assert target >= now, f"cycle {n} is already past"
        if target > now:
            await Timer(target - now, unit="step")

    async def setup(self, cts=4, k=2, dts=fix(1024), tol=16, master=0, wait_ready=True):
        d = self.dut
        if not self.running:
            # edges on multiples of the period, so cycle numbers follow sim time
            now = int(get_sim_time(unit="step"))
            await Timer(STEPS - now % STEPS + STEPS, unit="step")
            cocotb.start_soon(Clock(d.clk, PERIOD, unit="ns", impl="gpi").start())
        for name in ZEROED_INPUTS:
            getattr(d, name).value = 0
        d.sch_wmask.value = (1 << len(d.sch_wmask)) - 1
        d.cfg_master.value = master
        d.cfg_dts.value = dts
        d.cfg_cts.value = cts
        d.cfg_k.value = k
        d.cfg_tol.value = tol
        d.rst_n.value = 0
        await self.goto(self.cycle() + 1)
        await self.goto(self.cycle() + 3)
        d.rst_n.value = 1
        self.starts.clear()
        self.events.clear()
        if not self.running:
            cocotb.start_soon(self._watch(d.slot_start, RisingEdge, self._record_start))
            cocotb.start_soon(self._watch(d.evt, ValueChange, self._record_events))
            self.running = True
        await self.goto(self.cycle() + 2)
        if wait_ready:
            await self.goto(self.cycle() + SWEEP)
            assert self.sig("sch_ready") == 1, "tables ready after the sweep"

    async def _watch(self, signal, trigger, record):
        """Call record(cycle, value) in every cycle from a trigger on `signal`
        until the signal reads zero."""
        while True:
            await trigger(signal)
            n = self.cycle()
            while True:
                await ReadOnly()
                v = int(signal.value)
                if v == 0:
                    break
                record(n, v)
                await RisingEdge(self.dut.clk)
                n += 1

    def _record_start(self, n, _):
        d = self.dut
        self.starts.append((n, int(d.slot_index.value), bool(int(d.epoch_start.value))))

    def _record_events(self, n, v):
        for bit in range(6):
            if v >> bit & 1:
                self.events.append((n, bit))

    async def drive(self, n, **values):
        """Hold the named inputs high (or at the given value) for cycle n only."""
        await self.goto(n)
        for name, value in values.items():
            getattr(self.dut, name).value = value
        await self.goto(n + 1)
        for name in values:
            getattr(self.dut, name).value = 0

    async def code(self, n, **extra):
        await self.drive(n, tc_seq=1, **extra)

    async def first_code(self):
        """A code five cycles from now. Returns its cycle."""
        x = self.cycle() + 5
        await self.code(x)
        return x

    async def jump(self, n):
        await self.drive(n, tc_jump=1)

    async def write_dts(self, n, dts):
        self.dut.cfg_dts.value = dts
        await self.drive(n, cfg_dts_write=1)

    async def write_row(self, row, value):
        n = self.cycle()
        self.dut.sch_row.value = row
        self.dut.sch_wdata.value = value
        await self.drive(n, sch_write=1)
        self.dut.sch_row.value = 0

    async def write_classes(self, row, value):
        """Every class mask word of a row, one window write each."""
        d = self.dut
        mask = int(d.sch_wmask.value)
        d.sch_wmask.value = 0
        d.sch_row.value = row
        d.sch_class_wdata.value = value
        for group in range(len(d.sch_class_sel)):
            d.sch_class_sel.value = 1 << group
            await self.drive(self.cycle(), sch_write=1)
        d.sch_class_sel.value = 0
        d.sch_row.value = 0
        d.sch_wmask.value = mask

    async def write_table(self, table, classes=False):
        """Rows 0 to 3 of the shadow bank from pattern `table`."""
        for r in range(4):
            await self.write_row(r, row_pattern(table, r))
            if classes:
                await self.write_classes(r, class_pattern(table, r))

    async def swap(self):
        await self.drive(self.cycle(), swap_req=1)

    def count(self, bit, first=0, last=None):
        return sum(1 for n, b in self.events if b == bit and n >= first and (last is None or n <= last))

    def starts_between(self, first, last):
        return [s for s in self.starts if first <= s[0] <= last]

    def sig(self, name):
        return int(getattr(self.dut, name).value)

    async def watch_closing(self, first, last, seen):
        """Append (cycle, row_next) of every cycle from first to last with
        closing high, read once the inputs of that cycle are driven."""
        d = self.dut
        await self.goto(first)
        for n in range(first, last + 1):
            await FallingEdge(d.clk)
            await ReadOnly()
            assert self.cycle() == n
            if int(d.closing.value):
                seen.append((n, int(d.row_next.value)))
        await self.goto(last + 1)

    def check_schedule(self, expected, label):
        first, last = expected[0][0], expected[-1][0]
        seen = self.starts_between(first, last)
        assert seen == expected, f"{label}: boundaries\n expected {expected}\n seen     {seen}"
        self.dut._log.info("%s: %d boundaries exact, first %d last %d", label, len(seen), first, last)


def row_pattern(bank, r):
    return ((bank * 0x5A5A5A5 + r * 0x1234567) ^ (r << 20)) & ((1 << 28) - 1)


def class_pattern(bank, r):
    return ((bank * 0x3C3C3C3C3 + r * 0x2468ACE13579) ^ (r << 70) ^ (bank << 90)) & ((1 << 96) - 1)


@cocotb.test()
async def first_code_rows_and_closing(dut):
    b = Bench(dut)
    dts = fix(1024.5)
    await b.setup(cts=4, k=2, dts=dts)
    await b.write_table(1)
    dut.sch_row.value = 2
    await b.drive(b.cycle(), sch_read=1)
    assert b.sig("sch_rdata") == row_pattern(1, 2), "shadow row read back"
    await b.swap()
    assert b.sig("swap_pending") == 1
    await b.goto(b.cycle() + 200)
    assert b.sig("synced") == 0 and not b.starts, "no slot before the first code"

    x = b.cycle() + 10
    await b.code(x)
    await b.goto(x + 1)
    assert b.sig("synced_ahead") == 1, "synced announced two cycles ahead"
    await b.goto(x + LEAD - 1)
    assert b.sig("synced") == 0
    await b.goto(x + LEAD)
    assert b.sig("synced") == 1 and b.sig("epoch_start") == 1
    assert b.sig("row_cur") == row_pattern(1, 0)
    assert b.sig("swap_pending") == 0

    # closing and next row around every published boundary of the epoch
    exp = schedule(x, dts, 4, epochs=2)
    for cyc, slot, _ in exp[1:5]:
        await b.goto(cyc - 3)
        assert b.sig("closing") == 0, f"closing early before {cyc}"
        await b.goto(cyc - 2)
        assert b.sig("closing") == 1 and b.sig("row_next") == row_pattern(1, slot), f"closing at {cyc - 2}"
        await b.goto(cyc - 1)
        assert b.sig("closing") == 1 and b.sig("row_next") == row_pattern(1, slot)
        assert b.sig("row_cur") == row_pattern(1, (slot - 1) % 4)
        await b.goto(cyc)
        assert b.sig("closing") == 0 and b.sig("row_cur") == row_pattern(1, slot)
        assert b.sig("slot_index") == slot
    await b.goto(exp[-1][0] + 5)
    b.check_schedule(exp, "first code, D_TS 1024.5, C_TS 4")

    # no code in the second epoch: the window closes at boundary K/2 = 1
    missed = exp[5][0]
    assert b.sig("late_flag") == 1, "late flag after a missed window"
    assert b.count(EV_LATE) == 1 and b.count(EV_LATE, missed - LEAD, missed) == 1, b.events
    assert b.count(EV_SYNC_GAINED) == 1
    assert b.count(EV_IRRELEVANT) == 0
    dut._log.info("missed window counted at published cycle %d, events %s", missed, b.events)


@cocotb.test()
async def class_masks_published(dut):
    """row_cur_class and row_next_class follow row_cur and row_next: published
    three cycles after the internal start, and two cycles ahead during
    closing, through a swap."""
    b = Bench(dut)
    dts = fix(1024)
    await b.setup(cts=4, k=2, dts=dts)
    await b.write_table(3, classes=True)
    await b.swap()
    x = b.cycle() + 10
    await b.code(x)
    # the second table goes into the new shadow bank and is swapped in for
    # the second epoch
    await b.write_table(4, classes=True)
    await b.swap()
    exp = schedule(x, dts, 4, epochs=2)
    for n, (cyc, slot, _) in enumerate(exp[1:]):
        table = 3 if n < 3 else 4
        before = 3 if n < 4 else 4
        await b.goto(cyc - 3)
        assert b.sig("row_next_class") == class_pattern(before, (slot - 1) % 4), f"row_next_class at {cyc - 3}"
        await b.goto(cyc - 2)
        assert b.sig("closing") == 1
        assert b.sig("row_next_class") == class_pattern(table, slot), f"row_next_class at {cyc - 2}"
        assert b.sig("row_next") == row_pattern(table, slot)
        await b.goto(cyc - 1)
        assert b.sig("row_next_class") == class_pattern(table, slot)
        assert b.sig("row_cur_class") == class_pattern(before, (slot - 1) % 4), f"row_cur_class at {cyc - 1}"
        await b.goto(cyc)
        assert b.sig("row_cur_class") == class_pattern(table, slot), f"row_cur_class at {cyc}"
        assert b.sig("row_cur") == row_pattern(table, slot)
    b.check_schedule(exp, "class masks through a swap")


@cocotb.test()
async def on_time_and_configuration_write(dut):
    b = Bench(dut)
    dts = fix(1024)
    await b.setup(cts=4, k=2, dts=dts)
    x = await b.first_code()
    e = 4 * 1024
    await b.code(x + e)
    await b.goto(x + 2 * e + 10)
    b.check_schedule(schedule(x, dts, 4, epochs=2), "on time in the cycle the last slot expired")
    assert len([s for s in b.starts if s[2]]) == 3, "one epoch start per epoch"
    assert b.sig("dts_current") == dts
    assert b.sig("late_flag") == 0 and b.sig("early_flag") == 0
    assert b.count(EV_IRRELEVANT) == 0 and b.count(EV_EARLY) == 0
    # the on-time code closes the window of its epoch, the following epoch gets none
    assert b.count(EV_LATE) == 0

    # a write applies from the next epoch start
    new = fix(1500.25)
    w = x + 2 * e + 100
    await b.write_dts(w, new)
    await b.goto(x + 3 * e - 10)
    assert b.sig("dts_current") == dts, "running D_TS changed before the epoch start"
    assert b.count(EV_LATE) == 1 and b.sig("late_flag") == 1
    await b.goto(x + 3 * e + 10)
    b.check_schedule(schedule(x + 2 * e, dts, 4), "epoch in which D_TS was written")
    await b.goto(x + 3 * e + (4 * new) // FRAC + 10)
    assert b.sig("dts_current") == new
    b.check_schedule(schedule(x + 3 * e, new, 4), "epoch after the write")


@cocotb.test()
async def late_early_and_watchdogs(dut):
    b = Bench(dut)
    dts = fix(1100.75)
    cts = 4
    await b.setup(cts=cts, k=4, dts=dts, tol=16)
    x = await b.first_code()
    e = (cts * dts) // FRAC

    # late by 300 in slot 0 of a timer epoch
    y = x + e + 300
    await b.code(y)
    new = dts + (300 * FRAC) // cts
    await b.goto(y + 64)
    assert b.sig("dts_current") == new, f"late: D_TS {b.sig('dts_current')} expected {new}"
    assert b.sig("late_flag") == 1 and b.sig("early_flag") == 0
    assert b.count(EV_LATE) == 1
    dut._log.info("late dt 300: D_TS %d/256 -> %d/256, late flag set", dts, new)
    dts = new
    e = (cts * dts) // FRAC

    # late by 1,500 cycles, in slot 1 of a timer epoch (still inside K/2 = 2)
    y2 = y + e + 1500
    await b.code(y2)
    await b.goto(y2 + 2 + 10)
    b.check_schedule(schedule(y, dts, cts), "epoch started by the late code")
    new = dts + (1500 * FRAC) // cts
    await b.goto(y2 + 64)
    assert b.sig("dts_current") == new
    dts = new
    e = (cts * dts) // FRAC

    # late by 10, within tolerance: both flags clear
    y3 = y2 + e + 10
    await b.code(y3)
    await b.goto(y3 + 64)
    new = dts + (10 * FRAC) // cts
    assert b.sig("dts_current") == new
    assert b.sig("late_flag") == 0 and b.sig("early_flag") == 0
    assert b.count(EV_LATE) == 2
    dts = new
    e = (cts * dts) // FRAC

    # early by 200, in the last K/2 slots
    z = y3 + e - 200
    await b.code(z)
    new = dts - (200 * FRAC) // cts
    await b.goto(z + 64)
    assert b.sig("dts_current") == new, f"early: D_TS {b.sig('dts_current')} expected {new}"
    assert b.sig("early_flag") == 1 and b.sig("late_flag") == 0
    assert b.count(EV_EARLY) == 1
    dut._log.info("early dt 200: D_TS %d/256, early flag set", new)
    dts = new
    e = (cts * dts) // FRAC

    # early by one cycle, within tolerance
    z2 = z + e - 1
    await b.code(z2)
    await b.goto(z2 + 64)
    new = dts - FRAC // cts
    assert b.sig("dts_current") == new
    assert b.sig("early_flag") == 0
    dts = new
    e = (cts * dts) // FRAC
    await b.goto(z2 + e + 20)
    b.check_schedule(schedule(z2, dts, cts), "epoch after an early code")
    assert b.count(EV_IRRELEVANT) == 0 and b.count(EV_RANGE) == 0
    assert b.count(EV_SYNC_LOST) == 0


@cocotb.test()
async def irrelevant_resync_and_jump(dut):
    b = Bench(dut)
    dts = fix(1024)
    cts = 4
    await b.setup(cts=cts, k=2, dts=dts)
    x = await b.first_code()
    await b.code(x + 1500)
    await b.code(x + 1600)
    await b.goto(x + 1700)
    assert b.count(EV_IRRELEVANT) == 2 and b.sig("synced") == 1
    assert not [s for s in b.starts if s[2] and s[0] > x + LEAD], "irrelevant code started an epoch"

    third = x + 2500
    await b.code(third)
    await b.goto(third + LEAD - 1)
    assert b.sig("synced") == 1
    await b.goto(third + LEAD)
    assert b.sig("synced") == 0 and b.sig("epoch_start") == 1
    await b.goto(third + 20_000)
    assert b.starts_between(third + LEAD + 1, third + 20_000) == [], "timer ran while unsynchronized"
    assert b.count(EV_IRRELEVANT) == 3 and b.count(EV_SYNC_LOST) == 1

    # out-of-sequence code restarts dt
    j = b.cycle() + 7
    await b.jump(j)
    r = j + 4500
    await b.code(r)
    d_new = (4500 * FRAC) // cts
    await b.goto(r + LEAD - 1)
    assert b.sig("synced") == 0, "synchronized before the code's epoch start was published"
    await b.goto(r + LEAD)
    assert b.sig("epoch_start") == 1
    rise = None
    for n in range(r + LEAD, r + 70):
        await b.goto(n)
        if b.sig("synced"):
            rise = n
            break
    assert rise is not None and rise - r <= 64, f"synced rose {rise} after code {r}"
    await b.goto(r + 64)
    assert b.sig("dts_current") == d_new, f"equation 5: {b.sig('dts_current')} expected {d_new}"
    await b.goto(r + 4500 + 10)
    b.check_schedule(schedule(r, d_new, cts), "epoch after resynchronization")
    assert b.count(EV_SYNC_GAINED) == 2
    dut._log.info("resync: dt 4500 from the jump, D_TS %d/256, synced %d cycles after the code", d_new, rise - r)


@cocotb.test()
async def resync_codes_while_dividing(dut):
    """Codes 40 and 20 cycles apart after a loss of synchronization: each is
    a resynchronizing code whose D_TS is rejected."""
    b = Bench(dut)
    cts = 2
    await b.setup(cts=cts, k=2, dts=fix(1024))
    x = await b.first_code()
    for step in (10, 512, 1014):
        await b.code(x + step)
    lost = x + 1014
    await b.goto(lost + 30)
    assert b.sig("synced") == 0 and b.count(EV_IRRELEVANT) == 3 and b.count(EV_SYNC_LOST) == 1

    # 40 cycles give 20 and 20 give 10, both below 1,014
    first = lost + 40
    second = first + 20
    await b.code(first)
    await b.code(second)
    await b.goto(second + 100)
    epochs = [s[0] for s in b.starts if s[2] and s[0] > lost + LEAD]
    assert epochs == [first + LEAD, second + LEAD], f"epoch starts {epochs}"
    assert b.count(EV_RANGE) == 2 and b.count(EV_IRRELEVANT) == 5, "two range rejections"
    assert b.sig("synced") == 0 and b.sig("dts_current") == fix(1024)

    # dt from the second rejected code
    r = second + 3000
    await b.code(r)
    await b.goto(r + 64)
    want = (3000 * FRAC) // cts
    assert b.sig("synced") == 1 and b.sig("dts_current") == want, \
        f"D_TS {b.sig('dts_current') / FRAC} expected {want / FRAC}"
    await b.goto(r + 3000 + 10)
    b.check_schedule(schedule(r, want, cts), "epoch after the resynchronization")
    assert b.count(EV_RANGE) == 2 and b.count(EV_SYNC_GAINED) == 2


async def codes_with_closing(b, table, offsets, end):
    """Swap in table `table`, send codes at x plus each offset and watch
    closing from x - 3 to x + end. Returns x and the closing cycles seen."""
    await b.setup(cts=4, k=2, dts=fix(1024))
    await b.write_table(table)
    await b.swap()
    x = b.cycle() + 5
    seen = []
    watch = cocotb.start_soon(b.watch_closing(x - 3, x + end, seen))
    for offset in offsets:
        await b.code(x + offset)
    await watch
    return x, seen


def check_closing(b, seen, table, starts, first, last):
    """Closing in the two cycles before each of `starts` and nowhere else,
    and no other start from `first` to `last`."""
    want = [(n - 2 + lag, row_pattern(table, slot)) for n, slot, _ in starts for lag in (0, 1)]
    assert seen == want, f"closing (cycle, row_next)\n expected {want}\n seen     {seen}"
    assert b.starts_between(first, last) == starts


@cocotb.test()
async def irrelevant_codes_leave_closing_low(dut):
    b = Bench(dut)
    dts = fix(1024)

    # two codes outside both windows, then the third
    x, seen = await codes_with_closing(b, 1, (0, 1324, 1724, 2124), 2124 + 1200)
    first = x + 1324
    second = x + 1724
    third = x + 2124
    starts = schedule(x, dts, 4)[:3] + [(third + LEAD, 0, True)]
    check_closing(b, seen, 1, starts, x, third + 1200)
    assert b.count(EV_IRRELEVANT, first, second + LEAD) == 2
    assert b.count(EV_IRRELEVANT) == 3 and b.count(EV_SYNC_LOST) == 1
    dut._log.info("irrelevant codes at %d and %d: closing only around the %d starts", first, second, len(starts))

    # a code in the cycle after the second is the third and starts an epoch at once
    x, seen = await codes_with_closing(b, 2, (0, 1324, 1724, 1725), 1724 + 1200)
    second = x + 1724
    starts = schedule(x, dts, 4)[:2] + [(second + 1 + LEAD, 0, True)]
    check_closing(b, seen, 2, starts, x, second + 1200)
    assert b.count(EV_IRRELEVANT) == 3 and b.count(EV_SYNC_LOST) == 1


@cocotb.test()
async def range_low(dut):
    b = Bench(dut)
    dts = fix(1024)
    await b.setup(cts=2, k=2, dts=dts)
    x = await b.first_code()

    # early code that would give 550 cycles
    y = x + 1100
    await b.code(y)
    await b.goto(y + LEAD)
    assert b.sig("epoch_start") == 1, "the rejected code's epoch restart stays"
    await b.goto(y + 64)
    assert b.sig("dts_current") == dts
    assert b.count(EV_RANGE) == 1 and b.count(EV_IRRELEVANT) == 1
    assert b.sig("synced") == 1

    # two irrelevant codes make three with the rejected one
    await b.code(y + 300)
    await b.code(y + 400)
    third = y + 400
    await b.goto(third + 4)
    assert b.sig("synced") == 0
    assert b.count(EV_IRRELEVANT) == 3 and b.count(EV_SYNC_LOST) == 1
    dut._log.info("rejected early code counted in the irrelevant run, sync lost at code %d", third)

    # resync from two codes 100 cycles apart: rejected, dt restarts from the rejected code
    r1 = third + 100
    await b.code(r1)
    await b.goto(r1 + 64)
    assert b.sig("synced") == 0 and b.count(EV_RANGE) == 2
    r2 = r1 + 2100
    await b.code(r2)
    await b.goto(r2 + 64)
    assert b.sig("synced") == 1
    assert b.sig("dts_current") == (2100 * FRAC) // 2

    # lowest applied value: dt 2,028 gives exactly 1,014 cycles, 2,027 gives 1,013.5
    await b.code(r2 + 300)
    await b.code(r2 + 400)
    third = r2 + 500
    await b.code(third)
    await b.code(third + 2027)
    await b.goto(third + 2027 + 64)
    assert b.sig("synced") == 0 and b.count(EV_RANGE) == 3, "1,013.5 cycles must be rejected"
    last = third + 2027 + 2028
    await b.code(last)
    await b.goto(last + 64)
    assert b.sig("synced") == 1 and b.sig("dts_current") == CALC_MIN
    dut._log.info("range low: 550 and 50 and 1013.5 rejected, 1050 and 1014 applied, %d range events", b.count(EV_RANGE))


@cocotb.test()
async def range_high_and_long_slot(dut):
    """The epoch counter is preloaded to skip tens of millions of idle cycles,
    which would take the simulator half an hour."""
    b = Bench(dut)
    dts = fix(42_500_000)
    await b.setup(cts=2, k=2, dts=dts)
    t_reg = dut.u_timer.t_reg
    x = await b.first_code()
    await b.goto(x + 100)
    skip = 42_500_000 - 1000
    t_reg.value = int(t_reg.value) + skip
    base = x - skip
    await b.goto(base + 42_500_000 + 20)
    assert (base + LEAD + 42_500_000, 1, False) in b.starts, "100 ms slot, first boundary"
    await b.goto(b.cycle() + 100)
    t_reg.value = int(t_reg.value) + skip
    base -= skip
    await b.goto(base + 2 * 42_500_000 + 20)
    assert [s for s in b.starts if s[2]][-1][0] == base + LEAD + 85_000_000, "100 ms epoch end"

    # late correction above the limit is rejected
    e_start = base + 85_000_000
    await b.goto(e_start + 100)
    t_reg.value = int(t_reg.value) + 900_000
    y = e_start + 900_000 + 200
    late_dt = y - e_start
    await b.code(y - 900_000)
    await b.goto(y - 900_000 + 64)
    assert (dts + late_dt * FRAC // 2) > CALC_MAX
    assert b.sig("dts_current") == dts and b.count(EV_RANGE) == 1
    dut._log.info("late dt %d gives %d/256 > limit: rejected", late_dt, dts + late_dt * FRAC // 2)

    # resync at exactly the upper limit: dt 85,850,001 rejected, 85,850,000 applied
    c1 = b.cycle() + 10
    await b.code(c1)
    await b.code(c1 + 10)
    await b.goto(c1 + 40)
    assert b.sig("synced") == 0, "not unsynchronized after three irrelevant codes"
    third = c1 + 10
    for dt, ok in [(85_850_001, False), (85_850_000, True)]:
        m = b.cycle()
        n = m + 5
        t_reg.value = dt - (n - m)
        await b.code(n)
        await b.goto(n + 64)
        assert b.sig("synced") == int(ok), f"dt {dt}"
    assert b.sig("dts_current") == CALC_MAX
    assert b.count(EV_RANGE) == 2
    dut._log.info("range high: 42,925,000.00390625 rejected, 42,925,000 applied")


@cocotb.test()
async def late_limit_exact(dut):
    """A late code whose corrected D_TS lands exactly one step above the upper
    limit, and one a cycle earlier that lands below it, with the epoch counter
    preloaded as in the long-slot test."""
    b = Bench(dut)
    cts = 2
    # (limit - D_TS + 1) x C_TS is 850,001 x 256 here, so dt x 256 meets it exactly
    dts = CALC_MAX - 108_800_127
    epoch = (cts * dts) // FRAC
    t_reg = dut.u_timer.t_reg
    for late_dt in (850_001, 850_000):
        want = dts + (late_dt * FRAC) // cts
        ok = want <= CALC_MAX
        await b.setup(cts=cts, k=2, dts=dts)
        x = await b.first_code()
        # skip to 1,000 cycles before boundary 1, then before the epoch end
        await b.goto(x + 100)
        t_reg.value = int(t_reg.value) + dts // FRAC - 1000
        await b.goto(x + 1200)
        assert [s[1] for s in b.starts if s[0] > x + LEAD] == [1], "boundary 1 after the skip"
        await b.goto(x + 1300)
        t_reg.value = int(t_reg.value) + epoch - dts // FRAC - 1000
        await b.goto(x + 2400)
        timer_epochs = [s[0] for s in b.starts if s[2] and s[0] > x + LEAD]
        assert len(timer_epochs) == 1, f"timer epoch starts {timer_epochs}"
        e_start = timer_epochs[0] - LEAD
        y = b.cycle() + 50
        t_reg.value = int(t_reg.value) + late_dt - (y - e_start)
        await b.code(y)
        await b.goto(y + 64)
        assert b.count(EV_RANGE) == (0 if ok else 1), f"dt {late_dt}: range events {b.count(EV_RANGE)}"
        assert b.sig("dts_current") == (want if ok else dts), f"dt {late_dt}: D_TS {b.sig('dts_current')}"
        assert b.sig("synced") == 1
        dut._log.info("late dt %d: %d/256 %s", late_dt, want, "applied" if ok else "rejected")


@cocotb.test()
async def ppm_step_near_limit(dut):
    """1,024-cycle slots, master period stepped by +200 ppm and then -200 ppm,
    codes jittered by up to 2 cycles either way."""
    b = Bench(dut)
    cts = 16
    await b.setup(cts=cts, k=2, dts=fix(1024), tol=16)
    rng = random.Random(7)
    nominal = cts * 1024
    periods = [nominal] * 4 + [nominal * (1 + 200e-6)] * 8 + [nominal * (1 - 200e-6)] * 8
    ideal = [float(b.cycle() + 10)]
    for p in periods:
        ideal.append(ideal[-1] + p)
    for t in ideal:
        await b.code(int(round(t)) + rng.randint(-2, 2))
    await b.goto(int(ideal[-1]) + 100)

    worst = 0
    for step, first, last in [(4, 6, 11), (12, 14, 19)]:
        for n in range(first, last + 1):
            for k in range(cts):
                want = ideal[n] + k * periods[n] / cts + LEAD
                near = [s for s in b.starts if abs(s[0] - want) <= 100]
                assert near, f"epoch {n} slot {k}: no boundary"
                for cyc, slot, _ in near:
                    err = cyc - want
                    assert slot == k, f"epoch {n} slot {k}: index {slot}"
                    assert abs(err) <= 8, f"epoch {n} slot {k}: {err:+.1f} cycles from ideal"
                    worst = max(worst, abs(err))
    assert b.count(EV_RANGE) == 0 and b.count(EV_IRRELEVANT) == 0 and b.count(EV_SYNC_LOST) == 0
    dut._log.info(
        "+-200 ppm steps: worst boundary %.2f cycles from ideal (limit 8), D_TS now %.3f cycles",
        worst,
        b.sig("dts_current") / FRAC,
    )


@cocotb.test()
async def master_mode(dut):
    b = Bench(dut)
    dts = fix(1200.5)
    await b.setup(cts=4, k=2, dts=dts)
    m = b.cycle() + 5
    await b.goto(m)
    dut.cfg_master.value = 1
    await b.goto(m + LEAD)
    assert b.sig("epoch_start") == 1 and b.sig("synced") == 1
    e = (4 * dts) // FRAC
    await b.code(m + 100)
    new = fix(1100.25)
    await b.write_dts(m + 200, new)
    await b.jump(m + 3000)
    await b.goto(m + e + (4 * new) // FRAC + 10)
    b.check_schedule(schedule(m, dts, 4) + schedule(m + e, new, 4)[1:], "master mode")
    assert b.events == [] or all(ev == EV_SYNC_GAINED for _, ev in b.events), b.events

    q = b.cycle() + 3
    await b.goto(q)
    dut.cfg_master.value = 0
    await b.goto(q + LEAD - 1)
    assert b.sig("synced") == 1
    await b.goto(q + LEAD)
    assert b.sig("synced") == 0
    await b.goto(q + 5000)
    assert b.starts_between(q + LEAD + 1, q + 5000) == [], "timer ran after leaving master mode"
    assert b.count(EV_SYNC_LOST) == 1
    f = b.cycle() + 3
    await b.code(f)
    await b.goto(f + (4 * new) // FRAC + 10)
    b.check_schedule(schedule(f, new, 4), "first code after leaving master mode")
    assert b.sig("synced") == 1


@cocotb.test()
async def slot_count_and_window_limits(dut):
    b = Bench(dut)
    dts = fix(1024)

    # C_TS 1 is taken as 2
    await b.setup(cts=1, k=0, dts=dts)
    x = await b.first_code()
    await b.goto(x + 2 * 2048 + 10)
    b.check_schedule(schedule(x, dts, 2, epochs=2), "C_TS written as 1")

    # C_TS 100 is taken as 64, K 64: slot 31 is late and slot 32 early
    await b.setup(cts=100, k=64, dts=dts)
    x = await b.first_code()
    e = 64 * 1024
    late_t = 31 * 1024 + 10
    y = x + e + late_t
    await b.code(y)
    await b.goto(y + LEAD)
    assert b.sig("epoch_start") == 1, "code in slot 31 must be late"
    d1 = dts + (late_t * FRAC) // 64
    await b.goto(y + 64)
    assert b.sig("dts_current") == d1
    b32 = (32 * d1) // FRAC
    e1 = (64 * d1) // FRAC
    await b.code(y + b32 - 1)
    await b.code(y + b32)
    await b.goto(y + b32 + LEAD - 1)
    assert b.sig("epoch_start") == 0
    await b.goto(y + b32 + LEAD)
    assert b.count(EV_IRRELEVANT, last=y + b32) == 1, "slot 31 of an epoch started by a code is irrelevant"
    assert b.sig("epoch_start") == 1, "code in slot 32 must be early"
    dt = e1 - b32
    d2 = d1 - (dt * FRAC) // 64
    await b.goto(y + b32 + 64)
    ok = CALC_MIN <= d2 <= CALC_MAX
    assert b.sig("dts_current") == (d2 if ok else d1)
    dut._log.info("C_TS 64, K 64: slot 31 late (D_TS %d/256), slot 32 early, dt %d gives %d/256 %s", d1, dt, d2,
                  "applied" if ok else "rejected")

    # K 5 with C_TS 8 is taken as 4: slots 0 and 1 late, 6 and 7 early
    await b.setup(cts=8, k=5, dts=dts)
    x = await b.first_code()
    e = 8 * 1024
    await b.code(x + e + 2 * 1024 + 5)
    await b.goto(x + e + 2 * 1024 + 10)
    assert b.count(EV_IRRELEVANT) == 1, "slot 2 outside K/2 = 2"
    y = x + 2 * e + 1024 + 5
    await b.code(y)
    await b.goto(y + LEAD)
    assert b.sig("epoch_start") == 1, "slot 1 inside K/2 = 2"
    await b.goto(y + 64)
    d1 = dts + ((1024 + 5) * FRAC) // 8
    assert b.sig("dts_current") == d1
    e1 = (8 * d1) // FRAC
    z = y + (6 * d1) // FRAC
    await b.code(z)
    await b.goto(z + LEAD)
    assert b.sig("epoch_start") == 1, "slot 6 inside the last K/2 = 2"
    await b.goto(z + 64)
    d2 = d1 - ((e1 - (z - y)) * FRAC) // 8
    ok = CALC_MIN <= d2 <= CALC_MAX
    assert b.sig("dts_current") == (d2 if ok else d1)
    assert b.count(EV_RANGE) == (0 if ok else 1)
    dut._log.info("K 5 taken as 4: slot 2 irrelevant, slot 1 late, slot 6 early (%d/256 %s)", d2,
                  "applied" if ok else "rejected")


@cocotb.test()
async def swap_rules(dut):
    b = Bench(dut)
    dts = fix(1024)
    await b.setup(cts=4, k=2, dts=dts)
    await b.write_table(1)
    await b.swap()
    x = await b.first_code()
    await b.write_table(2)
    await b.goto(x + 10)
    assert b.sig("row_cur") == row_pattern(1, 0)

    # request in the last slot: swapped at the end of that slot
    await b.drive(x + 3 * 1024 + 10, swap_req=1)
    await b.goto(x + 4096)
    assert b.sig("swap_pending") == 1
    await b.goto(x + 4096 + LEAD - 1)
    assert b.sig("row_cur") == row_pattern(1, 3) and b.sig("swap_pending") == 0
    await b.goto(x + 4096 + LEAD)
    assert b.sig("row_cur") == row_pattern(2, 0), "swap at the end of the last slot"
    await b.goto(x + 4096 + 1024 + LEAD)
    assert b.sig("row_cur") == row_pattern(2, 1)
    dut._log.info("swap requested in the last slot took effect at published cycle %d", x + 4096 + LEAD)

    # request in the cycle of an internal epoch start by the timer: next epoch
    await b.drive(x + 8192, swap_req=1)
    await b.goto(x + 8192 + LEAD)
    assert b.sig("row_cur") == row_pattern(2, 0), "swap at the epoch start of the request"
    assert b.sig("swap_pending") == 1
    await b.goto(x + 12288 + LEAD - 1)
    assert b.sig("row_cur") == row_pattern(2, 3)
    await b.goto(x + 12288 + LEAD)
    assert b.sig("row_cur") == row_pattern(1, 0), "no swap at the following epoch start"
    dut._log.info("swap requested at the internal epoch start %d took effect one epoch later", x + 8192)

    # request in the cycle of an epoch start caused by a late code
    y = x + 12288 + 100
    await b.code(y, swap_req=1)
    await b.goto(y + LEAD)
    assert b.sig("epoch_start") == 1 and b.sig("row_cur") == row_pattern(1, 0)
    assert b.sig("swap_pending") == 1
    d1 = dts + (100 * FRAC) // 4
    e1 = (4 * d1) // FRAC
    await b.goto(y + e1 + LEAD - 1)
    assert b.sig("row_cur") == row_pattern(1, 3)
    await b.goto(y + e1 + LEAD)
    assert b.sig("row_cur") == row_pattern(2, 0) and b.sig("epoch_start") == 1
    assert b.sig("swap_pending") == 0


@cocotb.test()
async def divider_results(dut):
    b = Bench(dut)
    await b.setup(cts=3, k=2, dts=fix(1024))
    x = await b.first_code()
    n = x
    for cts, dt in [(3, 3500), (15, 20_001), (64, 70_001), (7, 123_457), (2, 2_000_001)]:
        dut.cfg_cts.value = cts
        for step in (100, 200, 300):
            await b.code(n + step)
        third = n + 300
        r = third + dt
        await b.code(r)
        await b.goto(r + 64)
        want = (dt * FRAC) // cts
        got = b.sig("dts_current")
        assert b.sig("synced") == 1 and got == want, f"C_TS {cts} dt {dt}: {got} expected {want}"
        dut._log.info("divider: floor(%d x 256 / %d) = %d", dt, cts, got)
        n = r
    await b.goto(n + (2 * want) // FRAC + 10)
    b.check_schedule(schedule(n, want, 2), "epoch after the last resync")


async def synced_slave(b, dts, cts=4):
    """A first code and one late code, so the running D_TS differs from the
    configured one. Returns the published cycle of the next epoch start."""
    x = await b.first_code()
    e = (cts * dts) // FRAC
    await b.code(x + e + 40)
    corrected = dts + (40 * FRAC) // cts
    await b.goto(x + e + 200)
    assert b.sig("synced") == 1 and b.sig("dts_current") == corrected
    return x + e + 40, corrected


@cocotb.test()
async def backbone_entry_from_slave(dut):
    """Entering backbone mode drops synchronization, and the first code after it
    starts an epoch with the configured D_TS."""
    b = Bench(dut)
    dts = fix(1100.5)
    await b.setup(cts=4, k=2, dts=dts)
    start, corrected = await synced_slave(b, dts)
    assert corrected != dts

    # a code in the cycle of the change belongs to the old mode and is dropped
    q = start + 1500
    await b.goto(q)
    dut.cfg_backbone.value = 1
    await b.code(q)
    await b.goto(q + LEAD - 1)
    assert b.sig("synced") == 1
    await b.goto(q + LEAD)
    assert b.sig("synced") == 0
    await b.goto(q + 6000)
    assert b.starts_between(q + LEAD, q + 6000) == [], "timer ran after entering backbone mode"
    assert b.count(EV_SYNC_LOST) == 1 and b.count(EV_SYNC_GAINED) == 1
    assert b.sig("dts_current") == dts, "configured D_TS shown while unsynchronized"

    f = b.cycle() + 3
    await b.code(f)
    await b.goto(f + (4 * dts) // FRAC + 10)
    b.check_schedule(schedule(f, dts, 4), "first mark after entering backbone mode")
    assert b.sig("synced") == 1 and b.count(EV_SYNC_GAINED) == 2
    assert b.sig("dts_current") == dts


@cocotb.test()
async def backbone_entry_from_master(dut):
    """Master to backbone in one cycle is one loss of synchronization."""
    b = Bench(dut)
    dts = fix(1200.25)
    await b.setup(cts=4, k=2, dts=dts)
    m = b.cycle() + 5
    await b.goto(m)
    dut.cfg_master.value = 1
    await b.goto(m + LEAD)
    assert b.sig("synced") == 1 and b.sig("epoch_start") == 1

    q = m + 2000
    await b.goto(q)
    dut.cfg_master.value = 0
    dut.cfg_backbone.value = 1
    await b.goto(q + LEAD - 1)
    assert b.sig("synced") == 1
    await b.goto(q + LEAD)
    assert b.sig("synced") == 0
    await b.goto(q + 6000)
    assert b.starts_between(q + LEAD, q + 6000) == []
    assert b.count(EV_SYNC_LOST) == 1 and b.count(EV_SYNC_GAINED) == 1

    new = fix(1050.75)
    await b.write_dts(b.cycle() + 2, new)
    f = b.cycle() + 3
    await b.code(f)
    await b.goto(f + (4 * new) // FRAC + 10)
    b.check_schedule(schedule(f, new, 4), "first mark after master to backbone")
    assert b.count(EV_SYNC_GAINED) == 2 and b.count(EV_SYNC_LOST) == 1


@cocotb.test()
async def backbone_exit_to_slave(dut):
    """Leaving backbone for slave mode changes nothing, and the next code is
    judged by its window."""
    b = Bench(dut)
    dts = fix(1024.25)
    await b.setup(cts=4, k=2, dts=dts)
    dut.cfg_backbone.value = 1
    await b.goto(b.cycle() + 10)
    x = await b.first_code()
    e = (4 * dts) // FRAC
    q = x + 1500
    await b.goto(q)
    dut.cfg_backbone.value = 0
    # on time in the cycle the last slot expires
    await b.code(x + e)
    await b.goto(x + 2 * e + 10)
    b.check_schedule(schedule(x, dts, 4, epochs=2), "backbone to slave")
    assert b.sig("synced") == 1
    assert b.count(EV_SYNC_LOST) == 0 and b.count(EV_SYNC_GAINED) == 1
    assert b.count(EV_IRRELEVANT) == 0 and b.count(EV_LATE) == 0 and b.count(EV_EARLY) == 0

    # a late code in slave mode corrects D_TS as before
    await b.code(x + 2 * e + 30)
    await b.goto(x + 2 * e + 200)
    assert b.sig("dts_current") == dts + (30 * FRAC) // 4


@cocotb.test()
async def backbone_exit_to_master(dut):
    """Leaving backbone for master mode starts an epoch at once."""
    b = Bench(dut)
    dts = fix(1300.5)
    await b.setup(cts=4, k=2, dts=dts)
    dut.cfg_backbone.value = 1
    await b.goto(b.cycle() + 10)
    x = await b.first_code()
    q = x + 2500
    await b.goto(q)
    dut.cfg_backbone.value = 0
    dut.cfg_master.value = 1
    await b.goto(q + (4 * dts) // FRAC + 10)
    b.check_schedule(schedule(q, dts, 4), "backbone to master")
    assert b.sig("synced") == 1
    assert b.count(EV_SYNC_LOST) == 0 and b.count(EV_SYNC_GAINED) == 1

    # from an unsynchronized backbone engine the entry counts a gain
    r = b.cycle() + 5
    await b.goto(r)
    dut.cfg_master.value = 0
    dut.cfg_backbone.value = 1
    await b.goto(r + 100)
    assert b.sig("synced") == 0 and b.count(EV_SYNC_LOST) == 1
    dut.cfg_backbone.value = 0
    dut.cfg_master.value = 1
    await b.goto(r + 100 + LEAD + 1)
    assert b.sig("synced") == 1 and b.count(EV_SYNC_GAINED) == 2
