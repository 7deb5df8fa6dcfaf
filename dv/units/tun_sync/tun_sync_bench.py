import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer, ValueChange

from sync_reference import (
    DUE_DELAY,
    DUPLICATE,
    LATE,
    MODE_DROP,
    OVERLAP,
    REJECTED,
    TPID,
    VALID,
    Config,
    SyncReference,
    due_offset,
)

PERIOD = 10
SOURCE = 0x02_00_5E_20_00_07
RATE_425 = 0x6CCCCD
RATE_MAX = (1 << 26) - 1
CORR_MAX = (1 << 32) - 1
ONE_NS = 1 << 16
ONE_CYCLE_PER_NS = 1 << 24


def sync_frame(
    number=1,
    correction=0,
    flags=0,
    destination=Config.mac_local,
    ethertype=Config.sync_ethertype,
    vid=None,
    version=0x01,
    domain=0,
    length=60,
    pad=0x00,
):
    """Bytes of a sync frame without FCS, tagged with TCI `vid` when given,
    padded with `pad` or cut to `length`."""
    data = destination.to_bytes(6, "big") + SOURCE.to_bytes(6, "big")
    if vid is not None:
        data += TPID.to_bytes(2, "big") + vid.to_bytes(2, "big")
    data += ethertype.to_bytes(2, "big")
    data += bytes([version, domain, flags, 0xA5])
    data += number.to_bytes(4, "big") + correction.to_bytes(4, "big")
    data += bytes([pad]) * max(0, length - len(data))
    return data[:length]


def other_frame(length=60, ethertype=0x88B5):
    data = Config.mac_local.to_bytes(6, "big") + SOURCE.to_bytes(6, "big") + ethertype.to_bytes(2, "big")
    data += bytes(range(length))
    return data[:length]


def beats_of(data, bad=False, null_tail=False):
    """(data, keep, last, bad) beats of a frame, contiguous keep, tuser on the
    last beat only. A null tail is an extra last beat that keeps no byte."""
    beats = []
    for offset in range(0, len(data), 8):
        chunk = data[offset : offset + 8]
        beats.append([chunk + bytes(8 - len(chunk)), (1 << len(chunk)) - 1, False, False])
    if null_tail:
        beats.append([bytes(8), 0, False, False])
    beats[-1][2] = True
    beats[-1][3] = bad
    return [tuple(b) for b in beats]


class Bench:
    """Drives the MAC stream one cycle at a time and compares every cycle's
    events and marks with the reference."""

    def __init__(self, dut):
        self.dut = dut
        self.time_w = int(dut.TIME_W.value)
        self.cfg = Config()
        self.ref = SyncReference()
        self.slots = deque()
        self.cycle_count = 0
        self.reset_cycle = 0
        self.log = []
        self.firsts = []
        self.in_frame = False
        self.in_reset = True
        self.driven = None

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, PERIOD, unit="ns").start())
        await self.reset(3)

    async def reset(self, cycles):
        """Holds reset for `cycles` cycles. The MAC keeps its stream, as
        tready is low in reset."""
        self.in_reset = True
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.dut.rst_n.value = 0
            self._drive(None, ready=False)
            self.cycle_count += 1
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.in_reset = False
        self.ref.reset()
        self.in_frame = False
        self.reset_cycle = self.cycle_count
        await self._step()

    def _drive(self, slot, ready=True):
        d = self.dut
        cfg = self.cfg
        self.driven = (cfg, slot is None and ready)
        d.cfg_backbone.value = int(cfg.backbone)
        d.cfg_mac_local.value = cfg.mac_local
        d.cfg_vlan_en.value = int(cfg.vlan_en)
        d.cfg_vlan_vid.value = cfg.vlan_vid
        d.cfg_sync_ethertype.value = cfg.sync_ethertype
        d.cfg_sync_group.value = cfg.sync_group
        d.cfg_sync_domain.value = cfg.sync_domain
        d.cfg_permanence.value = cfg.permanence
        d.cfg_clock_rate.value = cfg.clock_rate
        d.mac_rx_tready.value = int(ready)
        if slot is None or slot == "stall":
            valid = slot == "stall"
            d.mac_rx_tvalid.value = int(valid)
            d.mac_rx_tdata.value = 0x5A5A5A5A5A5A5A5A if valid else 0
            d.mac_rx_tkeep.value = 0xFF if valid else 0
            d.mac_rx_tlast.value = 0
            d.mac_rx_tuser.value = 0
            return
        data, keep, last, bad = slot
        d.mac_rx_tvalid.value = 1
        d.mac_rx_tdata.value = int.from_bytes(data, "little")
        d.mac_rx_tkeep.value = keep
        d.mac_rx_tlast.value = int(last)
        d.mac_rx_tuser.value = int(bad)

    def sample(self):
        d = self.dut
        mark = None
        if int(d.mark_valid.value):
            mark = (int(d.mark_number.value), int(d.mark_flags.value))
        return int(d.evt.value), mark

    async def _step(self):
        slot = self.slots.popleft() if self.slots else None
        if slot == "stall":
            # tvalid is high and tready low, so the next beat is offered twice
            self._drive(self.slots[0] if self.slots else None, ready=False)
            beat = None
        else:
            self._drive(slot)
            beat = slot
        await ReadOnly()
        seen = self.sample()
        if beat is not None and not self.in_frame:
            self.firsts.append(self.cycle_count)
        if beat is not None:
            self.in_frame = not beat[2]
        expected = self.ref.step(self.cycle_count, beat, self.cfg)
        assert seen == expected, f"cycle {self.cycle_count}: seen {seen}, expected {expected}"
        self.log.append((self.cycle_count, seen))
        self.cycle_count += 1
        return seen

    async def cycle(self):
        await RisingEdge(self.dut.clk)
        return await self._step()

    def send(self, data, bad=False, gaps=None, null_tail=False, stalls=()):
        """Queues a frame. gaps maps a beat index to the idle cycles before
        it, stalls lists the beats that are first offered with tready low."""
        for index, beat in enumerate(beats_of(data, bad, null_tail)):
            for _ in range((gaps or {}).get(index, 0)):
                self.slots.append(None)
            if index in stalls:
                self.slots.append("stall")
            self.slots.append(beat)

    def idle(self, cycles):
        self.slots.extend([None] * cycles)

    async def _skip(self, cycles):
        """Lets `cycles` idle cycles pass without stepping the testbench each
        cycle, and fails if an output moves in them."""
        event = self.ref.next_event()
        assert event is None or event >= self.cycle_count + cycles, f"skip over cycle {event}"
        watch = [ValueChange(self.dut.evt), ValueChange(self.dut.mark_valid)]
        timer = Timer(cycles * PERIOD + PERIOD // 2, unit="ns")
        fired = await First(timer, *watch)
        assert fired is timer, f"output moved between cycles {self.cycle_count} and {self.cycle_count + cycles}"
        self.cycle_count += cycles

    async def run(self, cycles):
        """Runs `cycles` cycles, skipping quiet stretches."""
        end = self.cycle_count + cycles
        while self.cycle_count < end:
            event = self.ref.next_event()
            quiet_until = end if event is None else min(end, event)
            gap = quiet_until - self.cycle_count - 2
            if not self.slots and gap > 4 and self.quiet_inputs():
                await self._skip(gap)
            else:
                await self.cycle()

    def quiet_inputs(self):
        """The cycle just sampled was quiet, and its inputs can stand for the
        next ones."""
        stepped = self.log and self.log[-1] == (self.cycle_count - 1, (0, None))
        return stepped and self.driven == (self.cfg, True)

    async def settle(self, limit=1 << 22):
        """Runs until the queue is empty, no frame is in conversion and no
        mark waits."""
        end = self.cycle_count + limit
        while self.slots or self.ref.busy():
            assert self.cycle_count < end, "bench did not settle"
            event = self.ref.next_event()
            if not self.slots and event is not None:
                await self.run(max(1, event - self.cycle_count + 1))
            else:
                await self.cycle()
        await self.cycle()

    def time_of(self, cycle):
        """The unit's counter in `cycle`."""
        return (cycle - self.reset_cycle) % (1 << self.time_w)

    def events(self, kind):
        return [t for t, (evt, _) in self.log if evt & kind]

    def marks(self):
        return [(t, mark) for t, (_, mark) in self.log if mark is not None]

    def set(self, **changes):
        self.cfg = self.cfg.but(**changes)


def expected_due(first, permanence, correction, rate):
    """Independent of the reference: the due cycle from the formula."""
    return first + ((permanence - correction) * rate + (1 << 39)) // (1 << 40)


async def one_frame(tb, data, **kwargs):
    """Sends a frame after the bench settles and returns its first beat cycle."""
    await tb.settle()
    tb.send(data, **kwargs)
    count = len(tb.firsts)
    await tb.settle()
    return tb.firsts[count]


@cocotb.test()
async def conversion_sweep(dut):
    """Correction and rate over their whole range, each due checked to the cycle."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(71)
    rates = [RATE_425, RATE_MAX, ONE_CYCLE_PER_NS, 1, 0x800000, rng.randrange(1 << 26)]
    cases = []
    for rate in rates:
        for permanence in (Config.permanence, CORR_MAX):
            corrections = [0, 1, permanence - 1, permanence, permanence + 1, CORR_MAX - 1, CORR_MAX]
            corrections += [rng.randrange(permanence) for _ in range(2)]
            for correction in corrections:
                if 0 <= correction <= CORR_MAX:
                    cases.append((permanence, correction, rate))
    number = 0
    for permanence, correction, rate in cases:
        number += 1
        tb.set(permanence=permanence, clock_rate=rate)
        marks = len(tb.marks())
        lates = len(tb.events(LATE))
        first = await one_frame(tb, sync_frame(number=number, correction=correction, flags=number & 3))
        offset = due_offset(permanence, correction, rate)
        known = first + 7 + DUE_DELAY
        if correction >= permanence or expected_due(first, permanence, correction, rate) <= known:
            assert len(tb.events(LATE)) == lates + 1, f"{permanence:#x} {correction:#x} {rate:#x} not late"
            assert len(tb.marks()) == marks
        else:
            due = expected_due(first, permanence, correction, rate)
            assert offset == due - first
            assert tb.marks()[marks:] == [(due, (number, number & 3))], (
                f"P {permanence:#x} c {correction:#x} R {rate:#x}: marks {tb.marks()[marks:]}, due {due}"
            )
    assert max(due_offset(p, c, r) or 0 for p, c, r in cases) == 1 << 18


@cocotb.test()
async def late_boundary(dut):
    """A due in the known cycle is late, one cycle later it leaves as a mark,
    and the half cycle rounds up."""
    tb = Bench(dut)
    await tb.start()
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x10000000)
    # eight beats back to back: known 15 cycles after the first beat
    steps = [
        (15 * ONE_NS, True),
        (16 * ONE_NS, False),
        (14 * ONE_NS + ONE_NS // 2, True),
        (15 * ONE_NS + ONE_NS // 2 - 1, True),
        (15 * ONE_NS + ONE_NS // 2, False),
    ]
    for number, (difference, late) in enumerate(steps, start=1):
        lates = len(tb.events(LATE))
        marks = len(tb.marks())
        first = await one_frame(tb, sync_frame(number=number, correction=0x10000000 - difference))
        assert (len(tb.events(LATE)) == lates + 1) == late, f"difference {difference:#x}"
        if not late:
            assert tb.marks()[marks:] == [(first + 16, (number, 0))]
    # a gap inside the frame moves the known cycle, not the due
    first = await one_frame(tb, sync_frame(number=9, correction=0x10000000 - 20 * ONE_NS), gaps={3: 5})
    assert tb.events(LATE)[-1] == first + 7 + 5 + DUE_DELAY
    first = await one_frame(tb, sync_frame(number=10, correction=0x10000000 - 21 * ONE_NS), gaps={3: 5})
    assert tb.marks()[-1] == (first + 21, (10, 0))


@cocotb.test()
async def back_to_back(dut):
    """Frames in one burst are each converted from their own fields."""
    tb = Bench(dut)
    await tb.start()
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x01000000)
    await tb.settle()
    # the first is late by its correction, the second forms the mark
    tb.send(sync_frame(number=5, correction=0x01000000))
    tb.send(sync_frame(number=6, correction=0x01000000 - 40 * ONE_NS, flags=2))
    await tb.settle()
    second = tb.firsts[-1]
    assert len(tb.events(LATE)) == 1 and tb.marks() == [(second + 40, (6, 2))]

    # redundant copies: the second is a duplicate of the waiting mark
    tb.send(sync_frame(number=7, correction=0x01000000 - 60 * ONE_NS))
    tb.send(sync_frame(number=7, correction=0x01000000 - 61 * ONE_NS))
    await tb.settle()
    first, second = tb.firsts[-2:]
    assert second == first + 8
    assert tb.events(DUPLICATE) == [second + 7 + DUE_DELAY]
    assert tb.marks()[-1] == (first + 60, (7, 0))

    # the first converts to a late due, the second to an early one
    tb.send(sync_frame(number=8, correction=0x01000000 - 10 * ONE_NS))
    tb.send(sync_frame(number=9, correction=0x01000000 - 30 * ONE_NS, flags=1))
    await tb.settle()
    first, second = tb.firsts[-2:]
    assert tb.events(LATE)[-1] == first + 7 + DUE_DELAY
    assert tb.marks()[-1] == (second + 30, (9, 1))

    # four in a row, all valid, the later ones duplicate or overlap
    duplicates, overlaps = len(tb.events(DUPLICATE)), len(tb.events(OVERLAP))
    for number in (11, 11, 12, 11):
        tb.send(sync_frame(number=number, correction=0x01000000 - 200 * ONE_NS))
    await tb.settle()
    assert len(tb.events(DUPLICATE)) == duplicates + 2 and len(tb.events(OVERLAP)) == overlaps + 1
    assert tb.marks()[-1] == (tb.firsts[-4] + 200, (11, 0))


@cocotb.test()
async def duplicate_and_overlap(dut):
    """A frame known while a mark waits, up to its due cycle, is dropped."""
    tb = Bench(dut)
    await tb.start()
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x01000000)
    await tb.settle()
    tb.send(sync_frame(number=20, correction=0x01000000 - 100 * ONE_NS))
    tb.idle(20)
    tb.send(sync_frame(number=20, correction=0))
    tb.idle(20)
    tb.send(sync_frame(number=21, correction=0))
    await tb.settle()
    assert len(tb.events(DUPLICATE)) == 1 and len(tb.events(OVERLAP)) == 1
    assert tb.marks() == [(tb.firsts[-3] + 100, (20, 0))]

    # a frame known in the due cycle of the waiting mark
    for number, kind in ((30, DUPLICATE), (31, OVERLAP)):
        await tb.settle()
        tb.send(sync_frame(number=30, correction=0x01000000 - 40 * ONE_NS))
        tb.idle(40 - 15 - 8)
        tb.send(sync_frame(number=number, correction=0x01000000 - 100 * ONE_NS))
        await tb.settle()
        due = tb.firsts[-2] + 40
        assert tb.marks()[-1] == (due, (30, 0))
        assert tb.events(kind)[-1] == due

    # a frame known the cycle after the due forms the next mark
    await tb.settle()
    tb.send(sync_frame(number=40, correction=0x01000000 - 40 * ONE_NS))
    tb.idle(40 - 15 - 7)
    tb.send(sync_frame(number=41, correction=0x01000000 - 100 * ONE_NS))
    await tb.settle()
    assert [m for _, m in tb.marks()[-2:]] == [(40, 0), (41, 0)]


@cocotb.test()
async def reject_reasons(dut):
    """Each rule alone rejects a sync frame, other frames give no event."""
    tb = Bench(dut)
    await tb.start()
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x20000000)
    good = {"correction": 0x20000000 - 50 * ONE_NS}
    slow = {"correction": 0x20000000 - 5000 * ONE_NS}
    cases = [
        ("destination", sync_frame(destination=0x02_00_5E_10_00_02, **good), {}),
        ("tag", sync_frame(vid=0, **good), {}),
        ("bad", sync_frame(**good), {"bad": True}),
        ("length", sync_frame(length=59, **good), {}),
        ("length", sync_frame(length=65, **good), {}),
        ("length", sync_frame(length=18, **good), {}),
        ("span", sync_frame(**good), {"gaps": {4: 4096 - 7}}),
        ("version", sync_frame(version=0x02, **good), {}),
        ("domain", sync_frame(domain=1, **good), {}),
    ]
    for reason, data, kwargs in cases:
        rejected = len(tb.events(REJECTED))
        await one_frame(tb, data, **kwargs)
        verdict = tb.ref.verdicts[-1]
        assert verdict.reasons == {reason}, f"{reason}: reference gives {verdict.reasons}"
        assert len(tb.events(REJECTED)) == rejected + 1, reason
    assert tb.marks() == [] and tb.events(VALID) == []

    # the limits themselves are valid
    valid_cases = [
        (sync_frame(number=1, length=60, **good), {}),
        (sync_frame(number=2, length=64, **good), {}),
        (sync_frame(number=3, length=64, **good), {"null_tail": True}),
        (sync_frame(number=4, **slow), {"gaps": {4: 4095 - 7}}),
        (sync_frame(number=5, destination=Config.sync_group, **good), {}),
        (sync_frame(number=6, length=61, pad=0xFF, **good), {"stalls": (0, 7)}),
    ]
    for number, (data, kwargs) in enumerate(valid_cases, start=1):
        await one_frame(tb, data, **kwargs)
        assert tb.marks()[-1][1] == (number, 0)
    assert len(tb.events(VALID)) == len(valid_cases)

    # tuser on a beat before the last is not a bad frame
    beats = beats_of(sync_frame(number=8, **good))
    beats[2] = (beats[2][0], beats[2][1], False, True)
    tb.slots.extend(beats)
    await tb.settle()
    assert tb.marks()[-1][1] == (8, 0)

    # not sync frames: another EtherType, a frame ending in its EtherType, a
    # tagged frame ending before its inner EtherType
    valid, rejected = len(tb.events(VALID)), len(tb.events(REJECTED))
    short = (sync_frame()[:13], sync_frame(vid=0)[:17], b"\x01")
    for data in (other_frame(), other_frame(ethertype=TPID), *short, sync_frame()[:14]):
        await one_frame(tb, data)
    assert (len(tb.events(VALID)), len(tb.events(REJECTED))) == (valid, rejected + 1)
    assert "length" in tb.ref.verdicts[-1].reasons


@cocotb.test()
async def tagged_frames(dut):
    """With tags on, a frame needs the VID and its fields sit four bytes later."""
    tb = Bench(dut)
    await tb.start()
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x01000000, vlan_en=True, vlan_vid=0x123)
    good = {"correction": 0x01000000 - 70 * ONE_NS}
    first = await one_frame(tb, sync_frame(number=0xDEADBEEF, flags=3, vid=0xE123, **good))
    assert tb.marks() == [(first + 70, (0xDEADBEEF, 3))]
    for data in (sync_frame(vid=0x124, **good), sync_frame(**good), sync_frame(vid=0x123, length=63, **good)[:61]):
        await one_frame(tb, data)
    assert len(tb.events(REJECTED)) == 2 and len(tb.events(VALID)) == 2
    # the tunnel EtherType behind the tag is no sync frame
    await one_frame(tb, sync_frame(vid=0x123, ethertype=0x88B5, **good))
    assert len(tb.ref.verdicts) == 4

    # without tags a tagged sync frame is rejected
    tb.set(vlan_en=False)
    await one_frame(tb, sync_frame(vid=0x000, **good))
    assert tb.ref.verdicts[-1].reasons == {"tag"}


@cocotb.test()
async def mode_drop(dut):
    """Leaving backbone mode drops the waiting mark, frames are still counted."""
    tb = Bench(dut)
    await tb.start()
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x01000000)
    await tb.settle()
    tb.send(sync_frame(number=1, correction=0x01000000 - 100 * ONE_NS))
    await tb.run(60)
    tb.set(backbone=False)
    await tb.cycle()
    assert tb.events(MODE_DROP) == [tb.cycle_count - 1]
    await tb.settle()
    assert tb.marks() == []

    # the change in the due cycle itself
    tb.set(backbone=True)
    tb.send(sync_frame(number=2, correction=0x01000000 - 100 * ONE_NS))
    due = tb.cycle_count + 100
    await tb.run(due - tb.cycle_count)
    tb.set(backbone=False)
    await tb.cycle()
    assert tb.events(MODE_DROP)[-1] == due and tb.marks() == []

    # out of backbone mode a valid frame is counted, nothing else
    late = sync_frame(number=3, correction=0x01000000)
    for data in (sync_frame(number=3, correction=0x01000000 - 100 * ONE_NS), late):
        await one_frame(tb, data)
    assert len(tb.events(VALID)) == 4 and tb.events(LATE) == [] and tb.marks() == []

    # a due known in the cycle backbone mode returns is judged by it
    await tb.settle()
    tb.send(sync_frame(number=4, correction=0x01000000 - 100 * ONE_NS))
    await tb.run(7 + DUE_DELAY)
    tb.set(backbone=True)
    await tb.settle()
    assert tb.marks()[-1][1] == (4, 0)


@cocotb.test()
async def reset_mid_frame(dut):
    """A reset clears the waiting mark and the frames in conversion, and the
    tail of a cut frame is a frame of its own."""
    tb = Bench(dut)
    await tb.start()
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x01000000)
    good = {"correction": 0x01000000 - 100 * ONE_NS}

    tb.send(sync_frame(number=1, **good))
    await tb.run(40)
    tb.send(sync_frame(number=2, **good))
    await tb.run(12)
    assert len(tb.events(VALID)) == 1
    await tb.reset(2)
    await tb.settle()
    assert tb.marks() == [] and len(tb.events(VALID)) == 1

    # cut after three beats: the tail holds padding at byte 12, so it is no
    # sync frame
    tb.send(sync_frame(number=3, **good))
    await tb.run(3)
    await tb.reset(4)
    await tb.settle()
    assert len(tb.events(VALID)) == 1 and tb.events(REJECTED) == []

    # a tail that carries the sync EtherType at byte 12 is judged on its own
    tail = sync_frame(number=4, **good)
    head = other_frame(length=16)
    tb.send(head + tail)
    await tb.run(2)
    await tb.reset(1)
    await tb.settle()
    assert tb.ref.verdicts[-1].valid and tb.marks()[-1][1] == (4, 0)


@cocotb.test()
async def counter_wrap(dut):
    """Dues on both sides of the counter's wrap, stamps taken before it."""
    tb = Bench(dut)
    await tb.start()
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x01000000)
    wrap = 1 << tb.time_w
    for lead, difference in ((30, 100), (5, 40), (1, 30), (200, 180)):
        await tb.settle()
        start = tb.cycle_count + (-tb.time_of(tb.cycle_count) - lead) % wrap
        await tb.run(start - tb.cycle_count)
        marks = len(tb.marks())
        tb.send(sync_frame(number=lead, correction=0x01000000 - difference * ONE_NS))
        await tb.settle()
        first = tb.firsts[-1]
        assert tb.time_of(first) == wrap - lead
        assert tb.marks()[marks:] == [(first + difference, (lead, 0))]
    # a long offset over the wrap
    if tb.time_w > 18:
        tb.set(clock_rate=RATE_MAX, permanence=CORR_MAX)
        first = await one_frame(tb, sync_frame(number=99, correction=0))
        assert tb.marks()[-1] == (first + (1 << 18), (99, 0))


@cocotb.test()
async def random_against_reference(dut):
    """Random frames, gaps, bursts, stalls, mode and setting changes and
    resets, every cycle compared with the reference."""
    tb = Bench(dut)
    await tb.start()
    rng = random.Random(2029)
    tb.set(clock_rate=ONE_CYCLE_PER_NS, permanence=0x01000000)
    numbers = [1, 2, 3]
    for _ in range(250):
        choice = rng.random()
        permanence = tb.cfg.permanence
        correction = permanence - rng.randrange(0, 120 * ONE_NS) if rng.random() < 0.9 else rng.randrange(1 << 32)
        kwargs = {
            "number": rng.choice(numbers),
            "flags": rng.randrange(256),
            "correction": max(0, correction),
            "domain": 0 if rng.random() < 0.9 else 1,
            "version": 1 if rng.random() < 0.95 else 0,
            "length": rng.choice([60, 60, 61, 64, 59, 65]),
            "vid": None if rng.random() < 0.85 else rng.choice([0, 0x123]),
            "destination": rng.choice([Config.mac_local, Config.sync_group, 0x02_00_5E_10_00_09]),
        }
        if choice < 0.8:
            data = sync_frame(**kwargs)
        elif choice < 0.9:
            data = other_frame(length=rng.randrange(1, 80))
        else:
            data = sync_frame(**kwargs)[: rng.randrange(1, 30)]
        gaps = {rng.randrange(8): rng.randrange(1, 20)} if rng.random() < 0.2 else None
        stalls = (rng.randrange(8),) if rng.random() < 0.1 else ()
        tb.send(data, bad=rng.random() < 0.05, gaps=gaps, stalls=stalls)
        if rng.random() < 0.5:
            tb.idle(rng.randrange(0, 60))
        if rng.random() < 0.05:
            tb.set(backbone=not tb.cfg.backbone)
        if rng.random() < 0.05:
            tb.set(vlan_en=not tb.cfg.vlan_en, vlan_vid=0x123)
        if rng.random() < 0.05:
            tb.set(clock_rate=rng.choice([ONE_CYCLE_PER_NS, RATE_425, 0x1800000]))
        while len(tb.slots) > 20:
            await tb.cycle()
        if rng.random() < 0.02:
            await tb.reset(rng.randrange(1, 4))
    await tb.settle()
    for kind in (VALID, REJECTED, LATE, DUPLICATE, OVERLAP, MODE_DROP):
        assert tb.events(kind), f"event {kind:#x} never seen"
    assert len(tb.marks()) > 10
