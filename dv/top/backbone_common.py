import math

import cocotb
from cocotb.triggers import FallingEdge, Lock, RisingEdge, Timer

from sched_common import ApbWatch, SlotWatch, configure_slots, report, setup
from sched_timing import compare_with_model, to_cycle
from sywmodel import REGS, SyncConfig, SyncModel, build_sync_frame
from sywmodel.backbone import PATH_DELAY, run_marks
from sywmodel.slot import FRACTION, SlotConfig
from sywtb.links import CLOCK_PS
from sywtb.mac import RX_BEAT_CYCLES, RX_BURST

BEAT_BYTES = 8

# a mark handled in cycle D leaves as a time-code in D + 1 and gives a
# published epoch start in D + 4
MARK_TO_CODE = 1
MARK_TO_PUBLISHED = PATH_DELAY
WRITE_TO_EFFECT = 1

SYNC_COUNTERS = {
    "SYNC_VALID": "valid",
    "SYNC_REJECTED": "rejected",
    "SYNC_LATE": "late",
    "SYNC_DUPLICATE": "duplicate",
    "SYNC_OVERLAP": "overlap",
    "SYNC_MODE_DROP": "mode_drop",
}
MARK_COUNTERS = {"MARK_DUPLICATE": "duplicate", "MARK_OUT_OF_SEQ": "out_of_sequence"}
CODE_COUNTERS = {"TC_OUT_OF_SEQ": "out_of_sequence", "TC_MASTER_IGNORED": "ignored"}
SLOT_COUNTERS = {
    "SLOT_IRRELEVANT": "irrelevant",
    "SLOT_SYNC_LOST": "sync_lost",
    "SLOT_SYNC_GAINED": "sync_gained",
    "SLOT_EARLY": "early",
    "SLOT_LATE": "late",
    "SLOT_RANGE": "range",
}

# register fields of SyncConfig
SYNC_FIELDS = ("mac_local", "sync_group", "vlan_en", "vlan_tci", "sync_ethertype", "domain",
               "permanence", "clock_rate")


def nanoseconds(value):
    """PERMANENCE and correction units, 2^-16 ns."""
    return int(round(value * 65536))


# beat pacing
def line_pacing(beats):
    """One beat every 2.72 cycles, 10 Gbit/s. A 60-byte frame spans 20 cycles."""
    return [math.ceil(i * RX_BEAT_CYCLES) for i in range(beats)]


def contract_errors(cycles):
    """Windows of consecutive cycles that hold more beats than the contract
    allows (8 + n / 2.72 in n cycles)."""
    errors = []
    for i in range(len(cycles)):
        for j in range(i + RX_BURST, len(cycles)):
            span = cycles[j] - cycles[i] + 1
            if j - i + 1 > RX_BURST + span / RX_BEAT_CYCLES:
                errors.append(f"{j - i + 1} beats in {span} cycles from {cycles[i]}")
    return errors


def beat_count(data):
    return (len(data) + BEAT_BYTES - 1) // BEAT_BYTES


class MacFrame:
    def __init__(self, first):
        self.first = first
        self.last = None
        self.data = bytearray()
        self.bad = False
        self.cycles = []


class MacWatch:
    """Every beat taken on s_mac_axis, grouped into frames with the cycles of
    their first and last beats. A frame that a reset cuts goes to `cut`.
    A frame's bytes are eight for every beat before the last and those of the
    last beat up to its highest tkeep bit, as a sync frame's length counts."""

    def __init__(self, tb):
        self.tb = tb
        self.frames = []
        self.cut = []
        self.current = None
        cocotb.start_soon(self._run())
        cocotb.start_soon(self._reset())

    async def _reset(self):
        dut = self.tb.dut
        while True:
            await FallingEdge(dut.rst_n)
            if self.current is not None:
                self.cut.append(self.current)
                self.current = None

    async def _run(self):
        dut = self.tb.dut
        valid = dut.s_mac_axis_tvalid
        while True:
            if not int(valid.value):
                await RisingEdge(valid)
            await RisingEdge(dut.clk)
            if not int(valid.value) or not int(dut.s_mac_axis_tready.value):
                continue
            cycle = self.tb.cycle
            data = int(dut.s_mac_axis_tdata.value)
            keep = int(dut.s_mac_axis_tkeep.value)
            if self.current is None:
                self.current = MacFrame(cycle)
            frame = self.current
            frame.cycles.append(cycle)
            last = int(dut.s_mac_axis_tlast.value)
            count = keep.bit_length() if last else BEAT_BYTES
            frame.data += bytes(data >> (8 * i) & 0xFF for i in range(count))
            if last:
                frame.last = cycle
                frame.bad = bool(int(dut.s_mac_axis_tuser.value))
                frame.data = bytes(frame.data)
                self.frames.append(frame)
                self.current = None

    def since(self, cycle):
        return [f for f in self.frames if f.first >= cycle]


class MacDriver:
    """Drives s_mac_axis directly, each beat in a chosen cycle. Frames given
    together are sent as one burst with `offsets` counting over all their
    beats. The bench's own MAC source must stay idle while this one runs."""

    def __init__(self, tb):
        self.tb = tb
        self.lock = Lock()
        dut = tb.dut
        self.bus = {name: getattr(dut, f"s_mac_axis_{name}")
                    for name in ("tdata", "tkeep", "tvalid", "tlast", "tuser")}

    async def send(self, data, first, offsets=None, bad=False, last_keep=None):
        return await self.send_burst([(data, bad, last_keep)], first, offsets)

    async def send_burst(self, frames, first, offsets=None):
        """Frames are (data, bad) or (data, bad, tkeep of the last beat).
        Returns the planned cycle of every beat. Fails when `first` has
        passed or the pacing breaks the MAC contract."""
        beats = []
        for data, bad, *rest in frames:
            data = bytes(data)
            count = beat_count(data)
            for index in range(count):
                chunk = data[index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
                last = index == count - 1
                keep = (1 << len(chunk)) - 1
                if last and rest and rest[0] is not None:
                    keep = rest[0]
                beats.append((int.from_bytes(chunk, "little"), keep, last, bad and last))
        if offsets is None:
            offsets = line_pacing(len(beats))
        if len(offsets) != len(beats):
            raise ValueError(f"{len(offsets)} beat offsets for {len(beats)} beats")
        cycles = [first + offset for offset in offsets]
        errors = contract_errors(cycles)
        if errors:
            raise ValueError(f"pacing breaks the MAC contract: {errors[0]}")
        async with self.lock:
            if first < self.tb.cycle + 2:
                raise AssertionError(f"first beat planned for {first}, too late in {self.tb.cycle}")
            await self._drive(beats, cycles)
        return cycles

    async def _drive(self, beats, cycles):
        bus = self.bus
        edge = None
        for (data, keep, last, user), cycle in zip(beats, cycles):
            if edge != cycle - 1:
                bus["tvalid"].value = 0
                await to_cycle(self.tb, cycle - 1)
            bus["tdata"].value = data
            bus["tkeep"].value = keep
            bus["tlast"].value = int(last)
            bus["tuser"].value = int(user)
            bus["tvalid"].value = 1
            await RisingEdge(self.tb.dut.clk)
            await Timer(CLOCK_PS // 2, unit="ps")
            edge = cycle
        bus["tvalid"].value = 0
        bus["tlast"].value = 0
        bus["tuser"].value = 0


class TimeModes:
    """Time mode in force by cycle, from the completion of each CTRL write."""

    def __init__(self):
        self.changes = []

    def add(self, cycle, mode):
        self.changes.append((cycle, mode))

    def at(self, cycle):
        mode = "slave"
        for effect, name in self.changes:
            if effect <= cycle:
                mode = name
        return mode


def ctrl_mode(ctrl):
    if ctrl & REGS.CTRL_BACKBONE:
        return "backbone"
    return "master" if ctrl & REGS.CTRL_MASTER else "slave"


class Backbone:
    """Bench for backbone time: the testbench, its slot and APB watches, the
    MAC driver and watch, the sync register values in force by cycle and the
    time modes."""

    def __init__(self, tb, sb, rng, slots):
        self.tb = tb
        self.sb = sb
        self.rng = rng
        self.slots = slots
        self.watch = SlotWatch(tb.dut)
        self.apb = ApbWatch(tb.dut)
        self.mac = MacWatch(tb)
        self.driver = MacDriver(tb)
        self.cfg = SyncConfig()
        self.config_writes = []
        self.modes = TimeModes()
        self.tc_flags = []
        self.start = tb.cycle
        self.irq_clear = None

    # configuration
    def config_at(self, cycle):
        cfg = self.cfg
        for effect, values in self.config_writes:
            if effect <= cycle:
                cfg = SyncConfig(**{**vars(cfg), **values})
        return cfg

    async def configure(self, **values):
        """Writes backbone time and tag registers by SyncConfig field name."""
        tb = self.tb
        unknown = set(values) - set(SYNC_FIELDS)
        if unknown:
            raise ValueError(f"unknown sync fields {sorted(unknown)}")
        merged = {**vars(self.config_at(tb.cycle + 10**9)), **values}
        writes = []
        if "mac_local" in values:
            writes += [(REGS.MAC_LOCAL_LO, merged["mac_local"] & 0xFFFFFFFF),
                       (REGS.MAC_LOCAL_HI, merged["mac_local"] >> 32)]
        if "sync_group" in values:
            writes += [(REGS.SYNC_GROUP_LO, merged["sync_group"] & 0xFFFFFFFF),
                       (REGS.SYNC_GROUP_HI, merged["sync_group"] >> 32)]
        if "vlan_en" in values or "vlan_tci" in values:
            writes.append((REGS.VLAN, merged["vlan_tci"] & 0xFFFF | int(merged["vlan_en"]) << 16))
        for name, address in (("sync_ethertype", REGS.SYNC_ETHERTYPE), ("domain", REGS.SYNC_DOMAIN),
                              ("permanence", REGS.PERMANENCE), ("clock_rate", REGS.CLOCK_RATE)):
            if name in values:
                writes.append((address, merged[name]))
        for address, value in writes:
            await tb.write(address, value)
        effect = self.apb.last_write(writes[-1][0]) + WRITE_TO_EFFECT
        self.config_writes.append((effect, values))
        return effect

    async def set_mode(self, mode, tc_flags=None):
        """Writes CTRL for `mode`, keeping its other bits. Returns the cycle
        in which the mode takes effect."""
        tb = self.tb
        ctrl = tb.ctrl & ~(REGS.CTRL_MASTER | REGS.CTRL_BACKBONE)
        if mode == "master":
            ctrl |= REGS.CTRL_MASTER
        elif mode == "backbone":
            ctrl |= REGS.CTRL_BACKBONE
        elif mode == "backbone_master":
            ctrl |= REGS.CTRL_BACKBONE | REGS.CTRL_MASTER
        elif mode != "slave":
            raise ValueError(f"unknown time mode {mode!r}")
        if tc_flags is not None:
            shift = REGS.CTRL_TC_FLAGS_SHIFT
            ctrl = ctrl & ~(3 << shift) | (tc_flags & 3) << shift
        return await self.write_ctrl(ctrl)

    async def write_ctrl(self, ctrl):
        tb = self.tb
        tb.ctrl = ctrl
        await tb.write(REGS.CTRL, ctrl)
        effect = self.apb.last_write(REGS.CTRL) + WRITE_TO_EFFECT
        mode = ctrl_mode(ctrl)
        if mode != self.modes.at(effect):
            self.modes.add(effect, mode)
        flags = ctrl >> REGS.CTRL_TC_FLAGS_SHIFT & 3
        if flags != (self.tc_flags[-1][1] if self.tc_flags else 0):
            self.tc_flags.append((effect, flags))
        tb.tcode.master = mode == "master"
        tb.tcode.set_backbone(mode == "backbone")
        tb.tcode.tunnel_on = bool(ctrl & REGS.CTRL_TUNNEL_EN)
        return effect

    def after_reset(self, cycle):
        """The block was reset: registers, slot settings and time mode are
        back at their reset values, and the checks start again in `cycle`."""
        self.cfg = SyncConfig()
        self.config_writes = []
        self.slots = SlotConfig()
        self.modes = TimeModes()
        self.tc_flags = []
        self.start = cycle
        self.irq_clear = None

    async def clear_irq(self):
        await self.tb.write(REGS.IRQ_STATUS, 0xFFFFFFFF)
        self.irq_clear = self.apb.last_write(REGS.IRQ_STATUS)

    # sync frames
    def frame(self, number, correction=0, **fields):
        fields.setdefault("dst", self.cfg.sync_group)
        return build_sync_frame(number=number, correction=correction, **fields)

    async def send_sync(self, number, first, correction=0, offsets=None, bad=False, **fields):
        """A sync frame whose first beat is taken in `first`."""
        data = self.frame(number, correction, **fields)
        await self.driver.send(data, first, offsets, bad)
        return data

    # expected values
    def sync_model(self, start=None):
        start = self.start if start is None else start
        model = SyncModel(self.cfg, backbone=False)
        for effect, values in self.config_writes:
            model.set_config(effect, **values)
        for effect, mode in self.modes.changes:
            model.set_mode(effect, mode == "backbone")
        for frame in self.mac.since(start):
            model.frame(frame.first, frame.last, frame.data, frame.bad)
        return model

    def received_codes(self):
        """Time-codes sampled on links with their receive enable set since
        the start, as (cycle, link, value, flags)."""
        rx = self.tb.tcode.rx_enable
        return [c for c in self.tb.links.tc_sent if c[0] >= self.start and rx.get(c[1], True)]

    def expected(self, until):
        """(sync model, slot engine, mark rule, mark log) up to `until`."""
        model = self.sync_model()
        engine, rule, log = run_marks(model.marks(until), until, SlotConfig(**vars(self.slots)),
                                      modes=self.modes.changes, mode="slave",
                                      codes=self.received_codes(), tc_flags=self.tc_flags)
        return model, engine, rule, log


async def backbone_bench(dut, seed, dts=2048, cts=4, k=2, tol=16, permanence_ns=1000.0,
                         rows=None, mode="backbone"):
    """Testbench with slots configured, PERMANENCE set, the counters and
    interrupt status cleared and, with `mode`, that time mode entered."""
    tb, sb, rng = await setup(dut, seed=seed)
    slots = SlotConfig(dts=dts * FRACTION, cts=cts, k=k, tol=tol)
    bench = Backbone(tb, sb, rng, slots)
    await configure_slots(tb, dts, cts, k=k, tol=tol)
    if rows is not None:
        for row, value in enumerate(rows):
            await tb.write(REGS.SCHED_MASK(row), value)
        await tb.write(REGS.SWAP, 1)
    if permanence_ns is not None:
        await bench.configure(permanence=nanoseconds(permanence_ns))
    await tb.clear_counters()
    await bench.clear_irq()
    bench.start = tb.cycle
    if mode is not None:
        await bench.set_mode(mode)
    return bench


def quiet_cycle(engine, after, before=100, span=1500):
    """First cycle from `after` with no slot engine event or epoch start
    from `before` cycles ahead of it to `span` cycles after it, so that a
    counter read there is not raced by one."""
    busy = sorted({cycle for cycle, _ in engine.events} | {e.start for e in engine.epochs})
    cycle = after
    for event in busy:
        if event < cycle - before:
            continue
        if event <= cycle + span:
            cycle = event + before + 1
        else:
            break
    return cycle


def expected_codes(tb, rule, links=None):
    """(cycle, link, value, flags) of every time-code the time-code unit
    sends on the links with their transmit enable set: epoch marks, master
    epochs and forwarded codes, which skip the link they came from."""
    links = links or [link for link in range(1, tb.n + 1) if tb.tcode.tx_enable.get(link, True)]
    codes = []
    for cycle, value, flags, source in rule.sent:
        codes += [(cycle, link, value, flags) for link in links if link != source]
    return sorted(codes)


def seen_codes(tb, start, end):
    return sorted(c for c in tb.links.tc_received if start <= c[0] <= end)


async def read_status(tb):
    """STATUS as the slot engine's flags and the time counter with its flags."""
    value = await tb.read(REGS.STATUS)
    return {
        "synced": bool(value & REGS.STATUS_SYNCED),
        "early": bool(value & REGS.STATUS_EARLY),
        "late": bool(value & REGS.STATUS_LATE),
        "time": (value >> REGS.STATUS_TIME_SHIFT & 0x3F, value >> REGS.STATUS_TFLAGS_SHIFT & 3),
    }


async def running_dts(tb):
    return await tb.read(REGS.DTS_CUR_INT) * FRACTION + await tb.read(REGS.DTS_CUR_FRAC)


def expected_counters(model, engine, rule, until=None):
    counts = {}
    for name, key in SYNC_COUNTERS.items():
        counts[name] = model.counters[key]
    for name, key in MARK_COUNTERS.items():
        counts[name] = rule.counts[key]
    for name, key in CODE_COUNTERS.items():
        counts[name] = rule.code_counts[key]
    events = {}
    for cycle, name in engine.events:
        if until is None or cycle <= until:
            events[name] = events.get(name, 0) + 1
    for name, key in SLOT_COUNTERS.items():
        counts[name] = events.get(key, 0)
    return counts


async def check_backbone(bench, name, extra_counters=None, links=None, status=True):
    """Compares everything the marks, master epochs and received codes decide
    with the model: time-codes on the links, published epoch and slot starts,
    every global counter, SYNC_LAST, STATUS, DTS_CUR and the interrupt bits of
    backbone time. Waits for a cycle free of slot engine events to read the
    counters. Returns errors."""
    tb = bench.tb
    watch = bench.watch
    errors = []

    # settle
    now = tb.cycle
    _, engine, _, _ = bench.expected(now + 40000)
    read = quiet_cycle(engine, now + 20)
    await to_cycle(tb, read)
    model, engine, rule, log = bench.expected(read)
    report(tb, f"{name}: sync frames",
           [(f.first, f.last, o.outcome) for f, o in zip(bench.mac.since(bench.start), model.frames)])
    report(tb, f"{name}: marks handled", log)

    # time-codes
    want = expected_codes(tb, rule, links)
    seen = seen_codes(tb, bench.start, read)
    report(tb, f"{name}: time-codes sent", seen)
    if seen != want:
        missing = [c for c in want if c not in seen]
        extra = [c for c in seen if c not in want]
        errors.append(f"{name}: time-codes differ from the marks, missing {missing[:6]}, "
                      f"unexpected {extra[:6]}")

    # epoch starts, and the slave's view of them
    want_starts = [c for c in engine.epoch_starts(until=read) if c >= bench.start]
    seen_starts = [c for c in watch.epoch_starts if bench.start <= c <= read]
    report(tb, f"{name}: published epoch starts", seen_starts)
    if seen_starts != want_starts:
        errors.append(f"{name}: epoch starts {seen_starts}, expected {want_starts}")
    code_cycles = {c for c, *_ in seen}
    on_time = {cycle for cycle, *_ in rule.sent}
    causes = {e.start + MARK_TO_PUBLISHED - MARK_TO_CODE: e.cause for e in engine.epochs}
    for start in seen_starts:
        code = start - (MARK_TO_PUBLISHED - MARK_TO_CODE)
        cause = causes.get(start)
        if cause in ("timer", "master", "lost") and code in code_cycles and code not in on_time:
            errors.append(f"{name}: time-code in {code} before the epoch start {start} made by "
                          f"the {cause}")
    internal = {e.start for e in engine.epochs}
    for due, number, flags, kind in log:
        arrival = due + MARK_TO_CODE
        if kind == "epoch" and arrival in internal and due + MARK_TO_PUBLISHED not in seen_starts:
            errors.append(f"{name}: mark {number} sent in {arrival}, no epoch start published in "
                          f"{due + MARK_TO_PUBLISHED}")
    errors += compare_with_model(tb, watch, engine, bench.start, read, name)

    # counters
    expected = expected_counters(model, engine, rule, read)
    expected.update(extra_counters or {})
    counter_errors, counters = await tb.expect_counters(expected)
    report(tb, f"{name}: sync and mark counters",
           {n: counters[n] for n in (*SYNC_COUNTERS, *MARK_COUNTERS)})
    report(tb, f"{name}: slot engine counters", {n: counters[n] for n in SLOT_COUNTERS})
    errors += [f"{name}: {e}" for e in counter_errors]

    # registers
    last = await tb.read(REGS.SYNC_LAST)
    if last != rule.last:
        errors.append(f"{name}: SYNC_LAST {last:#x}, expected {rule.last:#x}")
    if status:
        seen_status = await read_status(tb)
        want_status = {"synced": engine.synced, "early": engine.early, "late": engine.late,
                       "time": (rule.counter, rule.flags)}
        if seen_status != want_status:
            errors.append(f"{name}: STATUS {seen_status}, expected {want_status}")
        dts = await running_dts(tb)
        if dts != engine.dts:
            errors.append(f"{name}: DTS_CUR {dts / FRACTION}, expected {engine.dts / FRACTION}")

    # interrupts
    irq = await tb.read(REGS.IRQ_STATUS)
    clear = bench.irq_clear if bench.irq_clear is not None else 0
    events = {n for c, n in engine.events if c > clear}
    frame_events = {n for c, n in model.events if c > clear}
    want_irq = {
        "out of sequence": any(cycle > clear for cycle in rule.jumps),
        "late mark": "late" in frame_events,
        "overlap": "overlap" in frame_events,
        "watchdog": bool(events & {"early", "late"}),
        "synchronization gained": "sync_gained" in events,
        "synchronization lost": "sync_lost" in events,
    }
    bits = {
        "out of sequence": REGS.IRQ_TC_OUT_OF_SEQ,
        "late mark": REGS.IRQ_MARK_LATE,
        "overlap": REGS.IRQ_SYNC_OVERLAP,
        "watchdog": REGS.IRQ_WATCHDOG,
        "synchronization gained": REGS.IRQ_SYNC_GAINED,
        "synchronization lost": REGS.IRQ_SYNC_LOST,
    }
    for label, want_bit in want_irq.items():
        if bool(irq & bits[label]) != want_bit:
            errors.append(f"{name}: IRQ_STATUS {label} bit {int(bool(irq & bits[label]))}, "
                          f"expected {int(want_bit)}")
    return errors, (model, engine, rule, log)
