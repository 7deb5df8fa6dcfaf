from sywmodel.slot import (
    DTS_CALC_MAX,
    DTS_CALC_MIN,
    FRACTION,
    SLOT_LEAD,
    SlotEngine,
)


class SpecSlotEngine(SlotEngine):
    """The reference slot engine with the time-code rules that it leaves out.

    The base model does not start an epoch at the third irrelevant code or at
    a rejected resynchronization, keeps the other watchdog flag when a code
    sets one, sets no flag for a rejected correction, ignores a D_TS write of
    the value already configured, and counts no synchronization event when
    master mode is entered or left. Those rules are taken from the interface
    specification here (the last one is a rule of this testbench: every change
    of synced counts), and the timer stops are kept so that boundaries end
    where the engine stopped."""

    def __post_init__(self):
        self.stops = []
        self.dts_written = False
        super().__post_init__()

    # configuration
    def write_config(self, cycle, **values):
        super().write_config(cycle, **values)
        if "dts" in values:
            self.dts_written = True

    def set_master(self, cycle, on):
        was = self.master
        synced = self.synced
        super().set_master(cycle, on)
        if was and not on:
            self.stops.append(cycle)
        if self.synced != synced:
            # every change of synced counts, master mode included
            self._event(cycle, "sync_gained" if self.synced else "sync_lost")

    def _start_epoch(self, cycle, cause, timer):
        if self.dts_written:
            # a written value applies even when it equals the running one
            self.config.dts = None
            self.dts_written = False
        super()._start_epoch(cycle, cause, timer)

    # timeline
    def advance(self, cycle):
        while self.timer and self.epoch is not None:
            epoch = self.epoch
            close = epoch.boundary(self.k // 2)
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

    def _stop(self, cycle):
        self.timer = False
        self.stops.append(cycle)
        self.measure_from = cycle

    def _irrelevant(self, cycle, start=False):
        self._event(cycle, "irrelevant")
        self.irrelevant_run += 1
        if self.irrelevant_run >= 3 and self.synced:
            self.irrelevant_run = 0
            self._set_synced(cycle, False)
            self._event(cycle, "sync_lost")
            if start:
                self._start_epoch(cycle, "lost", timer=False)
            self._stop(cycle)

    def _watchdog(self, cycle, name, dt):
        over = dt > self.config.tol
        self.early = over and name == "early"
        self.late = over and name == "late"
        if over:
            self._event(cycle, name)

    def _correct(self, cycle, name, dt, new):
        self._watchdog(cycle, name, dt)
        if DTS_CALC_MIN <= new <= DTS_CALC_MAX:
            self.dts = new
            self.epoch.dts = new
            self.irrelevant_run = 0
            return name
        self._event(cycle, "range")
        self._irrelevant(cycle)
        return "range"

    def code(self, cycle):
        self.advance(cycle)
        if self.master:
            return "master"
        if self.fresh:
            self.fresh = False
            self.irrelevant_run = 0
            self.dts = self.pending.dts
            self.dts_written = False
            self.config.dts = self.pending.dts
            self._set_synced(cycle, True)
            self._event(cycle, "sync_gained")
            self._start_epoch(cycle, "first", timer=False)
            return "first"
        if not self.synced:
            dt = cycle - self.measure_from
            self._start_epoch(cycle, "resync", timer=False)
            new = dt * FRACTION // self.cts
            if dt <= 0 or not DTS_CALC_MIN <= new <= DTS_CALC_MAX:
                self._event(cycle, "range")
                self._event(cycle, "irrelevant")
                self._stop(cycle)
                return "range"
            self.dts = new
            self.epoch.dts = new
            self.irrelevant_run = 0
            self._set_synced(cycle, True)
            self._event(cycle, "sync_gained")
            return "resync"
        epoch = self.epoch
        t = cycle - epoch.start
        if t == 0 and self.timer_epoch and epoch.cause == "timer":
            self.window_seen = True
            self.irrelevant_run = 0
            self.early = False
            self.late = False
            return "on_time"
        if epoch.boundary(self.cts - self.k // 2) <= cycle < epoch.end:
            dt = epoch.end - cycle
            running = self.dts
            self._start_epoch(cycle, "early", timer=False)
            return self._correct(cycle, "early", dt, running - dt * FRACTION // self.cts)
        if self.timer_epoch and 1 <= t and cycle < epoch.boundary(self.k // 2):
            running = self.dts
            self.window_seen = True
            self._start_epoch(cycle, "late", timer=False)
            return self._correct(cycle, "late", t, running + t * FRACTION // self.cts)
        self._irrelevant(cycle, start=True)
        return "irrelevant"

    # expected published values
    def published_boundaries(self, until):
        """(cycle, slot, row) of every published slot start up to `until`."""
        result = []
        for index, epoch in enumerate(self.epochs):
            stop = self.epochs[index + 1].start if index + 1 < len(self.epochs) else None
            halt = min((s for s in self.stops if s >= epoch.start), default=None)
            slot = 0
            while True:
                cycle = epoch.boundary(slot)
                if stop is not None and cycle >= stop:
                    break
                if halt is not None and cycle > halt:
                    break
                if cycle + SLOT_LEAD > until:
                    break
                if slot == epoch.cts:
                    # the timer starts the next epoch here, listed with it
                    break
                result.append((cycle + SLOT_LEAD, slot, epoch.rows[slot]))
                slot += 1
        return result

    def published_epoch_starts(self, until):
        return [e.start + SLOT_LEAD for e in self.epochs if e.start + SLOT_LEAD <= until]
