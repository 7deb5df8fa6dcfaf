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

    def drive_mac(self):
        self.tokens = refill(self.tokens)
        if not self.beats:
            self.next_frame()
        if self.beats and self.tokens >= 1:
            self.tokens -= 1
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
        while not (self.mac_idle() and min(self.planned[q] for q in self.busy) >= self.target):
            await self.cycles(50)
        self.target = float("inf")
        await self.cycles(COMMIT_CYCLES)
        for q in self.busy:
            assert self.plans[q][0].sent is not None
        self.granting = True
        started = self.cycle
        self.window_start = started + settle
        self.window_end = self.window_start + self.window
        if self.stall_queue is not None:
            self.lanes[self.stall_queue].stall = (self.window_start - settle // 2, self.window_end)
        while self.cycle < self.window_end:
            await self.cycles(100)

        # drain with every sink ready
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
