import random
import sys
from pathlib import Path

MODEL = Path(__file__).resolve().parents[2] / "model"
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))

import cocotb  # noqa: E402
from cocotb.clock import Clock
from cocotb.triggers import Timer, ValueChange
from cocotb.utils import get_sim_time

from sywmodel.slot import (  # noqa: E402
    DIVIDE_CYCLES,
    FRACTION,
    SLOT_LEAD,
    SlotConfig,
    SlotEngine,
    clamp_cts,
    clamp_dts,
    clamp_k,
)

PERIOD_PS = 2000
N_LINKS = 4
ROW_BITS = N_LINKS + 4
SWEEP = 64
EVENTS = ["irrelevant", "sync_lost", "sync_gained", "early", "late", "range"]

# allowance for the divider: a correction, a range decision or a
# resynchronization is visible up to this many cycles after its code
SETTLE = DIVIDE_CYCLES + 4

# C_TS and K reach the engine this many cycles after its ports
CONFIG_DELAY = 2


def fix(cycles):
    return int(round(cycles * FRACTION))


class SlotUnit:
    """syw_slot driven cycle by cycle and watched through value changes.

    Cycle c is the cycle whose inputs are sampled by rising edge c. An input
    for cycle c is driven half a period before that edge, and an output that
    changes at edge c-1 is recorded as the value of cycle c."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.clear()

    def clear(self):
        self.slot_starts = []
        self.epoch_starts = []
        self.closings = []
        self.synced = []
        self.events = {}
        self.swap_falls = []

    def now(self):
        return int(get_sim_time(unit="ps")) // PERIOD_PS

    async def goto(self, cycle):
        """Move to the middle of the cycle before `cycle`, where the inputs of
        `cycle` are driven."""
        target = (cycle - 1) * PERIOD_PS + PERIOD_PS // 2
        now = int(get_sim_time(unit="ps"))
        assert target >= now, f"cycle {cycle} is past"
        if target > now:
            await Timer(target - now, unit="ps")

    def output_cycle(self):
        return int(get_sim_time(unit="ps")) // PERIOD_PS + 1

    async def start(self):
        d = self.dut
        for name in ("cfg_master", "cfg_dts_write", "tc_seq", "tc_jump", "sch_read", "sch_write",
                     "sch_row", "sch_wdata", "sch_class_sel", "sch_class_wdata", "swap_req",
                     "scrub_step", "inj_arm", "inj_double", "inj_bit_a", "inj_bit_b"):
            getattr(d, name).value = 0
        d.sch_wmask.value = (1 << ROW_BITS) - 1
        d.rst_n.value = 0
        d.cfg_dts.value = fix(4250)
        d.cfg_cts.value = 16
        d.cfg_k.value = 2
        d.cfg_tol.value = 16
        # every test starts its own clock, edges stay on multiples of the period
        now = int(get_sim_time(unit="ps"))
        if now % PERIOD_PS:
            await Timer(PERIOD_PS - now % PERIOD_PS, unit="ps")
        cocotb.start_soon(Clock(d.clk, PERIOD_PS, unit="ps", impl="gpi").start())
        for coroutine in (self._pulses(), self._closing(), self._synced(), self._events(),
                          self._swap()):
            cocotb.start_soon(coroutine)

    async def reset(self, config, master=False):
        d = self.dut
        d.rst_n.value = 0
        d.cfg_master.value = 0
        d.cfg_backbone.value = 0
        d.cfg_dts.value = config.dts
        d.cfg_cts.value = config.cts
        d.cfg_k.value = config.k
        d.cfg_tol.value = config.tol
        await self.goto(self.now() + 4)
        await self.goto(self.now() + 4)
        d.rst_n.value = 1
        release = self.now() + 1
        self.clear()
        return release

    # monitors
    async def _pulses(self):
        d = self.dut
        while True:
            await ValueChange(d.slot_start)
            # sample in mid-cycle, so that a start held for two cycles counts twice
            await Timer(PERIOD_PS // 2, unit="ps")
            while int(d.slot_start.value):
                self.slot_starts.append(
                    (self.output_cycle(), int(d.slot_index.value), int(d.row_cur.value),
                     int(d.epoch_start.value))
                )
                if int(d.epoch_start.value):
                    self.epoch_starts.append(self.output_cycle())
                await Timer(PERIOD_PS, unit="ps")

    async def _closing(self):
        d = self.dut
        while True:
            await ValueChange(d.closing)
            # read late in the cycle, as a user of the flags would, and record
            # every cycle in which closing is high
            phase = int(get_sim_time(unit="ps")) % PERIOD_PS
            settle = (PERIOD_PS * 3) // 4
            if (settle - phase) % PERIOD_PS:
                await Timer((settle - phase) % PERIOD_PS, unit="ps")
            while int(d.closing.value):
                self.closings.append((self.output_cycle(), int(d.row_next.value)))
                await Timer(PERIOD_PS, unit="ps")

    async def _synced(self):
        d = self.dut
        last = None
        while True:
            await ValueChange(d.synced)
            value = d.synced.value
            if not value.is_resolvable:
                continue
            value = int(value)
            if value != last:
                self.synced.append((self.output_cycle(), value))
                last = value

    async def _events(self):
        d = self.dut
        while True:
            await ValueChange(d.evt)
            # sample in mid-cycle, so that a pulse held for two cycles counts twice
            await Timer(PERIOD_PS // 2, unit="ps")
            while True:
                value = d.evt.value
                if not value.is_resolvable or int(value) == 0:
                    break
                self.events[self.output_cycle()] = int(value)
                await Timer(PERIOD_PS, unit="ps")

    async def _swap(self):
        d = self.dut
        while True:
            await ValueChange(d.swap_pending)
            value = d.swap_pending.value
            if value.is_resolvable and int(value) == 0:
                self.swap_falls.append(self.output_cycle())

    def event_list(self):
        result = []
        for cycle, value in sorted(self.events.items()):
            for bit, name in enumerate(EVENTS):
                if value >> bit & 1:
                    result.append((cycle, name))
        return result

    # stimulus
    async def drive(self, model, steps):
        """Apply (cycle, kind, value) steps in cycle order, to the unit and to
        the model in the same cycle."""
        d = self.dut
        pulses = []
        # the engine takes a delayed write ahead of a code in the same cycle
        delayed = [(c + CONFIG_DELAY, "model_" + k, v) for c, k, v in steps if k in ("cts", "k")]
        for cycle, kind, value in sorted(steps + delayed, key=lambda s: (s[0], not s[1].startswith("model_"))):
            if pulses and cycle > pulses_cycle:
                await self.goto(pulses_cycle + 1)
                for name in pulses:
                    getattr(d, name).value = 0
                pulses = []
            await self.goto(cycle)
            pulses_cycle = cycle
            if kind == "seq":
                d.tc_seq.value = 1
                pulses.append("tc_seq")
                model.code(cycle)
            elif kind == "jump":
                d.tc_jump.value = 1
                pulses.append("tc_jump")
                model.jump(cycle)
            elif kind == "dts":
                d.cfg_dts.value = value
                d.cfg_dts_write.value = 1
                pulses.append("cfg_dts_write")
                model.write_config(cycle, dts=value)
            elif kind == "cts":
                d.cfg_cts.value = value
            elif kind == "k":
                d.cfg_k.value = value
            elif kind == "model_cts":
                model.write_config(cycle, cts=value)
            elif kind == "model_k":
                model.write_config(cycle, k=value)
            elif kind == "tol":
                d.cfg_tol.value = value
                model.write_config(cycle, tol=value)
            elif kind == "master":
                d.cfg_master.value = value
                model.set_master(cycle, bool(value))
            elif kind == "row":
                row, data = value
                d.sch_row.value = row
                d.sch_wdata.value = data
                d.sch_write.value = 1
                pulses.append("sch_write")
                model.write_row(row, data)
            elif kind == "swap":
                d.swap_req.value = 1
                pulses.append("swap_req")
                model.request_swap(cycle)
            elif kind == "probe":
                value(self, model, cycle)
            else:
                raise ValueError(kind)
        if pulses:
            await self.goto(pulses_cycle + 1)
            for name in pulses:
                getattr(d, name).value = 0


class Case:
    """One scenario: a reset, steps, and the comparison with the model."""

    def __init__(self, unit, name, config, lead=20):
        self.unit = unit
        self.name = name
        self.config = config
        self.lead = lead
        self.errors = []
        self.dts_checks = []
        self.flag_checks = []

    async def run(self, build, until):
        """`build(base)` returns the steps of the case, relative cycles already
        added to `base`. `until` is relative to base as well."""
        unit = self.unit
        release = await unit.reset(self.config)
        base = release + self.lead
        model = SlotEngine(SlotConfig(**vars(self.config)))
        steps = build(base)
        # the unit loads its configured D_TS from a write, like the CSR gives it
        steps.append((release + 2, "dts", self.config.dts))
        self.model = model
        await unit.drive(model, steps)
        end = base + until
        await unit.goto(end + 1)
        model.advance(end - SLOT_LEAD)
        self.compare(model, release, end)
        return model

    def probe_dts(self, unit, model, cycle):
        self.dts_checks.append((cycle, model.dts, int(unit.dut.dts_current.value)))

    def probe_flags(self, unit, model, cycle):
        model.advance(cycle)
        seen = (int(unit.dut.early_flag.value), int(unit.dut.late_flag.value))
        self.flag_checks.append((cycle, (int(model.early), int(model.late)), seen))

    def compare(self, model, release, end):
        unit = self.unit
        errors = self.errors
        want = model.slot_starts(end)
        seen = [(c, s, r) for c, s, r, _ in unit.slot_starts if c <= end]
        want_short = [(c, s) for c, s, _ in want]
        seen_short = [(c, s) for c, s, _ in seen]
        if want_short != seen_short:
            missing = [b for b in want_short if b not in seen_short]
            extra = [b for b in seen_short if b not in want_short]
            errors.append(
                f"{self.name}: slot starts differ, {len(seen_short)} seen, {len(want_short)} "
                f"expected, missing {missing[:4]}, unexpected {extra[:4]}"
            )
        else:
            rows = [(c, s, r, w) for (c, s, r), (_, _, w) in zip(seen, want) if r != w]
            if rows:
                errors.append(f"{self.name}: row_cur at slot start (cycle, slot, seen, want) {rows[:4]}")
        epochs = model.epoch_starts(until=end)
        seen_epochs = [c for c in unit.epoch_starts if c <= end]
        if epochs != seen_epochs:
            errors.append(f"{self.name}: epoch starts {seen_epochs[:8]}, expected {epochs[:8]}")

        # closing: high in the two cycles before every start, and row_next the
        # row in force two cycles later
        def row_in_force(cycle):
            return [r for c, _, r in want if c <= cycle][-1]

        high = sorted({c - k for c, _, _ in want for k in (1, 2)})
        expected_closing = [(x, row_in_force(x + 2)) for x in high if x <= end - 2]
        seen_closing = [x for x in unit.closings if x[0] <= end - 2]
        if expected_closing != seen_closing:
            extra = [x for x in seen_closing if x not in expected_closing]
            missing = [x for x in expected_closing if x not in seen_closing]
            errors.append(
                f"{self.name}: closing cycles (cycle, row_next) unexpected {extra[:4]}, "
                f"missing {missing[:4]}"
            )

        # synchronization, published SLOT_LEAD after the cause, the divider
        # may delay a gain
        want_sync = [(c + SLOT_LEAD, v) for c, v in model.sync_changes]
        seen_sync = [(c, v) for c, v in unit.synced if c > release + 1 and c <= end]
        if [v for _, v in want_sync] != [v for _, v in seen_sync]:
            errors.append(f"{self.name}: synced changes {seen_sync}, expected {want_sync}")
        else:
            for (wc, v), (sc, _) in zip(want_sync, seen_sync):
                late = sc - wc
                if not 0 <= late <= (SETTLE if v else SETTLE):
                    errors.append(f"{self.name}: synced to {v} at {sc}, expected at {wc} to {wc + SETTLE}")
            if seen_sync:
                unit.log.info(
                    f"{self.name}: synced changes (cycle, value, delay after code + lead) "
                    f"{[(sc, v, sc - wc) for (wc, v), (sc, _) in zip(want_sync, seen_sync)]}"
                )

        # events: same names, each within the divider allowance of the model
        want_events = [(c, n) for c, n in model.events if c <= end - SETTLE]
        seen_events = [(c, n) for c, n in unit.event_list() if c > release + 1]
        pool = list(seen_events)
        delays = []
        for cycle, name in want_events:
            match = next((x for x in pool if x[1] == name and cycle <= x[0] <= cycle + SETTLE), None)
            if match is None:
                errors.append(f"{self.name}: event {name} of cycle {cycle} not seen")
            else:
                pool.remove(match)
                delays.append(match[0] - cycle)
        for cycle, name in pool:
            if cycle <= end - SETTLE:
                errors.append(f"{self.name}: unexpected event {name} at {cycle}")
        if delays:
            unit.log.info(f"{self.name}: {len(delays)} events, delay after the model {min(delays)} to {max(delays)}")

        for cycle, want, seen in self.dts_checks:
            if want != seen:
                errors.append(
                    f"{self.name}: D_TS at {cycle} is {seen / FRACTION:.4f} cycles, "
                    f"expected {want / FRACTION:.4f}"
                )
        for cycle, want, seen in self.flag_checks:
            if want != seen:
                errors.append(f"{self.name}: early, late flags at {cycle} {seen}, expected {want}")
        unit.log.info(
            f"{self.name}: {len(seen_short)} slot starts, {len(seen_epochs)} epoch starts, "
            f"{len(want_events)} events, {len(self.dts_checks)} D_TS checks, {len(errors)} errors"
        )


def dts_probe(case):
    return lambda unit, model, cycle: case.probe_dts(unit, model, cycle)


def flag_probe(case):
    return lambda unit, model, cycle: case.probe_flags(unit, model, cycle)


def finish(unit, errors):
    for error in errors:
        unit.log.error(error)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


async def new_unit(dut):
    unit = SlotUnit(dut)
    await unit.start()
    return unit


def cfg(dts_cycles=1024, cts=4, k=2, tol=16):
    cts = clamp_cts(cts)
    return SlotConfig(dts=clamp_dts(fix(dts_cycles)), cts=cts, k=clamp_k(k, cts), tol=tol)


def aimed_codes(config, offsets):
    """Relative code cycles, each `offset` cycles after the end of the epoch
    that the engine is running (negative: early)."""
    engine = SlotEngine(SlotConfig(**vars(config)))
    cycles = [0]
    engine.code(0)
    for offset in offsets:
        cycle = engine.epoch.end + offset
        engine.code(cycle)
        cycles.append(cycle)
    return cycles


@cocotb.test()
async def test_time_code_cases(dut):
    """Every time-code case of the slave, with watchdog flags and D_TS."""
    unit = await new_unit(dut)
    errors = []
    config = cfg(1024, cts=4, k=2, tol=16)
    epoch = 4 * 1024
    case = Case(unit, "time-code cases", config)
    probe = dts_probe(case)
    flags = flag_probe(case)

    def build(base):
        t = base
        steps = [(t, "seq", None)]
        t += epoch
        steps.append((t, "seq", None))  # on time
        steps += [(t + SETTLE, "probe", probe), (t + SETTLE, "probe", flags)]
        t += epoch - 10
        steps.append((t, "seq", None))  # early by 10, inside tolerance
        steps += [(t + SETTLE, "probe", probe), (t + SETTLE, "probe", flags)]
        t += epoch - 10 + 40
        steps.append((t, "seq", None))  # late by 40 after an early restart
        steps += [(t + SETTLE, "probe", probe), (t + SETTLE, "probe", flags)]
        return steps

    await case.run(build, 6 * epoch)
    errors += case.errors

    # early and late beyond the tolerance, then irrelevant codes and loss
    case = Case(unit, "early, late, irrelevant", config)
    probe = dts_probe(case)
    flags = flag_probe(case)

    def build(base):
        steps = [(base, "seq", None)]
        m = unit_model_end(base, config)
        # early by 300 cycles: the last slot starts at 3 x 1024
        steps.append((m - 300, "seq", None))
        steps += [(m - 300 + SETTLE, "probe", probe), (m - 300 + SETTLE, "probe", flags)]
        return steps

    await case.run(build, 4 * epoch)
    errors += case.errors
    errors += await irrelevant_cases(unit, config)
    finish(unit, errors)


def unit_model_end(start, config):
    return start + config.cts * config.dts // FRACTION


async def run_codes(unit, name, config, codes, until, extra=(), lead=20):
    """Epoch codes at relative cycles, D_TS and flags checked after each one."""
    case = Case(unit, name, config, lead=lead)
    probe = dts_probe(case)
    flags = flag_probe(case)

    def build(base):
        steps = []
        for n, item in enumerate(codes):
            kind, cycle = item if isinstance(item, tuple) else ("seq", item)
            steps.append((base + cycle, kind, None))
            following = codes[n + 1] if n + 1 < len(codes) else None
            next_cycle = following[1] if isinstance(following, tuple) else following
            if next_cycle is None or next_cycle - cycle > SETTLE + 2:
                steps.append((base + cycle + SETTLE, "probe", probe))
                steps.append((base + cycle + SETTLE, "probe", flags))
        for cycle, kind, value in extra:
            steps.append((base + cycle, kind, value))
        return steps

    await case.run(build, until)
    return case.errors


async def irrelevant_cases(unit, config):
    errors = []
    d = config.dts // FRACTION
    epoch = config.cts * d
    # late by 200 (window is slot 0), then a code in slot 1 and 2 (irrelevant)
    codes = [0, epoch + 200, epoch + 200 + d + 100, epoch + 200 + 2 * d + 50]
    errors += await run_codes(unit, "late then two irrelevant", config, codes, 3 * epoch)

    # three irrelevant codes: loss, then an out-of-sequence code restarts dt,
    # then the resynchronizing code gives D_TS = dt / C_TS
    lost = d + 300
    codes = [0, lost, lost + 400, lost + 800, ("jump", lost + 2000), lost + 2000 + 4 * 1100]
    errors += await run_codes(unit, "loss and resynchronization", config, codes,
                              lost + 2000 + 4 * 1100 + 3 * 4 * 1100)

    # rejected resynchronization: two codes a few cycles apart after a loss
    codes = [0, lost, lost + 400, lost + 800, lost + 805, lost + 805 + 4 * 1200]
    errors += await run_codes(unit, "rejected resynchronization", config, codes,
                              lost + 805 + 4 * 1200 + 2 * 4 * 1200)

    # missed window: nothing arrives in an epoch started by the timer
    codes = [0, epoch]
    errors += await run_codes(unit, "missed window", config, codes, 4 * epoch)
    return errors


@cocotb.test()
async def test_slots_per_epoch_and_window(dut):
    """C_TS at 2 and 64, K at 2 and at C_TS, with early and late codes."""
    unit = await new_unit(dut)
    errors = []
    rng = random.Random(7)
    for cts, k in [(2, 2), (64, 2), (64, 64), (7, 6), (3, 2)]:
        config = cfg(1024, cts=cts, k=k, tol=8)
        d = 1024
        epoch = cts * d
        # alternately early and late by up to most of the window
        window = (k // 2) * 1000
        offsets = [rng.randint(1, window) * (1 if n % 2 else -1) for n in range(6)]
        offsets += [0, window, -window]
        codes = aimed_codes(config, offsets)
        errors += await run_codes(unit, f"C_TS {cts} K {k}", config, codes, codes[-1] + 2 * epoch)
        # a code just outside the window is irrelevant
        if k < cts:
            codes = [0, epoch + (k // 2) * d + 5, 2 * epoch - (k // 2) * d - 5]
            errors += await run_codes(unit, f"C_TS {cts} K {k} outside", config, codes, 3 * epoch)
    finish(unit, errors)


@cocotb.test()
async def test_divider(dut):
    """Corrections of random size for several C_TS, against floor(dt x 256 / C_TS)."""
    unit = await new_unit(dut)
    errors = []
    rng = random.Random(11)
    for cts in (2, 3, 5, 13, 64):
        config = cfg(1024 + rng.randrange(0, 200) + rng.random(), cts=cts, k=2, tol=0)
        d = config.dts / FRACTION
        offsets = [rng.randint(1, 1000) * rng.choice((1, -1)) for _ in range(5)]
        codes = aimed_codes(config, offsets)
        errors += await run_codes(unit, f"divider C_TS {cts}", config, codes, codes[-1] + int(2 * cts * d))
    finish(unit, errors)


@cocotb.test()
async def test_range(dut):
    """Computed D_TS out of range is not applied and counted."""
    unit = await new_unit(dut)
    errors = []
    # early by 700 at C_TS 64: 1024 - 700/64 = 1013.06 is below the limit
    config = cfg(1024, cts=64, k=2, tol=16)
    epoch = 64 * 1024
    codes = [0, epoch - 700, 2 * epoch - 700 + 10]
    errors += await run_codes(unit, "early correction below the limit", config, codes, 3 * epoch)
    # early by 600 is applied: 1024 - 600/64 = 1014.625
    codes = [0, epoch - 600]
    errors += await run_codes(unit, "early correction at the limit", config, codes, 2 * epoch)
    # three rejected corrections make the engine lose synchronization
    config = cfg(1024, cts=2, k=2, tol=16)
    codes = [0, 2048 - 900, 2048 - 900 + 2048 - 900, 3 * (2048 - 900)]
    errors += await run_codes(unit, "three rejected corrections", config, codes, 6 * 2048)
    finish(unit, errors)


@cocotb.test()
async def test_long_slot(dut):
    """A long slot followed through a late and an early correction.

    The upper range limit is not reached here: a computed D_TS above
    42,925,000 cycles needs more than 85,850,000 cycles between two codes,
    about ten minutes of simulation."""
    unit = await new_unit(dut)
    errors = []
    d = 300_000
    config = cfg(d + 0.5, cts=2, k=2, tol=64)
    epoch = 2 * d
    codes = [0, epoch + 1000, 2 * epoch + 1000 - 700]
    errors += await run_codes(unit, "long slot", config, codes, 3 * epoch + 2000)
    finish(unit, errors)


@cocotb.test()
async def test_master_and_tables(dut):
    """Master mode, configuration writes, schedule rows and swaps."""
    unit = await new_unit(dut)
    errors = []
    config = cfg(1024, cts=4, k=2)
    # rows are written once the initialization sweep is done
    case = Case(unit, "master and tables", config, lead=SWEEP + 6)
    rows = [(r, (r * 37 + 5) & ((1 << ROW_BITS) - 1)) for r in range(64)]
    second = [(r, (r * 11 + 3) & ((1 << ROW_BITS) - 1)) for r in range(64)]

    def build(base):
        steps = [(base + n, "row", row) for n, row in enumerate(rows)]
        t = base + 80
        steps.append((t, "swap", None))
        steps.append((t + 10, "master", 1))
        epoch = 4 * 1024
        # write the second table, swap in the last slot of the second epoch
        steps += [(t + 100 + n, "row", row) for n, row in enumerate(second)]
        start = t + 10
        steps.append((start + 2 * epoch - 500, "swap", None))
        # D_TS, C_TS and K written mid-epoch apply from the next epoch start
        steps.append((start + 3 * epoch + 100, "dts", fix(1500.25)))
        steps.append((start + 3 * epoch + 110, "cts", 6))
        steps.append((start + 3 * epoch + 120, "k", 4))
        # a swap requested in the cycle of an internal epoch start waits
        steps.append((start + 4 * epoch, "swap", None))
        # the same D_TS written again still reloads after a leave and rejoin
        steps.append((start + 4 * epoch + 6 * 1500 + 300, "master", 0))
        steps.append((start + 4 * epoch + 6 * 1500 + 800, "seq", None))
        return steps

    await case.run(build, 80 + 10 + 4 * 4096 + 3 * 6 * 1500)
    errors += case.errors
    unit.log.info(f"swaps at internal cycles {case.model.swaps}, swap_pending fell at {unit.swap_falls}")
    for s in case.model.swaps:
        if not any(s <= f <= s + 1 for f in unit.swap_falls):
            errors.append(f"swap at internal epoch start {s}: swap_pending fell at {unit.swap_falls}")
    finish(unit, errors)


async def division_case(unit, name, config, items, probes, until):
    """Codes (kind, cycle), D_TS writes ("dts", cycle, value) and D_TS probes,
    all relative, with every result compared with the model."""
    case = Case(unit, name, config)
    probe = dts_probe(case)

    def build(base):
        steps = []
        for item in items:
            value = item[2] if len(item) > 2 else None
            steps.append((base + item[1], item[0], value))
        steps += [(base + cycle, "probe", probe) for cycle in probes]
        return steps

    await case.run(build, until)
    return case.errors


def lost_at_1014():
    """A first code and three irrelevant codes 502 cycles apart at C_TS 2 and
    1,024-cycle slots: the engine is unsynchronized from cycle 1,014."""
    return [("seq", 0), ("seq", 10), ("seq", 512), ("seq", 1014)]


@cocotb.test()
async def test_codes_during_division(dut):
    """Codes that reach the engine while the division of an earlier code runs."""
    unit = await new_unit(dut)
    errors = []
    slots = cfg(1024, cts=2, k=2, tol=16)
    longer = cfg(1100, cts=2, k=2, tol=16)

    # rejected resynchronizations 40 and 20 cycles apart, then one 3,000 later
    items = lost_at_1014() + [("seq", 1054), ("seq", 1074), ("seq", 4074)]
    errors += await division_case(unit, "two rejected resynchronizations", slots, items,
                                  [1200, 4074 + SETTLE], 4074 + 3 * 3000)

    # rejected resynchronizations in consecutive cycles, each starting an epoch
    items = lost_at_1014() + [("seq", 1054), ("seq", 1055), ("seq", 1056), ("seq", 4056)]
    errors += await division_case(unit, "rejected resynchronizations in consecutive cycles", slots,
                                  items, [1200, 4056 + SETTLE], 4056 + 3 * 3000)

    # a jump while a rejected resynchronization divides restarts dt
    items = lost_at_1014() + [("seq", 1054), ("jump", 1064), ("seq", 4064)]
    errors += await division_case(unit, "jump after a rejected resynchronization", slots, items,
                                  [4064 + SETTLE], 4064 + 3 * 3000)

    # a jump while an accepted resynchronization divides changes nothing
    items = lost_at_1014() + [("seq", 4014), ("jump", 4024)]
    errors += await division_case(unit, "jump after an accepted resynchronization", slots, items,
                                  [4014 + SETTLE], 4014 + 3 * 3000)

    # irrelevant codes while an accepted resynchronization divides, the third
    # loses synchronization, the next is a rejected resynchronization
    items = lost_at_1014() + [("seq", 4014), ("seq", 4024), ("seq", 4034), ("seq", 4044),
                              ("seq", 4054), ("seq", 6554)]
    errors += await division_case(unit, "loss and resynchronization while dividing", slots, items,
                                  [4014 + SETTLE + 10, 6554 + SETTLE], 6554 + 3 * 2500)

    # the third irrelevant code in each cycle around the one in which the value lands
    for offset in range(38, 47):
        third = 4014 + offset
        items = lost_at_1014() + [("seq", 4014), ("seq", third - 2), ("seq", third - 1),
                                  ("seq", third), ("seq", third + 2500)]
        errors += await division_case(unit, f"third irrelevant code {offset} after a resynchronization",
                                      slots, items, [4014 + SETTLE + 10, third + 2500 + SETTLE],
                                      third + 2500 + 3 * 2500)

    # a D_TS written before the third takes over at its epoch start
    for third in (4035, 4056):
        items = lost_at_1014() + [("seq", 4014), ("dts", 4020, fix(1300)), ("seq", third - 10),
                                  ("seq", third - 5), ("seq", third)]
        errors += await division_case(unit, f"D_TS written, third irrelevant code at {third}", slots,
                                      items, [4014 + SETTLE + 10], third + 3 * 2048)

    # an irrelevant code while an accepted early correction divides
    items = [("seq", 0), ("seq", 2150), ("seq", 2160)]
    errors += await division_case(unit, "irrelevant code after an early correction", longer, items,
                                  [2150 + SETTLE], 2150 + 3 * 2150)

    # an irrelevant code while an accepted late correction divides
    items = [("seq", 0), ("seq", 2048 + 40), ("seq", 2048 + 50)]
    errors += await division_case(unit, "irrelevant code after a late correction", slots, items,
                                  [2088 + SETTLE], 2088 + 3 * 2100)

    # three irrelevant codes while an accepted early correction divides
    items = [("seq", 0), ("seq", 2150), ("seq", 2155), ("seq", 2160), ("seq", 2165), ("seq", 4565)]
    errors += await division_case(unit, "loss while an early correction divides", longer, items,
                                  [2150 + SETTLE, 4565 + SETTLE], 4565 + 3 * 2400)

    # a rejected early correction as the third of a run, then a code 20 cycles later
    items = [("seq", 0), ("seq", 100), ("seq", 200), ("seq", 1348), ("seq", 1368), ("seq", 3868)]
    errors += await division_case(unit, "rejected correction as the third", slots, items,
                                  [1348 + SETTLE, 3868 + SETTLE], 3868 + 3 * 2500)

    # a rejected early correction as the second of a run, the next code is the third
    items = [("seq", 0), ("seq", 100), ("seq", 1348), ("seq", 1368), ("seq", 3868)]
    errors += await division_case(unit, "code after a rejected correction", slots, items,
                                  [1348 + SETTLE, 3868 + SETTLE], 3868 + 3 * 2500)
    finish(unit, errors)


@cocotb.test()
async def test_writes_next_to_codes(dut):
    """Late codes just after a timer epoch start that took a written D_TS, and
    C_TS written in the cycles around a code that divides."""
    unit = await new_unit(dut)
    errors = []
    slots = cfg(1024, cts=2, k=2, tol=16)
    for t in (1, 2, 3):
        items = [("seq", 0), ("dts", 500, fix(1100.25)), ("seq", 2048 + t)]
        errors += await division_case(unit, f"late code at t = {t} after a D_TS write", slots, items,
                                      [2048 + t + SETTLE], 2048 + t + 3 * 2200)
    for lead in range(-1, 4):
        items = lost_at_1014() + [("cts", 4014 - lead, 5), ("seq", 4014)]
        errors += await division_case(unit, f"C_TS written {lead} cycles before a resynchronization",
                                      slots, items, [4014 + SETTLE], 4014 + 3 * 5 * 600)
    for lead in range(-1, 4):
        code = 2048 - 10
        items = [("seq", 0), ("cts", code - lead, 3), ("seq", code)]
        errors += await division_case(unit, f"C_TS written {lead} cycles before an early code",
                                      slots, items, [code + SETTLE], code + 3 * 3 * 1024)
    finish(unit, errors)


@cocotb.test()
async def test_early_limit_exact(dut):
    """Early codes whose corrected D_TS lands exactly one step below the lower
    limit and exactly on it."""
    unit = await new_unit(dut)
    errors = []
    # (D_TS - limit + 1) x C_TS is 21 x 256 at C_TS 2, so dt = 21 meets it exactly
    slots = SlotConfig(dts=1014 * FRACTION - 1 + 128 * 21, cts=2, k=2, tol=16)
    end = 2 * slots.dts // FRACTION
    for dt in (21, 20):
        items = [("seq", 0), ("seq", end - dt)]
        errors += await division_case(unit, f"early code {dt} cycles before the end", slots, items,
                                      [end - dt + SETTLE], end - dt + 3 * end)
    finish(unit, errors)
