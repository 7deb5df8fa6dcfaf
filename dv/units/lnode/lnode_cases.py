import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from sywmodel import EEP, EOP, ProtocolMap, TransportScheduler

STREAMS = 4
N_LINKS = 24
LOCAL_PORT = N_LINKS + 1
LOOKUP_CYCLES = 5
IDLE_TARGET = 170


def address_of(stream):
    return 0x40 + stream


def row_word(allow, valid, stream):
    """Schedule row as the slot engine publishes it, in the model's layout."""
    proto = (valid << 2) | stream
    return (allow << (LOCAL_PORT - 1)) | (proto << LOCAL_PORT)


class Slot:
    def __init__(self, length, allow=0, valid=0, stream=0):
        self.length = length
        self.allow = allow
        self.valid = valid
        self.stream = stream

    @property
    def row(self):
        return row_word(self.allow, self.valid, self.stream)


class Schedule:
    """Published slots back to back, with the closing flag in the last two
    cycles of each slot and the next row shown meanwhile."""

    def __init__(self, slots, synced_off=()):
        self.slots = slots
        self.synced_off = synced_off
        self.starts = []
        start = 0
        for slot in slots:
            self.starts.append(start)
            start += slot.length
        self.end = start

    def index(self, cycle):
        cycle %= self.end
        for number in range(len(self.slots) - 1, -1, -1):
            if cycle >= self.starts[number]:
                return number
        return 0

    def at(self, cycle):
        number = self.index(cycle)
        following = (number + 1) % len(self.slots)
        offset = cycle % self.end - self.starts[number]
        closing = offset >= self.slots[number].length - 2
        synced = not any(low <= cycle < high for low, high in self.synced_off)
        return self.slots[number], self.slots[following], closing, synced


class Bench:
    def __init__(self, dut, mode="off", prio=0, schedule=None, grant_chance=1.0,
                 ready_chance=1.0, rx_ready_chance=1.0, take_delay=0, lookup_spread=0):
        self.dut = dut
        self.mode = mode
        self.prio = prio
        self.schedule = schedule
        self.grant_chance = grant_chance
        self.ready_chance = ready_chance
        self.rx_ready_chance = rx_ready_chance
        self.take_delay = take_delay
        self.lookup_spread = lookup_spread
        self.lookup_need = LOOKUP_CYCLES
        self.held_in_closing = 0
        self.wait = 0
        self.delayed = 0
        self.cycle = 0
        self.history = {}
        self.sources = []
        self.sent = [[] for _ in range(STREAMS)]
        self.taken = []
        self.errors = []
        self.offer_log = []
        # port 25 model
        self.port_state = "idle"
        self.lookup = 0
        self.grant_next = False
        self.decision = None
        self.chars = []
        self.take_cycle = None
        self.last_offer = None
        # output 25 and receive streams
        self.out_queue = []
        self.out_current = None
        self.rx_beats = [[] for _ in range(STREAMS)]
        self.drop_events = 0
        self.out_stalls = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for s in range(STREAMS):
            bus = AxiStreamBus.from_prefix(dut, f"s_ln{s}_axis")
            self.sources.append(AxiStreamSource(bus, dut.clk))
            getattr(dut, f"m_ln{s}_axis_tready").value = 0
        dut.rst_n.value = 0
        dut.m_offer_ready.value = 0
        dut.offer_grant.value = 0
        dut.s_out_valid.value = 0
        dut.s_out_data.value = 0
        dut.pid_write.value = 0
        dut.pid_addr.value = 0
        dut.pid_wdata.value = 0
        dut.cfg_sched_en.value = int(self.mode != "off")
        dut.cfg_share_prio.value = int(self.mode == "priority")
        dut.cfg_prio.value = self.prio
        self.drive_schedule(0)
        for _ in range(4):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    def drive_schedule(self, cycle):
        dut = self.dut
        if self.schedule is None:
            cur, nxt, closing, synced = Slot(1, 1, 1, 0), Slot(1, 1, 1, 0), False, True
            ahead = True
        else:
            cur, nxt, closing, synced = self.schedule.at(cycle)
            ahead = self.schedule.at(cycle + 2)[3]
        dut.synced_ahead.value = int(ahead)
        dut.row_allow.value = cur.allow
        dut.next_allow.value = nxt.allow
        dut.closing.value = int(closing)
        dut.proto_cur.value = (cur.valid << 2) | cur.stream
        dut.proto_next.value = (nxt.valid << 2) | nxt.stream
        return cur, nxt, closing, synced

    def send(self, stream, data, eep, user_noise=True):
        tuser = [random.randint(0, 1) if user_noise else 0 for _ in data]
        last_beat = (len(data) - 1) // 4 * 4
        for k in range(last_beat, len(data)):
            tuser[k] = int(eep)
        self.sent[stream].append((bytes(data), eep))
        self.sources[stream].send_nowait(AxiStreamFrame(bytes(data), tuser=tuser))

    def random_packet(self, stream, length=None):
        length = length or random.randint(1, 13)
        data = [address_of(stream)] + [random.randrange(256) for _ in range(length - 1)]
        return data, random.random() < 0.3

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            cur, nxt, closing, synced = self.drive_schedule(cycle)
            dut.cfg_sched_en.value = int(self.mode != "off")
            dut.cfg_share_prio.value = int(self.mode == "priority")
            dut.cfg_prio.value = self.prio
            valid = int(dut.m_offer_valid.value)
            data = int(dut.m_offer_data.value) if valid else None
            start_ok = int(dut.start_ok.value)
            waiting = {s for s in range(STREAMS)
                       if int(getattr(dut, f"s_ln{s}_axis_tvalid").value)}
            self.history[cycle] = dict(cur=cur, nxt=nxt, closing=closing, synced=synced,
                                       waiting=waiting, valid=valid, data=data,
                                       start_ok=start_ok, mode=self.mode, prio=self.prio)
            dut.offer_grant.value = int(self.grant_next)
            dut.m_offer_ready.value = self.port_step(cycle, valid, data, start_ok)
            self.out_step()
            self.rx_step()
            if int(dut.evt.value):
                self.drop_events += 1

    def port_step(self, cycle, valid, data, start_ok):
        """Port 25: look up, request while start_ok, take the leading
        character in the grant cycle or up to take_delay cycles later (output
        stage full), then read the packet."""
        if self.port_state == "granted":
            if not valid:
                self.errors.append(f"cycle {cycle}: offer withdrawn after its grant")
                self.port_state = "idle"
                self.lookup = 0
                return 0
            if self.wait:
                self.wait -= 1
                return 0
            self.port_state = "packet"
            self.take_cycle = cycle
            self.chars = [data]
            return 1
        if self.port_state == "packet":
            if not valid or random.random() >= self.ready_chance:
                return 0
            self.chars.append(data)
            if data & 0x100:
                self.taken.append((self.take_cycle, self.decision, self.chars, cycle))
                self.port_state = "idle"
                self.lookup = 0
            return 1
        if self.grant_next:
            self.grant_next = False
            if not valid:
                self.errors.append(f"cycle {cycle}: offer withdrawn in its grant cycle")
                self.lookup = 0
                return 0
            self.wait = random.randint(0, self.take_delay)
            if self.wait:
                self.port_state = "granted"
                self.delayed += 1
                return 0
            self.port_state = "packet"
            self.take_cycle = cycle
            self.chars = [data]
            return 1
        if not valid:
            if self.last_offer is not None:
                self.offer_log.append(("withdrawn", cycle, self.last_offer))
            self.last_offer = None
            self.lookup = 0
            return 0
        if self.last_offer is None:
            self.offer_log.append(("offered", cycle, data))
            self.lookup_need = LOOKUP_CYCLES + random.randint(0, self.lookup_spread)
        elif self.last_offer != data:
            self.errors.append(f"cycle {cycle}: offer changed without a withdrawal")
        self.last_offer = data
        self.lookup += 1
        if self.lookup >= self.lookup_need and self.history[cycle]["closing"]:
            self.held_in_closing += 1
        if self.lookup >= self.lookup_need and start_ok and random.random() < self.grant_chance:
            self.grant_next = True
            self.decision = cycle
            self.last_offer = None
        return 0

    def out_step(self):
        """Output 25: characters with random gaps, held until taken."""
        dut = self.dut
        if self.out_current is None and self.out_queue and random.random() < 0.9:
            self.out_current = self.out_queue.pop(0)
        if self.out_current is None:
            dut.s_out_valid.value = 0
            return
        dut.s_out_valid.value = 1
        dut.s_out_data.value = self.out_current
        if int(dut.s_out_ready.value):
            self.out_current = None
        else:
            self.out_stalls += 1

    def rx_step(self):
        dut = self.dut
        for s in range(STREAMS):
            ready = int(random.random() < self.rx_ready_chance)
            getattr(dut, f"m_ln{s}_axis_tready").value = ready
            if ready and int(getattr(dut, f"m_ln{s}_axis_tvalid").value):
                self.rx_beats[s].append((
                    int(getattr(dut, f"m_ln{s}_axis_tdata").value),
                    int(getattr(dut, f"m_ln{s}_axis_tkeep").value),
                    int(getattr(dut, f"m_ln{s}_axis_tlast").value),
                    int(getattr(dut, f"m_ln{s}_axis_tuser").value),
                ))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    def stream_of(self, lead):
        return lead - address_of(0)

    def check_content(self):
        """Every taken packet equals the next packet sent on its stream."""
        pointer = [0] * STREAMS
        order = []
        for take, decision, chars, end in self.taken:
            stream = self.stream_of(chars[0])
            assert 0 <= stream < STREAMS, f"unknown leading character {chars[0]:#x}"
            data, eep = self.sent[stream][pointer[stream]]
            pointer[stream] += 1
            expected = list(data) + [EEP if eep else EOP]
            assert chars == expected, (
                f"stream {stream} packet {pointer[stream] - 1}: {chars} != {expected}")
            order.append(stream)
        return order

    def check_rule(self):
        """Each grant was allowed by the model with the rows and mode of the
        cycle the design judged it (the one before the request) and the sync
        state of the grant cycle, and the grant, which takes effect in the
        cycle after the request, lies inside a published slot that allows the
        stream."""
        scheduler = TransportScheduler(LOCAL_PORT)
        for take, decision, chars, end in self.taken:
            stream = self.stream_of(chars[0])
            judged = self.history[decision - 1]
            granted = decision + 1
            mode = judged["mode"]
            synced = self.history[granted]["synced"]
            ok = scheduler.may_start(stream, judged["waiting"], mode, synced,
                                     judged["cur"].row, judged["nxt"].row,
                                     judged["closing"], judged["prio"])
            assert ok, f"stream {stream} granted at {granted} against the rule"
            if mode != "off":
                assert synced, f"stream {stream} granted at {granted} while unsynchronized"
            if mode == "whole_slot":
                cur = self.history[granted]["cur"]
                assert cur.valid and cur.stream == stream, (
                    f"stream {stream} granted at {granted} in a slot of stream {cur.stream}")
            elif mode == "priority":
                assert self.history[granted]["cur"].allow, (
                    f"stream {stream} granted at {granted} in a slot without port 25")

    def check_errors(self):
        assert not self.errors, self.errors[:5]


def saturate(bench, per_stream, streams=range(STREAMS), lengths=None):
    for number in range(per_stream):
        for s in streams:
            length = lengths[number % len(lengths)] if lengths else None
            bench.send(s, *bench.random_packet(s, length))


@cocotb.test()
async def off_round_robin(dut):
    """Scheduling off, all streams saturated: strict rotation, every last-beat
    tkeep and EEP through tuser."""
    random.seed(11)
    bench = Bench(dut, mode="off", ready_chance=0.7, grant_chance=0.5)
    await bench.start()
    saturate(bench, 12, lengths=[1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 13, 16])
    await bench.cycles(4000)
    bench.check_errors()
    order = bench.check_content()
    assert len(order) == 48, f"{len(order)} packets taken"
    first = order[0]
    expected = [(first + k) % STREAMS for k in range(len(order))]
    assert order == expected, f"rotation broken: {order}"


@cocotb.test()
async def off_fairness_gaps(dut):
    """Scheduling off with gaps inside and between packets: a waiting stream
    sees at most three other packets start before its own."""
    random.seed(12)
    bench = Bench(dut, mode="off", ready_chance=0.8)
    await bench.start()
    for s in range(STREAMS):
        bench.sources[s].set_pause_generator(
            (random.random() < 0.2 for _ in iter(int, 1)))
    for _ in range(10):
        for s in random.sample(range(STREAMS), STREAMS):
            bench.send(s, *bench.random_packet(s))
    await bench.cycles(5000)
    bench.check_errors()
    order = bench.check_content()
    assert len(order) == 40
    waited = {}
    for take, decision, chars, end in bench.taken:
        stream = bench.stream_of(chars[0])
        for other in range(STREAMS):
            if other != stream and other in bench.history[decision]["waiting"]:
                waited[other] = waited.get(other, 0) + 1
                assert waited[other] <= 3, f"stream {other} passed over {waited[other]} times"
        waited[stream] = 0


def whole_slot_plan():
    slots = []
    for number in range(12):
        stream = number % STREAMS if number % 5 else (number + 1) % STREAMS
        slots.append(Slot(random.randint(150, 400), allow=0, valid=int(number % 7 != 3),
                          stream=stream))
    return Schedule(slots, synced_off=((1500, 1900),))


@cocotb.test()
async def whole_slot(dut):
    """Whole-slot mode: every packet starts in a slot of its own stream, none
    while unsynchronized, and the offer follows the slot quickly."""
    random.seed(21)
    schedule = whole_slot_plan()
    bench = Bench(dut, mode="whole_slot", schedule=schedule, ready_chance=0.9, take_delay=80)
    await bench.start()
    saturate(bench, 300)
    await bench.cycles(schedule.end * 2)
    bench.check_errors()
    order = bench.check_content()
    bench.check_rule()
    assert len(order) > 40, f"only {len(order)} packets"
    low, high = schedule.synced_off[0]
    for take, decision, chars, end in bench.taken:
        assert not (low <= decision + 1 < high), f"grant at {decision + 1} while unsynchronized"

    # start delay from slot start and gap between packets inside a slot
    worst = 0
    ends = [end for _, _, _, end in bench.taken]
    for number, start in enumerate(schedule.starts):
        slot = schedule.slots[number]
        if not slot.valid:
            continue
        for base in (start, start + schedule.end):
            if base < high and base + slot.length > low:
                continue
            takes = sorted(t for t, _, _, _ in bench.taken if base <= t < base + slot.length)
            assert takes, f"no packet in slot {number} at {base}"
            for take in takes:
                gap = take - max([base] + [e for e in ends if e <= take])
                worst = max(worst, gap)
    dut._log.info("whole-slot: worst cycles from slot start or packet end to the next start: %d",
                  worst)
    assert worst <= IDLE_TARGET

    # packets granted late in a slot run on into the next one
    crossing = [take for take, _, _, end in bench.taken
                if schedule.index(take) != schedule.index(end)]
    dut._log.info("whole-slot: packets ending in a later slot: %d", len(crossing))
    assert crossing
    dut._log.info("whole-slot: grants taken late: %d of %d", bench.delayed, len(bench.taken))
    assert bench.delayed


@cocotb.test()
async def whole_slot_withdraw(dut):
    """An offer not granted by the end of its slot is withdrawn and the next
    slot's stream is offered."""
    random.seed(22)
    schedule = Schedule([Slot(300, 0, 1, 0), Slot(300, 0, 1, 1)] * 2)
    bench = Bench(dut, mode="whole_slot", schedule=schedule, grant_chance=0.0)
    await bench.start()
    bench.send(0, *bench.random_packet(0, 6))
    bench.send(1, *bench.random_packet(1, 6))
    await bench.cycles(360)
    log = [entry for entry in bench.offer_log if entry[1] < 360]
    assert log[0][0] == "offered" and log[0][2] == address_of(0), log
    withdrawn = [entry for entry in log if entry[0] == "withdrawn"]
    assert withdrawn and 298 <= withdrawn[0][1] <= 306, log
    offered = [entry for entry in log if entry[0] == "offered" and entry[1] > withdrawn[0][1]]
    assert offered and offered[0][2] == address_of(1), log
    bench.grant_chance = 1.0
    await bench.cycles(1300)
    bench.check_errors()
    order = bench.check_content()
    assert order == [1, 0], order
    bench.check_rule()


@cocotb.test()
async def whole_slot_unsynced(dut):
    """While unsynchronized nothing starts, and an offer that start_ok never
    allowed is withdrawn at once when its slot ends."""
    random.seed(23)
    schedule = Schedule([Slot(200, 0, 1, 0), Slot(200, 0, 1, 1)], synced_off=((0, 1000),))
    bench = Bench(dut, mode="whole_slot", schedule=schedule)
    await bench.start()
    bench.send(0, *bench.random_packet(0, 6))
    bench.send(1, *bench.random_packet(1, 6))
    await bench.cycles(300)
    log = bench.offer_log
    assert [e[0] for e in log[:3]] == ["offered", "withdrawn", "offered"], log
    assert log[0][2] == address_of(0) and log[2][2] == address_of(1), log
    assert 200 <= log[1][1] <= 206, log
    assert not bench.taken
    await bench.cycles(1000)
    bench.check_errors()
    assert bench.check_content() == [1, 0]
    assert min(t for t, _, _, _ in bench.taken) >= 1000
    bench.check_rule()


@cocotb.test()
async def priority_mode(dut):
    """Priority mode with gaps: a start needs port 25 in the row and no waiting
    stream of higher priority, ties to the lower stream."""
    random.seed(31)
    prio = (1 << 0) | (1 << 2) | (3 << 4) | (0 << 6)
    slots = [Slot(random.randint(150, 300), allow=int(n % 3 != 2)) for n in range(10)]
    schedule = Schedule(slots, synced_off=((900, 1200),))
    bench = Bench(dut, mode="priority", prio=prio, schedule=schedule, ready_chance=0.9,
                  take_delay=24)
    await bench.start()
    for s in range(STREAMS):
        bench.sources[s].set_pause_generator(
            (random.random() < 0.1 for _ in iter(int, 1)))

    async def feed():
        for _ in range(60):
            for s in range(STREAMS):
                if random.random() < 0.3:
                    bench.send(s, *bench.random_packet(s))
            await bench.cycles(random.randint(20, 120))

    await feed()
    await bench.cycles(3000)
    bench.check_errors()
    order = bench.check_content()
    bench.check_rule()
    assert set(order) == set(range(STREAMS)), f"streams served: {set(order)}"
    assert all(len(bench.sent[s]) == order.count(s) for s in range(STREAMS))


async def closing_run(dut, mode, slots, periods):
    """Short packets against many slot ends: no grant falls into a following
    slot that does not allow it."""
    schedule = Schedule(slots)
    bench = Bench(dut, mode=mode, prio=0x03, schedule=schedule, lookup_spread=7)
    await bench.start()
    saturate(bench, 150 * periods, streams=(0, 1), lengths=[1, 2, 1, 3])
    await bench.cycles(schedule.end * periods)
    bench.check_errors()
    bench.check_content()
    bench.check_rule()
    dut._log.info("%s: closing cycles with a looked-up offer waiting: %d", mode,
                  bench.held_in_closing)
    assert bench.held_in_closing >= 10


@cocotb.test()
async def priority_closing(dut):
    """Priority mode with the slots alternately allowing port 25."""
    random.seed(35)
    slots = [Slot(random.randint(60, 90), allow=n % 2) for n in range(20)]
    await closing_run(dut, "priority", slots, 3)


@cocotb.test()
async def whole_slot_closing(dut):
    """Whole-slot mode with the slots alternately naming streams 0 and 1."""
    random.seed(24)
    slots = [Slot(random.randint(60, 90), valid=1, stream=n % 2) for n in range(20)]
    await closing_run(dut, "whole_slot", slots, 8)


@cocotb.test()
async def priority_withdraw(dut):
    """A waiting low-priority offer is withdrawn when a higher stream arrives."""
    random.seed(32)
    prio = (0 << 0) | (2 << 6)
    bench = Bench(dut, mode="priority", prio=prio, grant_chance=0.0)
    await bench.start()
    bench.send(0, *bench.random_packet(0, 5))
    await bench.cycles(40)
    bench.send(3, *bench.random_packet(3, 5))
    await bench.cycles(40)
    log = bench.offer_log
    assert [e[0] for e in log[:3]] == ["offered", "withdrawn", "offered"], log
    assert log[0][2] == address_of(0) and log[2][2] == address_of(3), log
    bench.grant_chance = 1.0
    await bench.cycles(200)
    bench.check_errors()
    assert bench.check_content() == [3, 0]
    bench.check_rule()


@cocotb.test()
async def priority_ties(dut):
    """Equal priorities in priority mode: the lower stream number goes first
    while both wait."""
    random.seed(33)
    bench = Bench(dut, mode="priority", prio=0xFF)
    await bench.start()
    saturate(bench, 6, streams=(1, 2, 3))
    await bench.cycles(1500)
    bench.check_errors()
    order = bench.check_content()
    assert order == [1] * 6 + [2] * 6 + [3] * 6, order
    bench.check_rule()


@cocotb.test()
async def mode_change(dut):
    """Mode changes at run time: packets in flight finish whole and offers
    follow the new rule from the change on."""
    random.seed(34)
    slots = [Slot(random.randint(150, 300), allow=int(n % 2), valid=1, stream=n % STREAMS)
             for n in range(8)]
    bench = Bench(dut, mode="off", prio=0x1B, schedule=Schedule(slots), ready_chance=0.5,
                  take_delay=24)
    await bench.start()
    saturate(bench, 60)
    for mode in ("priority", "whole_slot", "off", "whole_slot", "priority"):
        await bench.cycles(random.randint(300, 700))
        bench.mode = mode
    await bench.cycles(500)
    bench.check_errors()
    order = bench.check_content()
    modes = {bench.history[decision - 1]["mode"] for _, decision, _, _ in bench.taken}
    assert modes == {"off", "priority", "whole_slot"}, modes
    assert len(order) > 40
    bench.check_rule()


def rx_packets(count):
    packets = []
    for _ in range(count):
        kind = random.random()
        if kind < 0.03:
            chars = []
        elif kind < 0.1:
            chars = [random.randint(32, 255)]
        else:
            length = random.randint(2, 14)
            chars = [random.randint(32, 255)] + [random.randrange(256)
                                                 for _ in range(length - 1)]
        packets.append((chars, EEP if random.random() < 0.3 else EOP))
    return packets


async def rx_run(dut, seed, rx_ready_chance):
    random.seed(seed)
    bench = Bench(dut, rx_ready_chance=rx_ready_chance)
    await bench.start()
    pid_map = ProtocolMap()
    for identifier in random.sample(range(256), 80):
        valid = random.random() < 0.7
        stream = random.randrange(STREAMS)
        pid_map.set(identifier, stream, valid)
        await FallingEdge(dut.clk)
        dut.pid_write.value = 1
        dut.pid_addr.value = identifier
        dut.pid_wdata.value = ProtocolMap.word(stream, valid)
    await FallingEdge(dut.clk)
    dut.pid_write.value = 0
    for identifier in random.sample(range(256), 64):
        dut.pid_addr.value = identifier
        await FallingEdge(dut.clk)
        valid, stream = pid_map.entry(identifier)
        got = int(dut.pid_rdata.value)
        assert got == ProtocolMap.word(stream, valid), f"map entry {identifier}: {got:#x}"

    packets = rx_packets(150)
    expected = [[(0, 0x1, 1, 1)] for _ in range(STREAMS)]
    for chars, end in packets:
        bench.out_queue.extend(chars + [end])
        result = pid_map.deliver(chars, end)
        if result is not None:
            stream, beats = result
            expected[stream].extend(beats)
    await bench.cycles(6000)
    assert not bench.out_queue and bench.out_current is None, "output 25 stalled"
    for s in range(STREAMS):
        got = bench.rx_beats[s]
        assert got == expected[s], f"stream {s}: {len(got)} beats, {len(expected[s])} expected"
    drops = pid_map.discards
    assert bench.drop_events == drops, f"{bench.drop_events} drops counted, {drops} expected"
    return bench


@cocotb.test()
async def rx_map(dut):
    """Receive: map steering, invalid entries, short packets, EEP, reset beat."""
    bench = await rx_run(dut, 41, 1.0)
    dut._log.info("receive: output 25 stalls without backpressure: %d", bench.out_stalls)
    assert bench.out_stalls == 0


@cocotb.test()
async def rx_backpressure(dut):
    """Receive with a slow node: output 25 is held and nothing is lost."""
    bench = await rx_run(dut, 42, 0.3)
    dut._log.info("receive: output 25 stalls with backpressure: %d", bench.out_stalls)
    assert bench.out_stalls > 0


def first_cycle(bench, start, test):
    return next(c for c in sorted(bench.history) if c >= start and test(bench.history[c]))


@cocotb.test()
async def races_at_sync_and_mode(dut):
    """An offer waits while synchronization rises, and offers become ready
    around a change from scheduling off to whole-slot mode in a slot of
    another stream. Grants follow the sync state of their own cycle and the
    mode of two cycles before it."""
    random.seed(36)
    schedule = Schedule([Slot(1_000_000, allow=1, valid=1, stream=0)])
    bench = Bench(dut, mode="whole_slot", schedule=schedule)
    await bench.start()
    await bench.cycles(20)

    # sync rises while stream 0 waits: the grant lands exactly in the first
    # synchronized cycle
    rises = []
    for extra in range(4):
        low = bench.cycle + 2
        high = low + 60 + extra
        schedule.synced_off = ((low, high),)
        bench.send(0, *bench.random_packet(0, 6))
        await bench.cycles(120)
        grants = [decision + 1 for _, decision, _, _ in bench.taken if decision + 1 >= low]
        assert grants, f"no grant after the sync rise at {high}"
        rises.append(min(grants) - high)
    assert rises == [0] * 4, f"first grant relative to the sync rise: {rises}"

    # scheduling turned on at offsets around the moment the offer is ready;
    # the slot then belongs to stream 3
    schedule.slots[0] = Slot(1_000_000, allow=0, valid=1, stream=3)
    outcome = {}
    for delay in range(12):
        bench.mode = "off"
        await bench.cycles(40)
        start = bench.cycle
        bench.send(0, *bench.random_packet(0, 6))
        await bench.cycles(delay)
        bench.mode = "whole_slot"
        await bench.cycles(60)
        switch = first_cycle(bench, start, lambda h: h["mode"] == "whole_slot")
        grants = [decision + 1 - switch for _, decision, _, _ in bench.taken if decision >= start]
        outcome[delay] = grants[0] if grants else None
        if not grants:
            bench.mode = "off"
            await bench.cycles(80)
    await bench.cycles(100)
    bench.check_errors()
    bench.check_rule()
    dut._log.info("sync rise: first grant offsets %s; scheduling on: grant cycle from the change by "
                  "offer delay %s", rises, outcome)
    late = [g for g in outcome.values() if g is not None and g >= 0]
    assert late and max(late) <= 1, f"grants at or after the change: {outcome}"
    assert None in outcome.values(), f"every offer granted: {outcome}"
