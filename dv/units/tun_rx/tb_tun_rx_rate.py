import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import rx_drive
from rx_drive import (
    DATA_CYCLES,
    DELETED_BASE,
    GROUP_DELETED,
    GROUP_KEPT,
    KEPT_BASE,
    LOCAL,
    MAC_BEAT_CYCLES,
    MAC_BURST,
    N_LINKS,
    N_Q,
    ROUTED,
    Lookups,
    beats_of,
    check_delivered,
    check_routes,
    count_events,
    drive_beat,
    drive_lanes,
    idle_beat,
    lane_outputs,
    refill,
    reset,
)
from tunrx_model import (
    CELL_BYTES,
    CELLS,
    EEP,
    EOP,
    EV_EEP_END,
    EV_FRAME,
    EV_NO_CELL,
    EV_QUEUE_DROP,
    EV_SPILL,
    EV_SPILL_TABLE,
    EV_TIMEOUT,
    N_EVENTS,
    Route,
    RxModel,
    cells_of,
    data_record,
    frame,
)

MAX_FRAME = 1514
FRAME_HEAD = 14 + 8

# Parsing can start up to 64 beats after a frame arrives, so a packet counts as
# committed only this long after the last beat of its frame.
COMMIT_CYCLES = 400

# cells kept back from the buffer estimate for releases still in flight
CELL_MARGIN = 8

# A reader may fall idle on cells shorter than its fetch and descriptor latency,
# so no cell holds fewer characters than this.
MIN_CELL = 16

LIMIT = 1024
HOL = 1024

# multicast routes on top of the shared table
MULTI_DELETED, MULTI_KEPT = 122, 123


def route_table():
    table = rx_drive.route_table()
    table[MULTI_DELETED] = Route(0b1110000, delete=True, multi=True)
    table[MULTI_KEPT] = Route((1 << (LOCAL - 1)) | 1, multi=True)
    return table


def short_cell(lengths, skip):
    for index, n in enumerate(lengths):
        head = min(n, CELL_BYTES) - (skip if index == 0 else 0)
        tail = n % CELL_BYTES
        if head < MIN_CELL or 0 < tail < MIN_CELL:
            return True
    return False


def segments(rng, length, skip):
    """Segment lengths of up to 256 bytes, some ending inside a cell."""
    while True:
        lengths = []
        rest = length
        while rest:
            cut = min(rest, rng.choice([64, 128, 192, 256, 256, rng.randrange(MIN_CELL, 257)]))
            lengths.append(cut)
            rest -= cut
        if not short_cell(lengths, skip):
            return lengths


class Plan:
    """One packet as sent: segment lengths, deleted address byte and cells."""

    def __init__(self, queue, lengths, skip):
        self.queue = queue
        self.lengths = lengths
        self.skip = skip
        self.cells = sum(cells_of(n) for n in lengths)
        self.sent = None
        starts = set()
        offset = 0
        for n in lengths:
            for k in range(cells_of(n)):
                starts.add(max(0, offset + CELL_BYTES * k - skip))
            offset += n
        self.cell_starts = starts
        self.chars = offset - skip


class Lane(rx_drive.Lane):
    def __init__(self, queue, paced):
        super().__init__(queue, paced)
        self.stall = None
        self.grant_cycle = None
        self.plan = None
        self.masks = []
        self.cell_waited = set()
        self.run_inside = 0
        self.run_any = 0
        self.since_end = None

        # window figures
        self.moved = 0
        self.granted = 0
        self.cells_reached = 0
        self.idle_grant = 0
        self.idle_first = 0
        self.idle_start = 0
        self.idle_cell = 0
        self.idle_body = 0
        self.idle_between = 0
        self.worst_inside = 0
        self.worst_any = 0
        self.worst_turn = 0
        self.short = []


class RateBench:
    def __init__(self, dut, busy, seed, lead, window, stall=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.busy = sorted(busy)
        self.lead = lead
        self.window = window
        self.stall_queue = stall
        self.table = route_table()
        self.model = RxModel(N_LINKS, self.table)
        self.lanes = {q: Lane(q, q <= N_LINKS) for q in range(1, N_Q + 1)}
        self.rate = {q: (1 / DATA_CYCLES if q <= N_LINKS else 1.0) for q in range(1, N_Q + 1)}
        self.planned = {q: 0.0 for q in range(1, N_Q + 1)}
        self.plans = {q: [] for q in range(1, N_Q + 1)}
        self.records = deque()
        self.generate = True
        self.target = float(lead)
        self.source = 0
        self.seq = 0
        self.frames_sent = 0
        self.pending = None
        self.beats = deque()
        self.tokens = float(MAC_BURST)
        self.window_beats = 0
        self.cells_held = N_Q
        self.open_packets = 0
        self.cycle = 0
        self.pacing = True
        self.granting = False
        self.window_start = None
        self.window_end = None
        self.events = [0] * N_EVENTS
        self.lookups = Lookups(dut, self.table)

    # packets and frames
    def address(self, queue):
        if queue == ROUTED:
            choice = self.rng.choice([GROUP_KEPT, GROUP_DELETED, MULTI_DELETED, MULTI_KEPT])
            return choice, int(choice in (GROUP_DELETED, MULTI_DELETED))
        kind = self.rng.randrange(3)
        if kind == 0:
            return queue, 1
        if kind == 1:
            return KEPT_BASE + queue - 1, 0
        return DELETED_BASE + queue - 1, 1

    def new_packet(self, queue):
        rng = self.rng
        address, skip = self.address(queue)
        if rng.random() < 0.6:
            length = 64
        elif queue <= N_LINKS:
            length = rng.randrange(130, 420)
        else:
            length = rng.randrange(200, 1500)
        data = bytes([address]) + bytes(rng.randrange(256) for _ in range(length - 1))

        lengths = segments(rng, length, skip)
        plan = Plan(queue, lengths, skip)
        self.plans[queue].append(plan)
        self.planned[queue] += plan.chars / self.rate[queue]
        self.source = self.source % LOCAL + 1
        offset = 0
        for index, n in enumerate(lengths):
            last = index == len(lengths) - 1
            record = data_record(self.source, index == 0, last, data[offset : offset + n])
            self.records.append((record, cells_of(n), plan if last else None, index == 0 and not last))
            offset += n

    def fill_records(self):
        while self.generate and len(self.records) < 40:
            queue = min(self.busy, key=lambda q: self.planned[q])
            if self.planned[queue] >= self.target:
                return
            self.new_packet(queue)

    def build_frame(self):
        self.fill_records()
        if not self.records:
            return None
        size = FRAME_HEAD
        records = []
        cells = 0
        opened = 0
        plans = []
        while self.records and size + len(self.records[0][0]) <= MAX_FRAME:
            record, need, plan, opens = self.records.popleft()
            records.append(record)
            size += len(record)
            cells += need
            opened += int(opens) - int(plan is not None and len(plan.lengths) > 1)
            if plan is not None:
                plans.append(plan)
            if not self.records:
                self.fill_records()
        raw = frame(self.seq, records)
        self.seq += 1
        return raw, cells, opened, plans

    def next_frame(self):
        if self.pending is None:
            self.pending = self.build_frame()
        if self.pending is None:
            return False
        raw, cells, opened, plans = self.pending

        # hold the frame while the buffer could not take it
        if self.cells_held + max(0, self.open_packets + opened) + cells > CELLS - CELL_MARGIN:
            return False
        self.pending = None
        assert self.model.receive(raw) == "good"
        self.cells_held += cells
        self.open_packets += opened
        for chunk, last, _ in beats_of(raw):
            self.beats.append((chunk, plans if last else None))
        return True

    def mac_idle(self):
        return not self.beats and self.pending is None and not self.records

    # cycle loop
    async def start(self):
        await reset(self.dut, [LIMIT] * N_Q, HOL, (1 << N_Q) - 1, lookup_ready=1)
        cocotb.start_soon(self.loop())

    def mac_open(self):
        return True

    def drive_mac(self):
        self.tokens = refill(self.tokens)
        if not self.beats:
            self.next_frame()
        if self.mac_open() and self.beats and self.tokens >= 1:
            self.tokens -= 1
            self.beat_sent()
            chunk, plans = self.beats.popleft()
            drive_beat(self.dut, chunk, plans is not None, False)
            if self.window_start is not None and self.window_start <= self.cycle < self.window_end:
                self.window_beats += 1
            if plans is not None:
                self.frames_sent += 1
                for plan in plans:
                    plan.sent = self.cycle
        else:
            idle_beat(self.dut)

    def beat_sent(self):
        pass

    def sink_ready(self, lane):
        if lane.stall is not None and lane.stall[0] <= self.cycle < lane.stall[1]:
            return 0
        if lane.paced and self.pacing:
            return int(self.cycle >= lane.next_time)
        return 1

    async def loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive_mac()
            self.lookups.drive(self.cycle)
            drive_lanes(dut, self.lanes, self.cycle, self.sink_ready)

            await ReadOnly()
            assert int(dut.s_mac_tready.value) == 1, f"cycle {self.cycle}: s_mac_tready low"
            self.lookups.sample(self.cycle)
            count_events(dut, self.events)
            measuring = self.window_start is not None and self.window_start <= self.cycle < self.window_end
            for q, req, valid, char, route in lane_outputs(dut):
                self.step(self.lanes[q], req, valid, char, measuring, route)

    def step(self, lane, req, valid, char, measuring, route=None):
        cycle = self.cycle
        if lane.grant_at == cycle:
            lane.owned = True
            lane.grant_cycle = cycle
            lane.plan = self.plans[lane.queue][len(lane.packets)]
            lane.cell_waited = set()
            if measuring:
                lane.granted += 1
                if lane.plan.sent is None or lane.plan.sent + COMMIT_CYCLES > cycle:
                    lane.short.append(cycle)

        if not lane.owned:
            assert not valid, f"cycle {cycle}: lane {lane.queue} valid without a grant"
            granted = lane.arbitrate(cycle, req, route, blocked=not self.granting)
            if granted is not None:
                lane.masks.append(granted)
            if measuring and lane.ready:
                lane.idle_between += 1
                lane.run_any += 1
                lane.worst_any = max(lane.worst_any, lane.run_any)
            return

        if valid and lane.ready:
            if measuring:
                lane.moved += 1
                if not lane.chars and lane.since_end is not None:
                    lane.worst_turn = max(lane.worst_turn, cycle - lane.since_end)
                if lane.chars and len(lane.chars) in lane.plan.cell_starts:
                    lane.cells_reached += 1
            lane.run_inside = 0
            lane.run_any = 0
            lane.pace(cycle, char)
            if char & 0x100:
                lane.packets.append((bytes(lane.chars), char))
                lane.chars = []
                lane.owned = False
                lane.grant_at = None
                lane.free_from = cycle + 1
                lane.since_end = cycle if measuring else None
                self.cells_held -= lane.plan.cells
            else:
                lane.chars.append(char)
            return

        if measuring and lane.ready:
            lane.run_inside += 1
            lane.run_any += 1
            lane.worst_inside = max(lane.worst_inside, lane.run_inside)
            lane.worst_any = max(lane.worst_any, lane.run_any)
            index = len(lane.chars)
            if cycle == lane.grant_cycle:
                lane.idle_grant += 1
            elif index in lane.plan.cell_starts and index not in lane.cell_waited:
                lane.cell_waited.add(index)
                if index:
                    lane.idle_cell += 1
                else:
                    lane.idle_first += 1
            elif index:
                lane.idle_body += 1
            else:
                lane.idle_start += 1

    # phases
    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def run(self, settle=400):
        """Fill every busy queue by the lead, start the lanes and measure."""
        await self.start()
        await self.send_lead(more=True)
        self.granting = True
        started = self.cycle
        self.window_start = started + settle
        self.window_end = self.window_start + self.window
        if self.stall_queue is not None:
            self.lanes[self.stall_queue].stall = (self.window_start - settle // 2, self.window_end)
        while self.cycle < self.window_end:
            await self.cycles(100)
        await self.drain()

    async def send_lead(self, more):
        """Wait until the lead of every busy queue is sent and committed. With
        `more`, packets keep coming behind the lead."""
        while not (self.mac_idle() and min(self.planned[q] for q in self.busy) >= self.target):
            await self.cycles(50)
        if more:
            self.target = float("inf")
        await self.cycles(COMMIT_CYCLES)
        for q in self.busy:
            assert self.plans[q][0].sent is not None

    async def drain(self):
        """Stop the stimulus and run every sink ready until each lane has
        sent what the model delivers."""
        self.generate = False
        self.pacing = False
        waited = 0
        while waited < 200000:
            if self.mac_idle() and all(len(self.lanes[q].packets) >= len(self.model.delivered(q)) for q in range(1, N_Q + 1)):
                break
            await self.cycles(500)
            waited += 500
        await self.cycles(200)

    # checks and figures
    def check_packets(self):
        check_delivered(self.model, lambda q: self.lanes[q].packets)
        for q in range(1, N_Q + 1):
            for i, want in enumerate(self.model.delivered(q)):
                assert len(want[0]) == self.plans[q][i].chars
        check_routes(self.model, self.lanes[ROUTED].masks)
        for i in (EV_QUEUE_DROP, EV_NO_CELL, EV_SPILL, EV_SPILL_TABLE, EV_TIMEOUT, EV_EEP_END):
            assert self.events[i] == 0, f"event {i} seen {self.events[i]} times"
        assert self.events[EV_FRAME] == self.frames_sent == self.model.events[EV_FRAME]
        assert all(p[1] in (EOP, EEP) for q in self.lanes for p in self.lanes[q].packets)
        free = int(self.dut.free_cells.value)
        assert free == CELLS - N_Q, f"{free} free cells after the drain, expected {CELLS - N_Q}"

    def report(self, name):
        log = self.dut._log
        log.info(
            "%s: window of %d cycles from cycle %d, lead %d cycles, %d frames, "
            "%d MAC beats in the window of at most %.0f",
            name,
            self.window,
            self.window_start,
            self.lead,
            self.frames_sent,
            self.window_beats,
            MAC_BURST + self.window / MAC_BEAT_CYCLES,
        )
        log.info(
            "%s: lane chars line packets cells grant first start cell body between worst_in worst_any worst_turn",
            name,
        )
        for q in self.busy:
            lane = self.lanes[q]
            line = self.window / DATA_CYCLES if lane.paced else self.window
            log.info(
                "%s: %d %d %.0f %d %d %d %d %d %d %d %d %d %d %d%s",
                name,
                q,
                lane.moved,
                line,
                lane.granted,
                lane.cells_reached,
                lane.idle_grant,
                lane.idle_first,
                lane.idle_start,
                lane.idle_cell,
                lane.idle_body,
                lane.idle_between,
                lane.worst_inside,
                lane.worst_any,
                lane.worst_turn,
                " stalled" if q == self.stall_queue else "",
            )
        links = [self.lanes[q] for q in self.busy if q <= N_LINKS and q != self.stall_queue]
        if links:
            start = [lane.idle_first + lane.idle_start for lane in links]
            body = [lane.idle_cell + lane.idle_body for lane in links]
            log.info(
                "%s: %d link lanes, ready cycles without a character after the grant cycle: "
                "%d before the first character (at most %d on one lane), %d after it (at most %d), "
                "worst gap inside a packet %d, worst end marker to next character %d",
                name,
                len(links),
                sum(start),
                max(start),
                sum(body),
                max(body),
                max(lane.worst_inside for lane in links),
                max(lane.worst_turn for lane in links),
            )
        for q in (LOCAL, ROUTED):
            lane = self.lanes[q]
            if q not in self.busy:
                continue
            log.info(
                "%s: lane %d moved %d characters in %d cycles, idle inside packets %d: grant cycle %d, "
                "first cell %d, later cell starts %d of %d, elsewhere %d before the first character "
                "and %d after it; idle between packets %d",
                name,
                q,
                lane.moved,
                self.window,
                lane.idle_grant + lane.idle_first + lane.idle_start + lane.idle_cell + lane.idle_body,
                lane.idle_grant,
                lane.idle_first,
                lane.idle_cell,
                lane.cells_reached,
                lane.idle_start,
                lane.idle_body,
                lane.idle_between,
            )

    def rate_misses(self):
        """Link lanes may not leave a ready sink waiting inside a packet after
        the grant cycle. Lanes 25 and 26 may wait once before the first
        character of each cell and nowhere else after the grant cycle.

        The grant cycle is exempt because the grant is an input that a
        registered lane answers in the next cycle. A cell start may cost one
        cycle because a reader moves to a cell only once the cell's descriptor
        is in."""
        for q in self.busy:
            lane = self.lanes[q]
            assert not lane.short, f"lane {q}: stimulus short, packets granted before their commit at cycles {lane.short[:4]}"
            assert lane.moved > 0 or q == self.stall_queue, f"lane {q}: nothing moved in the window"
        misses = {group: [] for group in GROUPS}
        for q in self.busy:
            lane = self.lanes[q]
            if q == self.stall_queue:
                continue
            if lane.paced:
                start = lane.idle_first + lane.idle_start
                body = lane.idle_cell + lane.idle_body
                if start:
                    misses["link start"].append(f"lane {q} {start} cycles")
                if body:
                    misses["link body"].append(f"lane {q} {body} cycles")
            else:
                if lane.idle_start:
                    misses["local and routed start"].append(f"lane {q} {lane.idle_start} cycles")
                if lane.idle_body:
                    misses["local and routed body"].append(f"lane {q} {lane.idle_body} cycles")
        return misses

    def check_rate(self, name):
        for group, misses in self.rate_misses().items():
            if (name, group) in KNOWN_MISSES:
                assert misses, f"{name}: {group} target met, take it off the known misses"
                self.dut._log.warning("%s: known miss of the %s target: %s", name, group, ", ".join(misses))
            else:
                assert not misses, f"{name}: {group} target missed: " + ", ".join(misses)


GROUPS = ("link start", "link body", "local and routed start", "local and routed body")

# Rate targets that the design misses. They stay listed as known issues and
# do not fail the run. A listed group that meets its target fails, so the
# list has to follow the design.
KNOWN_MISSES = set()

WINDOW = 6000
LEAD = 5000


@cocotb.test()
async def every_queue_busy(dut):
    """Every queue holds packets; link lanes at 400 Mbit/s, lanes 25 and 26 at one character a cycle."""
    bench = RateBench(dut, range(1, N_Q + 1), seed=101, lead=LEAD, window=WINDOW)
    await bench.run()
    bench.report("every_queue_busy")
    bench.check_packets()
    bench.check_rate("every_queue_busy")


@cocotb.test()
async def local_and_routed_busy(dut):
    """Only queues 25 and 26 hold packets, each read at one character a cycle."""
    bench = RateBench(dut, [LOCAL, ROUTED], seed=202, lead=LEAD, window=WINDOW)
    await bench.run()
    bench.report("local_and_routed_busy")
    bench.check_packets()
    bench.check_rate("local_and_routed_busy")


@cocotb.test()
async def one_link_stalled(dut):
    """The sink of link lane 5 is stalled through the window while every other queue runs."""
    bench = RateBench(dut, range(1, N_Q + 1), seed=303, lead=LEAD, window=WINDOW, stall=5)
    await bench.run()
    bench.report("one_link_stalled")
    bench.check_packets()
    bench.check_rate("one_link_stalled")
    stalled = bench.lanes[5]
    assert stalled.moved == 0, f"stalled lane 5 moved {stalled.moved} characters"


# Minimum records: 4 bytes, one MAC beat with the record header, stored by
# the writer with one cell RAM write, as many to a frame as fit.
MIN_RECORD = 4
MIN_FRAME_RECORDS = (MAX_FRAME - FRAME_HEAD) // 8

# Each minimum record takes a cell, 0.37 a cycle at the MAC limit against
# about 0.07 a cycle that the lanes give back, so the buffer holds the lead
# and about 1,700 cycles of minimum records.
MIN_WINDOW = 1600
MIN_SETTLE = 400
MIN_LEAD = MIN_SETTLE + MIN_WINDOW + 400
MIN_BEFORE = 100

# lane state send (SYW_LANE_SEND)
LANE_SEND = 3


class MinRecordBench(RateBench):
    """Every queue holds packets of an earlier burst (the lead). The lanes then drain, link lanes at
    400 Mbit/s and lanes 25 and 26 at one character a cycle, while the MAC sends frames of minimum
    records for every queue at its contract limit from MIN_BEFORE cycles before the window to its
    end, so the writer takes the cell RAM once a beat. The beats are spaced as the token bucket
    allows (`bursts` False) or sent 8 back to back each time the bucket is full (`bursts` True)."""

    def __init__(self, dut, seed, bursts):
        super().__init__(dut, range(1, N_Q + 1), seed=seed, lead=MIN_LEAD, window=MIN_WINDOW)
        self.bursts = bursts
        self.minimum = False
        self.min_queue = 0
        self.min_records = 0
        self.run_left = 0
        self.cells_at = {}
        self.lead_packets = None
        self.left_at_end = None
        self.engine = {"cycles": 0, "writes": 0, "reads": 0, "stalls": 0, "picks": 0}
        self.visits = {q: {"picks": [], "ends": [], "bytes": 0, "lowest": None} for q in (LOCAL, ROUTED)}

    # minimum records
    def new_minimum(self):
        self.min_queue = self.min_queue % N_Q + 1
        queue = self.min_queue
        address, skip = self.address(queue)
        data = bytes([address]) + bytes(self.rng.randrange(256) for _ in range(MIN_RECORD - 1))
        plan = Plan(queue, [MIN_RECORD], skip)
        self.plans[queue].append(plan)
        self.source = self.source % LOCAL + 1
        self.records.append((data_record(self.source, True, True, data), 1, plan, False))
        self.min_records += 1

    def fill_records(self):
        if not self.minimum:
            super().fill_records()
            return
        while self.generate and len(self.records) < MIN_FRAME_RECORDS:
            self.new_minimum()

    def mac_open(self):
        """In bursts, minimum records wait for a full bucket and then go out
        MAC_BURST beats back to back."""
        if self.bursts and self.minimum:
            if self.run_left == 0 and self.tokens >= MAC_BURST:
                self.run_left = MAC_BURST
            return self.run_left > 0
        return True

    def beat_sent(self):
        self.run_left = max(0, self.run_left - 1)

    # the read engine in the window, from its flops: writer cycles, reads, held cycles and the visits
    # of queues 25 and 26 (pick, lane command cycle, bytes moved, and the fewest bytes of the packet
    # being sent left in the lane's ring before its end is in)
    async def watch_engine(self):
        dut = self.dut
        engine = dut.u_engine
        rings = {q: dut.g_lane[q - 1].u_lane for q in self.visits}
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if self.window_start is None or not self.window_start <= self.cycle < self.window_end:
                continue
            self.engine["cycles"] += 1
            self.engine["writes"] += int(engine.data_busy.value)
            self.engine["reads"] += int(engine.data_read.value)
            self.engine["stalls"] += int(engine.retry_valid_reg.value)
            self.engine["picks"] += int(engine.pick_any.value)
            grant = int(engine.pick_grant.value)
            fill = int(engine.fill.value)
            s6_queue = int(engine.s6_queue_reg.value) + 1 if int(engine.s6_valid_reg.value) else None
            for q, visits in self.visits.items():
                if grant >> (q - 1) & 1:
                    visits["picks"].append(self.cycle)
                if s6_queue == q and visits["picks"]:
                    visits["ends"].append(self.cycle)
                if fill >> (q - 1) & 1:
                    visits["bytes"] += int(engine.fill_count.value)
                ring = rings[q]
                if int(ring.state_reg.value) == LANE_SEND and not int(ring.end_reg.value) and self.lanes[q].chars:
                    held = int(ring.count_reg.value)
                    visits["lowest"] = held if visits["lowest"] is None else min(visits["lowest"], held)

    async def run(self, settle=MIN_SETTLE):
        """Fill every queue by the lead, start the lanes, send minimum records from MIN_BEFORE
        cycles before the window to its end, then drain with every sink ready."""
        await self.start()
        cocotb.start_soon(self.watch_engine())
        await self.send_lead(more=False)
        self.lead_packets = {q: len(self.plans[q]) for q in self.busy}
        self.granting = True
        self.window_start = self.cycle + settle
        self.window_end = self.window_start + self.window
        while self.cycle < self.window_start - MIN_BEFORE:
            await self.cycles(1)
        self.minimum = True
        self.cells_at["at the first minimum record"] = self.cells_held
        while self.cycle < self.window_start:
            await self.cycles(1)
        self.cells_at["window start"] = self.cells_held
        while self.cycle < self.window_end:
            await self.cycles(1)
        self.cells_at["window end"] = self.cells_held
        self.left_at_end = {q: self.lead_packets[q] - len(self.lanes[q].packets) for q in self.busy}
        await self.drain()

    # checks and figures
    def check_stimulus(self, name):
        """The MAC kept to its limit through the window, and every lane still had packets of the
        lead at the window's end, so every lane had committed packets queued throughout."""
        floor = self.window / MAC_BEAT_CYCLES * (0.98 if self.bursts else 1.0) - 2
        assert self.window_beats >= floor, (
            f"{name}: stimulus short, {self.window_beats} MAC beats in the window, below {floor:.0f} "
            "(the buffer budget held frames back)"
        )
        dry = [q for q, left in self.left_at_end.items() if left <= 0]
        assert not dry, f"{name}: stimulus short, lanes {dry} sent every packet of the lead within the window"

    def idle(self, lane):
        return lane.idle_grant + lane.idle_between + lane.idle_first + lane.idle_start + lane.idle_cell + lane.idle_body

    def idle_figures(self, name):
        """Logs every lane's idle cycles: cycles of the window in which its sink was ready and it
        showed no character, with committed packets queued for it in every cycle of the window."""
        log = self.dut._log
        log.info(
            "%s: %d minimum records, %d MAC beats in the window of %d cycles (limit %.0f, %s), cells held: %s",
            name,
            self.min_records,
            self.window_beats,
            self.window,
            self.window / MAC_BEAT_CYCLES,
            "bursts of 8" if self.bursts else "spaced",
            ", ".join(f"{k} {v}" for k, v in self.cells_at.items()),
        )
        log.info(
            "%s: lane: characters (line rate), idle cycles and fraction of the window = grant cycle + between "
            "packets + inside packets (before the first character, at cell starts, elsewhere); worst end marker "
            "to next character",
            name,
        )
        for q in self.busy:
            lane = self.lanes[q]
            log.info(
                "%s: lane %d: %d (%.0f), idle %d, %.4f = %d + %d + (%d, %d, %d); turn %d",
                name,
                q,
                lane.moved,
                self.window / DATA_CYCLES if lane.paced else self.window,
                self.idle(lane),
                self.idle(lane) / self.window,
                lane.idle_grant,
                lane.idle_between,
                lane.idle_first + lane.idle_start,
                lane.idle_cell,
                lane.idle_body,
                lane.worst_turn,
            )
        links = [self.lanes[q] for q in self.busy if q <= N_LINKS]
        worst = max(links, key=self.idle)
        log.info(
            "%s: idle fraction of the window: link lanes mean %.4f, worst %.4f (lane %d); lane 25 %.4f; lane 26 %.4f",
            name,
            sum(self.idle(lane) for lane in links) / len(links) / self.window,
            self.idle(worst) / self.window,
            worst.queue,
            self.idle(self.lanes[LOCAL]) / self.window,
            self.idle(self.lanes[ROUTED]) / self.window,
        )
        engine = self.engine
        log.info(
            "%s: read engine in the window: writer on the cell RAM %.3f of the cycles, reads %.3f, stages held "
            "for a lost read %.3f, picks %.3f",
            name,
            engine["writes"] / engine["cycles"],
            engine["reads"] / engine["cycles"],
            engine["stalls"] / engine["cycles"],
            engine["picks"] / engine["cycles"],
        )
        for q, visits in self.visits.items():
            picks = visits["picks"]
            ends = [c for c in visits["ends"] if c >= picks[0] + 6]
            latency = [end - pick for pick, end in zip(picks, ends)]
            log.info(
                "%s: queue %d: %d visits, one every %.2f cycles, %.2f bytes each, pick to lane command %.2f "
                "cycles (6 without a held stage), fewest bytes in the ring inside a packet %s",
                name,
                q,
                len(picks),
                (picks[-1] - picks[0]) / (len(picks) - 1),
                visits["bytes"] / len(picks),
                sum(latency) / len(latency),
                visits["lowest"],
            )

    def starved(self):
        """The lanes that left a ready sink without a character while committed packets were
        queued for them: the rate target of rate_misses, and for link lanes any such cycle between
        packets too (lanes 25 and 26 wait there for the crossbar's offer and grant)."""
        found = [f"{group} {', '.join(misses)}" for group, misses in self.rate_misses().items() if misses]
        between = [f"lane {q} {self.lanes[q].idle_between} cycles" for q in self.busy if q <= N_LINKS and self.lanes[q].idle_between]
        if between:
            found.append("link between packets " + ", ".join(between))
        return found


async def minimum_records(dut, name, seed, bursts):
    bench = MinRecordBench(dut, seed=seed, bursts=bursts)
    await bench.run()
    bench.report(name)
    bench.idle_figures(name)
    bench.check_packets()
    bench.check_stimulus(name)
    starved = bench.starved()
    fractions = {q: bench.idle(bench.lanes[q]) / bench.window for q in bench.busy}
    figures = (
        f"idle fraction of the window: link lanes worst {max(fractions[q] for q in range(1, LOCAL)):.4f}, "
        f"lane 25 {fractions[LOCAL]:.4f}, lane 26 {fractions[ROUTED]:.4f}"
    )
    assert not starved, f"{name}: lanes starved with committed packets queued: " + "; ".join(starved) + f" ({figures})"


@cocotb.test()
async def minimum_records_spaced(dut):
    """Every queue busy from an earlier burst while the MAC sends minimum records at its limit, a beat
    whenever the token bucket allows."""
    await minimum_records(dut, "minimum_records_spaced", 404, bursts=False)


@cocotb.test()
async def minimum_records_bursts(dut):
    """As minimum_records_spaced, with 8 beats back to back each time the token bucket is full."""
    await minimum_records(dut, "minimum_records_bursts", 505, bursts=True)
