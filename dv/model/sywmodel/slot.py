from dataclasses import dataclass, field

from .ecc import link_classes

FRACTION = 256
SLOT_LEAD = 3
DTS_CFG_MIN = 1024 * FRACTION
DTS_CFG_MAX = 42_500_000 * FRACTION
DTS_CALC_MIN = 1014 * FRACTION
DTS_CALC_MAX = 42_925_000 * FRACTION
DIVIDE_CYCLES = 64
ROWS = 64


def clamp_dts(dts):
    return min(max(dts, DTS_CFG_MIN), DTS_CFG_MAX)


def clamp_cts(cts):
    return min(max(cts, 2), 64)


def clamp_k(k, cts):
    return min(max(k & ~1, 2), cts)


@dataclass
class SlotConfig:
    dts: int = 4250 * FRACTION
    cts: int = 16
    k: int = 2
    tol: int = 16

    @classmethod
    def from_registers(cls, dts_int, dts_frac, cts, k, tol):
        cts = clamp_cts(cts & 0x7F)
        return cls(
            dts=clamp_dts((dts_int & 0x3FFFFFF) * FRACTION + (dts_frac & 0xFF)),
            cts=cts,
            k=clamp_k(k & 0x7F, cts),
            tol=tol & 0xFFFF,
        )


@dataclass
class Epoch:
    start: int
    cause: str
    dts: int
    cts: int
    k: int
    rows: tuple
    synced: bool
    stop: int = None
    classes: tuple = ()

    def boundary(self, k):
        return self.start + k * self.dts // FRACTION

    @property
    def end(self):
        return self.boundary(self.cts)

    def slot_of(self, cycle):
        if self.stop is not None:
            cycle = min(cycle, self.stop)
        slot = (cycle - self.start) * FRACTION // self.dts
        while slot > 0 and self.boundary(slot) > cycle:
            slot -= 1
        while self.boundary(slot + 1) <= cycle:
            slot += 1
        return min(slot, self.cts - 1)


@dataclass
class SlotEngine:
    """Internal timeline of the slot engine, driven by events in cycle order.

    Every event method takes the cycle in which the event reaches the engine
    and must be called in increasing cycle order. The published timeline is
    the internal one SLOT_LEAD cycles later."""

    config: SlotConfig = field(default_factory=SlotConfig)
    master: bool = False
    scheduled: bool = True
    backbone: bool = False

    def __post_init__(self):
        self.pending = SlotConfig(**vars(self.config))
        self.dts = self.config.dts
        self.cts = self.config.cts
        self.k = self.config.k
        self.dts_written = False
        self.synced = False
        self.timer = False
        self.timer_epoch = False
        self.fresh = True
        self.irrelevant_run = 0
        self.measure_from = None
        self.window_seen = False
        self.window_fired = False
        self.early = False
        self.late = False
        self.now = 0
        self.epochs = []
        self.events = []
        self.sync_changes = []
        self.active = [0] * ROWS
        self.shadow = [0] * ROWS
        self.active_classes = [0] * ROWS
        self.shadow_classes = [0] * ROWS
        self.swap_request = None
        self.swaps = []
        if self.master:
            self._enter_master(0)

    # configuration
    def write_config(self, cycle, **values):
        self.advance(cycle)
        for name, value in values.items():
            setattr(self.pending, name, value)
        self.pending.cts = clamp_cts(self.pending.cts)
        self.pending.k = clamp_k(self.pending.k, self.pending.cts)
        self.pending.dts = clamp_dts(self.pending.dts)
        self.config.tol = self.pending.tol
        if "dts" in values:
            # a write reloads at the next epoch start even when the value
            # equals the running one, which a correction may have moved
            self.dts_written = True
            if not self.epochs:
                self.dts = self.pending.dts

    def write_row(self, row, value):
        self.shadow[row] = value

    def write_classes(self, row, classes):
        """Class bits of a shadow row, link l in bits 4l-1 to 4l-4."""
        self.shadow_classes[row] = classes

    def request_swap(self, cycle):
        self.advance(cycle)
        if self.swap_request is None:
            self.swap_request = cycle

    def set_master(self, cycle, on):
        self.advance(cycle)
        if on and not self.master:
            self.master = True
            self._enter_master(cycle)
        elif not on and self.master:
            self.master = False
            self._set_synced(cycle, False)
            self._stop(cycle)
            self.fresh = True

    def set_mode(self, cycle, mode):
        """Time mode 'slave', 'master' or 'backbone' from `cycle` on. Marks
        reach the engine through code() and jump() as slave time-codes do."""
        if mode not in ("slave", "master", "backbone"):
            raise ValueError(f"unknown time mode {mode!r}")
        self.advance(cycle)
        entering = mode == "backbone" and not self.backbone
        self.backbone = mode == "backbone"
        if mode == "master":
            self.set_master(cycle, True)
        elif self.master:
            self.set_master(cycle, False)
        elif entering:
            # slave to backbone acts as leaving master
            self._set_synced(cycle, False)
            self._stop(cycle)
            self.fresh = True

    def _enter_master(self, cycle):
        self._set_synced(cycle, True)
        self.dts = self.pending.dts
        self.dts_written = False
        self._start_epoch(cycle, "master", timer=True)

    # timeline
    @property
    def epoch(self):
        return self.epochs[-1] if self.epochs else None

    def _event(self, cycle, name):
        self.events.append((cycle, name))

    def _set_synced(self, cycle, value):
        if value != self.synced:
            self.synced = value
            self.sync_changes.append((cycle, value))
            self._event(cycle, "sync_gained" if value else "sync_lost")

    def _start_epoch(self, cycle, cause, timer):
        self.cts = self.pending.cts
        self.k = self.pending.k
        if self.dts_written:
            self.dts = self.pending.dts
            self.dts_written = False
        self.config.dts = self.pending.dts
        self.config.cts = self.cts
        self.config.k = self.k
        if self.swap_request is not None and self.swap_request < cycle:
            self.active, self.shadow = list(self.shadow), list(self.active)
            self.active_classes, self.shadow_classes = list(self.shadow_classes), list(self.active_classes)
            self.swaps.append(cycle)
            self.swap_request = None
        self.timer = True
        self.timer_epoch = timer
        self.window_seen = not timer
        self.window_fired = False
        self.epochs.append(
            Epoch(cycle, cause, self.dts, self.cts, self.k, tuple(self.active), self.synced,
                  classes=tuple(self.active_classes))
        )

    def _stop(self, cycle):
        self.timer = False
        self.measure_from = cycle
        if self.epoch is not None and self.epoch.stop is None:
            self.epoch.stop = cycle

    def advance(self, cycle):
        """Run the timer up to and including `cycle`."""
        while self.timer and self.epoch is not None:
            epoch = self.epoch
            close = epoch.boundary(epoch.k // 2)
            if (
                self.synced
                and not self.master
                and self.timer_epoch
                and not self.window_seen
                and not self.window_fired
                and close <= cycle
            ):
                self.window_fired = True
                self.late = True
                self.early = False
                self._event(close, "late")
            if epoch.end <= cycle:
                self._start_epoch(epoch.end, "timer", timer=True)
            else:
                break
        self.now = max(self.now, cycle)

    def _irrelevant(self, cycle, start=True):
        """An irrelevant code. The third of a run ends the epoch and stops the
        timer in slot 0 of a new one, unless the code already started one."""
        self._event(cycle, "irrelevant")
        self.irrelevant_run += 1
        if self.irrelevant_run >= 3 and self.synced:
            self.irrelevant_run = 0
            self._set_synced(cycle, False)
            if start:
                self._start_epoch(cycle, "lost", timer=False)
            self._stop(cycle)

    def _watchdog(self, cycle, name, dt):
        over = dt > self.config.tol
        self.early = over and name == "early"
        self.late = over and name == "late"
        if over:
            self._event(cycle, name)

    def _correct(self, cycle, name, dt, dts):
        """Watchdog and range check of a correction whose epoch has started.
        The flags and the event do not depend on the range."""
        self._watchdog(cycle, name, dt)
        if DTS_CALC_MIN <= dts <= DTS_CALC_MAX:
            self.dts = dts
            self.epoch.dts = dts
            self.irrelevant_run = 0
            return name
        self._event(cycle, "range")
        self._irrelevant(cycle, start=False)
        return "range"

    def code(self, cycle):
        """An epoch time-code reaches the engine."""
        self.advance(cycle)
        if self.master:
            return "master"

        # first code after reset or slave entry
        if self.fresh:
            self.fresh = False
            self.irrelevant_run = 0
            self.dts = self.pending.dts
            self.dts_written = False
            self._set_synced(cycle, True)
            self._start_epoch(cycle, "first", timer=False)
            return "first"

        # resynchronization
        if not self.synced:
            dt = cycle - self.measure_from
            self._start_epoch(cycle, "resync", timer=False)
            dts = dt * FRACTION // self.cts
            if dt <= 0 or not DTS_CALC_MIN <= dts <= DTS_CALC_MAX:
                self._event(cycle, "range")
                self._event(cycle, "irrelevant")
                self._stop(cycle)
                return "range"
            self.dts = dts
            self.epoch.dts = dts
            self.irrelevant_run = 0
            self._set_synced(cycle, True)
            self.epoch.synced = True
            return "resync"

        epoch = self.epoch
        t = cycle - epoch.start
        if t == 0 and self.timer_epoch and epoch.cause == "timer":
            self.window_seen = True
            self.irrelevant_run = 0
            self.early = False
            self.late = False
            return "on_time"

        # the division uses the C_TS of the epoch that the code starts
        running = self.dts
        if epoch.boundary(epoch.cts - epoch.k // 2) <= cycle < epoch.end:
            dt = epoch.end - cycle
            self._start_epoch(cycle, "early", timer=False)
            return self._correct(cycle, "early", dt, running - dt * FRACTION // self.cts)
        if self.timer_epoch and 1 <= t and cycle < epoch.boundary(epoch.k // 2):
            self.window_seen = True
            self._start_epoch(cycle, "late", timer=False)
            return self._correct(cycle, "late", t, running + t * FRACTION // self.cts)
        self._irrelevant(cycle)
        return "irrelevant"

    def jump(self, cycle):
        """An out-of-sequence time-code reaches the engine."""
        self.advance(cycle)
        if not self.synced and not self.fresh and self.measure_from is not None:
            self.measure_from = cycle

    # queries
    def epoch_at(self, cycle, published=True):
        internal = cycle - SLOT_LEAD if published else cycle
        found = None
        for epoch in reversed(self.epochs):
            if epoch.start <= internal:
                found = epoch
                break
        return found

    def slot_at(self, cycle, published=True):
        epoch = self.epoch_at(cycle, published)
        if epoch is None:
            return None
        internal = cycle - SLOT_LEAD if published else cycle
        return epoch.slot_of(internal)

    def row_at(self, cycle, published=True):
        epoch = self.epoch_at(cycle, published)
        if epoch is None:
            return 0
        return epoch.rows[self.slot_at(cycle, published)]

    def classes_at(self, cycle, published=True):
        epoch = self.epoch_at(cycle, published)
        if epoch is None or not epoch.classes:
            return 0
        return epoch.classes[self.slot_at(cycle, published)]

    def link_classes_at(self, cycle, link, published=True):
        """Class mask of a link in the row in force, bit c for class c."""
        return link_classes(self.classes_at(cycle, published), link)

    def slot_starts(self, until=None, published=True):
        """(cycle, slot, row) of every slot start up to `until`, slot 0 of
        each epoch included. Starts end where the timer stopped."""
        lead = SLOT_LEAD if published else 0
        result = []
        for index, epoch in enumerate(self.epochs):
            following = self.epochs[index + 1].start if index + 1 < len(self.epochs) else None
            for slot in range(epoch.cts):
                cycle = epoch.boundary(slot)
                if following is not None and cycle >= following:
                    break
                if epoch.stop is not None and cycle > epoch.stop:
                    break
                if until is not None and cycle + lead > until:
                    break
                result.append((cycle + lead, slot, epoch.rows[slot]))
        return result

    def boundaries(self, published=True, until=None):
        return [(cycle, slot) for cycle, slot, _ in self.slot_starts(until, published)]

    def epoch_starts(self, published=True, until=None):
        lead = SLOT_LEAD if published else 0
        return [e.start + lead for e in self.epochs if until is None or e.start + lead <= until]

    def counts(self):
        result = {}
        for _, name in self.events:
            result[name] = result.get(name, 0) + 1
        return result


def run(codes, until, config=None, master=False):
    """Drive an engine from (cycle, kind) pairs, kind 'seq' or 'jump'.

    Returns the engine, whose epochs, slot_starts(), events, sync_changes and
    dts history give the expected values of a slot engine bench."""
    engine = SlotEngine(config or SlotConfig(), master=master)
    for cycle, kind in sorted(codes):
        if kind == "seq":
            engine.code(cycle)
        else:
            engine.jump(cycle)
    engine.advance(until)
    return engine
