from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import rx_drive
from rx_drive import (
    GROUP_DELETED,
    GROUP_KEPT,
    KEPT_BASE,
    LOCAL,
    MAC_BURST,
    N_LINKS,
    N_Q,
    ROUTED,
    Lookups,
    beats_of,
    check_routes,
    count_events,
    drive_beat,
    drive_lanes,
    idle_beat,
    lane_outputs,
    refill,
    reset,
    route_table,
)
from tb_tun_rx import Bench, payload
from tunrx_model import (
    CELL_BYTES,
    CELLS,
    EEP,
    EV_EEP_END,
    EV_GAP,
    EV_SPILL,
    EV_TIMEOUT,
    data_record,
    frame,
)

# A chunk asked for while the lane still holds 8 characters is in its ring
# within 61 cycles. This is the bound of the queue readers, and the engine's
# bound for queues 25 and 26 lies well inside it. A ready sink then waits at
# most 53 cycles away from a cell start, and a lane moves at least 8
# characters per 61 cycles.
FETCH_CYCLES = 58 + 3
FETCH_GAP = FETCH_CYCLES - 8
FETCH_FLOOR = 8 / FETCH_CYCLES


def address_of(queue, deleted):
    if queue == ROUTED:
        return GROUP_DELETED if deleted else GROUP_KEPT
    return queue if deleted else KEPT_BASE + queue - 1


def cell_starts(lengths, skip):
    """Indices of the delivered characters that open a cell."""
    starts = set()
    offset = 0
    for n in lengths:
        for k in range(max(1, (n + CELL_BYTES - 1) // CELL_BYTES)):
            starts.add(max(0, offset + CELL_BYTES * k - skip))
        offset += n
    return starts


def segment_records(source, data, lengths, eep=False):
    records = []
    offset = 0
    for index, n in enumerate(lengths):
        last = index == len(lengths) - 1
        records.append(data_record(source, index == 0, last, data[offset : offset + n], eep=eep and last))
        offset += n
    return records


def cut(length, size=256):
    return [min(size, length - i) for i in range(0, length, size)] or [0]


class Lane(rx_drive.Lane):
    def __init__(self, queue):
        super().__init__(queue)
        self.requesting = False
        self.request_start = None
        self.request_cycles = []
        self.packet = None

    def sink_ready(self, cycle):
        if not self.paced:
            return 1
        return int(cycle >= self.next_time)


class EngineBench(Bench):
    """Deterministic lanes, a MAC that keeps the beat contract and per-cycle records."""

    def __init__(self, dut, hol=1024, limits=None, seed=1):
        super().__init__(dut, table=route_table(), limits=limits, hol=hol, seed=seed, fast=True)
        self.lanes = {q: Lane(q) for q in range(1, N_Q + 1)}
        self.queue_frames = deque()
        self.beats = deque()
        self.beat = None
        self.tokens = float(MAC_BURST)
        self.interval = 1
        self.last_beat = -100
        self.frame_ends = []
        self.first_accept = None
        self.frames_queued = 0
        self.beat_cycles = []
        self.lookups = Lookups(dut, self.table, self.allowed)
        self.timeouts = []
        self.task = None

    # reset and the cycle loop
    async def start(self, clock=True):
        await reset(self.dut, self.limits, self.hol, self.allowed, lookup_ready=1, clock=clock)
        self.task = cocotb.start_soon(self.loop())

    def stop(self):
        self.task.cancel()

    async def loop(self):
        # cycle 0 is the first cycle with rst_n high
        while True:
            self.drive_mac()
            self.lookups.drive(self.cycle)
            drive_lanes(self.dut, self.lanes, self.cycle, lambda lane: lane.sink_ready(self.cycle))
            await ReadOnly()
            self.sample()
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    # MAC stream
    def send(self, raw, bad=False, at=0, pause=0, **kwargs):
        """Queue a frame to start at cycle `at` at the earliest and `pause` cycles after the last beat
        of the frame ahead; returns the frame's index in `frame_ends`."""
        self.queue_frames.append((raw, bad, at, pause))
        self.frames_queued += 1
        outcome = self.model.receive(raw, bad=bad, **kwargs)
        assert outcome == ("bad" if bad else "good"), f"frame {self.frames_queued - 1} is {outcome} in the model"
        return self.frames_queued - 1

    def idle(self):
        return not self.queue_frames and not self.beats and self.beat is None

    def drive_mac(self):
        self.tokens = refill(self.tokens)
        if self.beat is not None:
            return
        if not self.beats and self.queue_frames:
            raw, bad, at, pause = self.queue_frames[0]
            after = self.frame_ends[-1] + pause if self.frame_ends else 0
            if self.cycle >= max(at, after):
                self.queue_frames.popleft()
                self.beats.extend(beats_of(raw, bad))
        if self.beats and self.tokens >= 1 and self.cycle - self.last_beat >= self.interval:
            self.beat = self.beats.popleft()
            drive_beat(self.dut, *self.beat)
        else:
            idle_beat(self.dut)

    def sample(self):
        dut = self.dut
        cycle = self.cycle
        tready = int(dut.s_mac_tready.value)
        if cycle >= 1:
            assert tready == 1, f"cycle {cycle}: s_mac_tready low out of reset"
        if self.beat is not None and tready:
            if self.first_accept is None:
                self.first_accept = cycle
            self.tokens -= 1
            self.last_beat = cycle
            self.beat_cycles.append(cycle)
            if self.beat[1]:
                self.frame_ends.append(cycle)
            self.beat = None
        self.lookups.sample(cycle)
        evt = count_events(dut, self.events)
        if evt >> EV_TIMEOUT & 1:
            self.timeouts.append(cycle)
        for q, req, valid, char, route in lane_outputs(dut):
            self.step(self.lanes[q], req, valid, char, route)

    def step(self, lane, req, valid, char, route=None):
        cycle = self.cycle
        q = lane.queue
        if lane.grant_at == cycle:
            lane.owned = True
            lane.grant_at = None
            lane.packet = {"grant": cycle, "request": lane.request_start, "cycles": [], "idle_start": 0, "idle_body": 0}

        # request time for the head-of-line timer
        if not lane.owned and req and not lane.requesting:
            lane.request_start = cycle
        if lane.requesting and (not req or lane.owned):
            lane.request_cycles.append((lane.request_start, cycle))
        lane.requesting = bool(req) and not lane.owned and lane.grant_at is None

        if not lane.owned:
            assert not valid, f"cycle {cycle}: lane {q} valid without a grant"
            granted = lane.arbitrate(cycle, req, route, blocked=q in self.hold)
            if granted is not None:
                self.masks.append(granted)
            return

        packet = lane.packet
        if valid and lane.ready:
            packet["cycles"].append(cycle)
            lane.pace(cycle, char)
            if char & 0x100:
                packet["end"] = cycle
                self.out[q].append((bytes(lane.chars), char))
                lane.packets.append(packet)
                lane.chars = []
                lane.owned = False
                lane.free_from = cycle + 1
            else:
                lane.chars.append(char)
        elif lane.ready and cycle > packet["grant"]:
            if lane.chars:
                packet["idle_body"] += 1
            else:
                packet["idle_start"] += 1

    # waiting
    async def cycles(self, n):
        await ClockCycles(self.dut.clk, n)

    def delivered(self, queues=None):
        if queues is None:
            queues = range(1, N_Q + 1)
        return all(len(self.out[q]) >= len(self.model.delivered(q)) for q in queues)

    async def settle(self, limit=100000, queues=None, tail=40):
        """Wait until the MAC is idle and every expected packet has left."""
        waited = 0
        while not (self.idle() and self.delivered(queues)) and waited < limit:
            await self.cycles(10)
            waited += 10
        await self.cycles(tail)

    async def until(self, condition, limit, what):
        waited = 0
        while not condition():
            assert waited < limit, f"cycle {self.cycle}: no {what} within {limit} cycles"
            await self.cycles(1)
            waited += 1

    def check_idle(self, what):
        free = int(self.dut.free_cells.value)
        assert free == CELLS - N_Q, f"{what}: {free} free cells on an idle receiver, expected {CELLS - N_Q}"
        for q, lane in self.lanes.items():
            assert not lane.owned and not lane.requesting, f"{what}: lane {q} still busy with no packet queued"

    def check_masks(self):
        check_routes(self.model, self.masks)

    def pace_links(self):
        """Sinks of the link lanes take characters at the 400 Mbit/s line rate."""
        for q in range(1, N_LINKS + 1):
            self.lanes[q].paced = True

    async def settle_idle(self, what):
        """Wait until every packet has left, then check the packets against
        the model and the receiver for idle."""
        await self.settle()
        self.check()
        self.check_idle(what)

    def forget(self, queue):
        """Take the spilled packet, the next one the lane has not sent, from the model."""
        return self.model.queues[queue].pop(len(self.out[queue]))


def gaps(cycles, starts=()):
    """Longest wait between characters away from cell starts and at them."""
    inside = 0
    at_start = 0
    for index in range(1, len(cycles)):
        wait = cycles[index] - cycles[index - 1] - 1
        if index in starts:
            at_start = max(at_start, wait)
        else:
            inside = max(inside, wait)
    return inside, at_start


SIZES = (1, 7, 8, 9, 15, 16, 17, 31, 32, 33, 63, 64, 65, 130)


@cocotb.test()
async def back_to_back_visits(dut):
    """One queue busy at a time, read as fast as its sink allows: packets of every size around the
    chunk, word and cell, with and without a deleted address byte, alone and with a committed
    packet behind. Lane 2 has a 400 Mbit/s sink, the others take a character every cycle."""
    bench = EngineBench(dut)
    await bench.start()
    log = dut._log
    rng = bench.rng
    seq = 0
    source = 0
    bench.lanes[2].paced = True
    for queue in (1, 2, LOCAL, ROUTED):
        figures = []
        for size in SIZES:
            for deleted in (False, True):
                address = address_of(queue, deleted)
                source = source % LOCAL + 1
                first = payload(rng, address, size)
                bench.send(frame(seq, [data_record(source, True, True, first)]))
                seq += 1
                await bench.settle_idle(f"queue {queue}, {size} bytes alone")
                alone = bench.lanes[queue].packets[-1]

                second = payload(rng, address, size)
                bench.send(frame(seq, [data_record(source, True, True, first), data_record(LOCAL - source + 1, True, True, second)]))
                seq += 1
                await bench.settle_idle(f"queue {queue}, {size} bytes with a packet behind")
                pair = bench.lanes[queue].packets[-2:]
                turn = pair[1]["cycles"][0] - pair[0]["end"]
                chars = size - int(deleted) + 1
                figures.append(f"{size}{'d' if deleted else ''}:{alone['end'] - alone['grant']}/{turn}/{chars / (pair[1]['end'] - pair[0]['grant'] + 1) * 2:.2f}")
        log.info("queue %d, size[d = deleted]:grant to end marker/end marker to next character/characters a cycle for two packets: %s", queue, " ".join(figures))
    bench.check_masks()


async def spill(bench, queue, hol):
    """Wait for the head-of-line timeout of the held queue and check when it came."""
    lane = bench.lanes[queue]
    count = len(bench.timeouts)
    requests = len(lane.request_cycles)
    await bench.until(lambda: len(bench.timeouts) > count, hol * 64 + 200, f"timeout on queue {queue}")
    await bench.until(lambda: len(lane.request_cycles) > requests and not lane.requesting, 10, f"request drop on queue {queue}")
    start, end = lane.request_cycles[-1]
    held = end - start
    assert (hol - 1) * 64 <= held <= hol * 64, f"queue {queue}: request held {held} cycles before the spill, HOL {hol}"
    return held


@cocotb.test()
async def spill_then_idle(dut):
    """A packet spilled by the head-of-line timeout as the queue's last packet, then an idle queue and
    a new packet; also spilled packets of several cells, with an open tail and with a packet behind."""
    hol = 2
    bench = EngineBench(dut, hol=hol)
    await bench.start()
    log = dut._log
    rng = bench.rng
    seq = 0
    spilled = 0
    held = []
    for queue in (2, LOCAL, ROUTED):
        address = address_of(queue, False)
        source = queue % LOCAL + 1

        # one and five cells, last in the queue
        for size in (20, 300):
            bench.hold.add(queue)
            bench.send(frame(seq, segment_records(source, payload(rng, address, size), cut(size))))
            seq += 1
            held.append(await spill(bench, queue, hol))
            bench.forget(queue)
            spilled += 1
            await bench.cycles(1000)
            bench.check_idle(f"queue {queue}, {size}-byte packet spilled")
            bench.hold.discard(queue)
            bench.send(frame(seq, [data_record(source, True, True, payload(rng, address, 40))]))
            seq += 1
            await bench.settle_idle(f"queue {queue}, packet after the spill")

        # spilled while its tail is still to come
        bench.hold.add(queue)
        data = payload(rng, address, 400)
        records = segment_records(source, data, [100, 200, 100])
        bench.send(frame(seq, records[:1]))
        seq += 1
        held.append(await spill(bench, queue, hol))
        bench.forget(queue)
        spilled += 1
        bench.hold.discard(queue)
        await bench.cycles(300)
        bench.send(frame(seq, records[1:2]))
        bench.send(frame(seq + 1, records[2:]))
        seq += 2
        await bench.settle()
        await bench.cycles(500)
        bench.check()
        bench.check_idle(f"queue {queue}, spilled packet with an open tail")
        bench.send(frame(seq, [data_record(source, True, True, payload(rng, address, 70))]))
        seq += 1
        await bench.settle_idle(f"queue {queue}, packet after the open spill")

        # spilled with a committed packet behind
        bench.hold.add(queue)
        bench.send(frame(seq, [data_record(source, True, True, payload(rng, address, 90)), data_record(source, True, True, payload(rng, address, 33))]))
        seq += 1
        held.append(await spill(bench, queue, hol))
        bench.forget(queue)
        spilled += 1
        bench.hold.discard(queue)
        await bench.settle_idle(f"queue {queue}, packet behind a spill")

    assert bench.events[EV_TIMEOUT] == spilled, f"{bench.events[EV_TIMEOUT]} timeouts counted, {spilled} packets spilled"
    assert bench.events[EV_SPILL] == 0
    bench.check_masks()
    log.info("spill_then_idle: %d packets spilled, requests held %s cycles (HOL %d)", spilled, held, hol)


def reset_groups():
    """Queues of the first frame after each reset, input 26 in every group."""
    others = list(range(1, LOCAL + 1))
    return [others[i : i + 4] + [ROUTED] for i in range(0, len(others), 4)]


@cocotb.test()
async def frame_at_reset(dut):
    """Frames offered from the first cycle after reset: a frame of one beat burst with packets for five
    queues, input 26 among them, then a frame with a packet for every queue. The reset comes from idle
    or with packets in flight."""
    log = dut._log
    bench = None
    figures = []
    rounds = [(group, offset, False) for group in reset_groups() for offset in (0, 3)]
    rounds += [(reset_groups()[0], 0, True), (reset_groups()[-1], 1, True)]
    for round_index, (group, offset, busy) in enumerate(rounds):
        if bench is not None:
            if busy:
                # packets in flight at the reset
                bench.pace_links()
                source = 0
                records = []
                for q in range(1, N_Q + 1):
                    source = source % LOCAL + 1
                    records.append(data_record(source, True, True, payload(bench.rng, address_of(q, q % 2 == 0), 48)))
                ends = len(bench.frame_ends)
                bench.send(frame(bench.seq, records))
                await bench.until(lambda: len(bench.frame_ends) > ends, 2000, "frame before the reset")
                await bench.cycles(150)
                assert any(lane.chars for lane in bench.lanes.values()), "no packet in flight at the reset"
            bench.stop()
        bench = EngineBench(dut, seed=round_index + 1)
        await bench.start(clock=round_index == 0)
        rng = bench.rng

        # five records of up to 4 bytes fill the 8 beats the MAC may burst
        records = []
        for index, q in enumerate(group):
            records.append(data_record(index + 1, True, True, payload(rng, address_of(q, index % 2 == 0), 1 + (index + round_index) % 4)))
        raw = frame(0, records)
        assert len(raw) <= 8 * MAC_BURST
        bench.send(raw, at=offset)
        source = 0
        records = []
        for q in range(1, N_Q + 1):
            source = source % LOCAL + 1
            records.append(data_record(source, True, True, payload(rng, address_of(q, q % 2 == 1), 13)))
        bench.send(frame(1, records))
        bench.seq = 2
        await bench.settle_idle(f"round {round_index}")
        bench.check_masks()
        last = max(p["end"] for q in range(1, N_Q + 1) for p in bench.lanes[q].packets)
        figures.append(
            f"queues {','.join(map(str, group))} at {offset}{' after traffic' if busy else ''}: first beat {bench.first_accept}, "
            f"last beats {bench.frame_ends[0]} and {bench.frame_ends[1]}, last end marker {last}"
        )
    log.info("frame_at_reset, cycle 0 is the first with rst_n high: %s", "; ".join(figures))


@cocotb.test()
async def writer_phase(dut):
    """One lane read while minimum records for a held queue reach the MAC at fixed intervals, so the
    writer takes the cell RAM periodically."""
    log = dut._log
    held = 1
    limits = [256] * N_Q
    limits[held - 1] = 1000
    bench = EngineBench(dut, limits=limits)
    await bench.start()
    rng = bench.rng
    seq = 0
    results = []
    for queue, size, window in ((ROUTED, 1000, 600), (2, 400, 1500)):
        lane = bench.lanes[queue]
        lane.paced = queue <= N_LINKS
        source = 2
        for interval in (2, 3, 4, 5, 6):
            bench.hold.update({queue, held})
            data = payload(rng, address_of(queue, False), size)
            lengths = cut(size, 250)
            bench.send(frame(seq, segment_records(source, data, lengths)))
            seq += 1
            await bench.settle(tail=300, queues=[])

            # minimum records at one beat per interval, and the lane let go
            count = (window + 400) // interval + 16
            records = [data_record(1, True, True, bytes([held, 1, 2, 3])) for _ in range(count)]
            for start in range(0, count, 180):
                bench.send(frame(seq, records[start : start + 180]))
                seq += 1
            bench.interval = interval
            bench.hold.discard(queue)
            await bench.until(lambda: lane.owned and lane.chars, 2000, f"first character on lane {queue}")
            opened = bench.cycle + 50
            await bench.until(lambda: bench.cycle >= opened + window, window + 100, "window end")
            packet = lane.packet
            moved = sum(1 for c in packet["cycles"] if opened <= c < opened + window)
            beats = sum(1 for c in bench.beat_cycles if opened <= c < opened + window)
            inside = [c for c in packet["cycles"] if opened <= c < opened + window]
            longest, _ = gaps(inside)
            idle = packet["idle_body"]
            mac_busy = not bench.idle()
            await bench.settle(queues=[queue])
            bench.interval = 1
            bench.hold.discard(held)
            await bench.settle_idle(f"lane {queue}, interval {interval}")
            results.append(f"lane {queue}, beat every {interval}: {moved / window:.3f} a cycle, longest wait {longest}, {beats} beats in the window")
            assert mac_busy, f"lane {queue}, interval {interval}: records ran out before the window ended"
            if lane.paced:
                assert idle == 0, f"lane {queue}, records every {interval} cycles: sink ready without a character {idle} times inside the packet"
            else:
                assert moved / window >= FETCH_FLOOR, (
                    f"lane {queue}, records every {interval} cycles: {moved} characters in {window} cycles, floor {FETCH_FLOOR:.3f} a cycle"
                )
        lane.paced = False
    log.info("writer_phase, characters a cycle in the window: %s", "; ".join(results))
    bench.check_masks()


def random_cut(rng, length):
    lengths = []
    while length:
        n = min(length, rng.choice([1, 3, 8, 64, 65, 100, 256, rng.randrange(1, 257)]))
        lengths.append(n)
        length -= n
    return lengths


@cocotb.test()
async def refused_then_commit(dut):
    """Long packets of several sources cut into segments across frames, read in cut-through on lanes
    25, 26 and a link, with the next commit at every cycle offset from the lane catching up; then open
    packets ended by a sequence gap."""
    log = dut._log
    bench = EngineBench(dut)
    await bench.start()
    rng = bench.rng
    queues = {LOCAL: 1, ROUTED: 2, 2: 3}
    seq = 0
    index = 0
    early = {q: 0 for q in queues}
    for deleted in (False, True):
        pending = {}
        last_frame = {}
        for q, source in queues.items():
            data = payload(rng, address_of(q, deleted), rng.randrange(900, 1500))
            pending[q] = deque(segment_records(source, data, random_cut(rng, len(data))))
        first_packet = {q: len(bench.model.queues[q]) for q in queues}
        while any(pending.values()):
            order = list(queues)
            rng.shuffle(order)
            records = []
            for q in order:
                if pending[q]:
                    records.append(pending[q].popleft())
                    if not pending[q]:
                        last_frame[q] = bench.frames_queued
            pause = index % 13 + (150 if index % 3 else 0)
            bench.send(frame(seq, records), pause=pause)
            seq += 1
            index += 1
        await bench.settle_idle(f"interleaved segments, deleted address {deleted}")
        for q in queues:
            packet = bench.lanes[q].packets[first_packet[q]]
            commit = bench.frame_ends[last_frame[q]]
            early[q] += sum(1 for c in packet["cycles"] if c < commit)

    # the successor in the last frame of the stream, committed at every offset
    for offset in range(13):
        heads = []
        tails = []
        for q, source in queues.items():
            data = payload(rng, address_of(q, offset % 2 == 1), 140 + offset)
            head, tail = segment_records(source, data, [40 + offset, 100])
            heads.append(head)
            tails.append(tail)
        bench.send(frame(seq, heads))
        bench.send(frame(seq + 1, tails), pause=300 + offset)
        seq += 2
        await bench.settle(limit=5000)
        bench.check()
        bench.check_idle(f"last frame at offset {offset}")

    # open packets ended by a lost frame
    ended = []
    for pause in (0, 600):
        for q, source in queues.items():
            data = payload(rng, address_of(q, False), 200)
            bench.send(frame(seq, segment_records(source, data, [120, 80])[:1]))
            ended.append((q, len(bench.model.queues[q]) - 1))
            seq += 1
        for q, source in queues.items():
            bench.send(frame(seq, [data_record(source, False, False, bytes(range(80)))]), pause=pause)
            seq += 1
        bench.send(frame(seq + 1, [data_record(source, True, True, payload(rng, address_of(q, True), 30)) for q, source in queues.items()]), pause=pause)
        seq += 2
        await bench.settle_idle(f"sequence gap after a pause of {pause}")
    for q, i in ended:
        assert bench.out[q][i][1] == EEP, f"queue {q} packet {i}: ended by the gap without EEP"
    assert bench.events[EV_GAP] == 2 and bench.events[EV_EEP_END] == 2 * len(queues)
    bench.check_masks()
    log.info("refused_then_commit: characters sent before the last segment's frame ended, per queue: %s", early)


@cocotb.test()
async def head_burst(dut):
    """Queue 25 streams a long packet at one character a cycle while frames commit a first segment for
    every link."""
    log = dut._log
    bench = EngineBench(dut)
    await bench.start()
    rng = bench.rng
    bench.pace_links()
    lane = bench.lanes[LOCAL]
    seq = 0
    figures = []
    for size in (1400, 1000):
        lengths = cut(size)
        bench.hold.add(LOCAL)
        bench.send(frame(seq, segment_records(1, payload(rng, LOCAL, size), lengths)))
        seq += 1
        await bench.settle(queues=[], tail=300)
        first = len(bench.out[LOCAL])
        bench.hold.discard(LOCAL)
        await bench.until(lambda: lane.owned and lane.chars, 2000, "first character on lane 25")
        await bench.cycles(50)
        for _ in range(2):
            records = []
            for q in range(1, N_LINKS + 1):
                records.append(data_record(q % LOCAL + 1, True, True, payload(rng, address_of(q, q % 2 == 0), 56)))
            bench.send(frame(seq, records))
            seq += 1
        await bench.settle_idle(f"head burst behind a {size}-byte packet")
        packet = bench.lanes[LOCAL].packets[first]
        inside, at_start = gaps(packet["cycles"][:-1], cell_starts(lengths, 1))
        links = [p for q in range(1, N_LINKS + 1) for p in bench.lanes[q].packets[-2:]]
        body = max(p["idle_body"] for p in links)
        start = max(p["idle_start"] for p in links)
        figures.append(
            f"{size} bytes on lane 25: {len(packet['cycles'])} characters in {packet['end'] - packet['grant']} cycles, "
            f"longest wait {inside} inside a cell and {at_start} at a cell start; link lanes: most idle ready cycles "
            f"{start} before the first character and {body} after it"
        )
        assert inside <= FETCH_GAP, f"lane 25 waited {inside} cycles inside a cell, bound {FETCH_GAP}"
        assert body == 0, f"a link lane left its ready sink without a character {body} times inside a packet"
    log.info("head_burst: %s", "; ".join(figures))


@cocotb.test()
async def waiting_lanes(dut):
    """Input 26 streams a long packet at one character a cycle while every link lane waits in
    cut-through for the next segment of its packet."""
    log = dut._log
    bench = EngineBench(dut)
    await bench.start()
    rng = bench.rng
    lane = bench.lanes[ROUTED]
    seq = 0

    # first segments for every link, the rest held back
    tails = []
    records = []
    for q in range(1, N_LINKS + 1):
        source = q % LOCAL + 1
        data = payload(rng, q, 300)
        head, tail = segment_records(source, data, [44, 256])
        records.append(head)
        tails.append(tail)
        if len(records) == 16:
            bench.send(frame(seq, records))
            seq += 1
            records = []
    if records:
        bench.send(frame(seq, records))
        seq += 1
    await bench.settle(queues=[], tail=1000)
    for q in range(1, N_LINKS + 1):
        assert len(bench.lanes[q].chars) == 43, f"lane {q}: {len(bench.lanes[q].chars)} of 43 committed characters sent"

    # the stream, then the tails
    size = 1400
    lengths = cut(size)
    bench.send(frame(seq, segment_records(LOCAL, payload(rng, GROUP_DELETED, size), lengths)))
    seq += 1
    await bench.settle(queues=[ROUTED])
    packet = lane.packets[-1]
    inside, at_start = gaps(packet["cycles"][:-1], cell_starts(lengths, 1))
    rate = len(packet["cycles"]) / (packet["end"] - packet["grant"])
    for start in range(0, len(tails), 5):
        bench.send(frame(seq, tails[start : start + 5]))
        seq += 1
    await bench.settle_idle("waiting lanes")
    bench.check_masks()
    log.info(
        "waiting_lanes: %d link lanes waiting, input 26 sent %d characters at %.3f a cycle, longest wait %d inside a cell and %d at a cell start",
        N_LINKS,
        len(packet["cycles"]),
        rate,
        inside,
        at_start,
    )
    assert inside <= FETCH_GAP, f"input 26 waited {inside} cycles inside a cell, bound {FETCH_GAP}"
    assert rate >= FETCH_FLOOR, f"input 26 moved {rate:.3f} characters a cycle, floor {FETCH_FLOOR:.3f}"


@cocotb.test()
async def refused_then_waiting(dut):
    """A link lane waits in cut-through for the second segment of its packet: once its successor
    read is refused, the queue gets no visit until the next commit, and the packet then completes."""
    bench = EngineBench(dut)
    await bench.start()
    rng = bench.rng
    engine = dut.u_engine
    queue = 1
    lane = bench.lanes[queue]

    # first segment committed, the second held back
    data = payload(rng, queue, 300)
    head, tail = segment_records(queue % LOCAL + 1, data, [44, 256])
    bench.send(frame(0, [head]))
    await bench.settle(queues=[], tail=300)
    assert len(lane.chars) == 43, f"lane {queue}: {len(lane.chars)} of 43 committed characters sent"

    # no frame arrives, so nothing commits
    visits = 0
    for _ in range(500):
        await RisingEdge(dut.clk)
        await ReadOnly()
        visits += int(engine.pick_grant.value) >> (queue - 1) & 1
    assert visits == 0, f"queue {queue} picked {visits} times while waiting for a commit"

    bench.send(frame(1, [tail]))
    await bench.settle_idle("waiting queue after the commit")


def stage_watch(bench, held, literal):
    """Cycles in which a visit waits for the cell RAM while four more are in flight (the event of the
    engine checker's cover point c_every_stage_busy): retry, s4, s3, s2 and s1 valid. The checker's
    port stage_valid is {s5, retry, s4, s3, s2, s1}, read here beside the engine's stage flops. The
    cover property itself is &stage_valid[5:1], counted apart in `literal`."""
    dut = bench.dut
    engine = dut.u_engine
    check = engine.u_check
    flops = (engine.s1_valid_reg, engine.s2_valid_reg, engine.s3_valid_reg, engine.s4_valid_reg, engine.retry_valid_reg)

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            stages = int(check.stage_valid.value)
            waiting = stages & 0x1F == 0x1F
            assert waiting == all(int(f.value) for f in flops), (
                f"cycle {bench.cycle}: checker stage_valid {stages:06b} differs from the engine's stage flops"
            )
            if waiting:
                item = int(engine.retry_item_reg.value)
                held.append((bench.cycle, item & 0x1F, item >> 5 & 1))
            if stages >> 1 == 0x1F:
                literal.append(bench.cycle)

    return cocotb.start_soon(watch())


@cocotb.test()
async def head_burst_writer(dut):
    """A frame commits a first segment for every queue, and the next frame's minimum records reach the
    writer while the engine picks the head visits one a cycle: the writer takes the cell RAM once a
    beat, every 2 to 3 cycles, and a visit held for it has four more in flight behind it (the event of
    c_every_stage_busy). The pause between the frames and the first segments' sizes are swept."""
    log = dut._log
    bench = EngineBench(dut)
    await bench.start()
    rng = bench.rng
    bench.pace_links()
    hits = []
    literal = []
    stage_watch(bench, hits, literal)
    seq = 0
    figures = []
    for round_index, (size, pause) in enumerate((s, p) for s in (13, 40, 64) for p in (0, 2, 5, 9, 30)):
        before = len(hits)

        # first segments for every queue, then minimum records for every queue
        source = 0
        heads = []
        for q in range(1, N_Q + 1):
            source = source % LOCAL + 1
            heads.append(data_record(source, True, True, payload(rng, address_of(q, (q + round_index) % 2 == 0), size)))
        bench.send(frame(seq, heads))
        records = []
        for index in range(150):
            q = index % N_Q + 1
            source = source % LOCAL + 1
            records.append(data_record(source, True, True, payload(rng, address_of(q, index % 3 == 0), 4)))
        bench.send(frame(seq + 1, records), pause=pause)
        seq += 2
        await bench.settle_idle(f"round {round_index}")
        figures.append(f"{size}/{pause}:{len(hits) - before}")
    bench.check_masks()
    log.info(
        "head_burst_writer: cycles with a visit held for the writer and four more in flight, "
        "per round (first segment bytes/pause in cycles:cycles): %s; %d in all, %d of them head visits, "
        "first (cycle, queue) %s; cycles with &stage_valid[5:1] (s5 with the held visit): %d",
        " ".join(figures),
        len(hits),
        sum(h for _, _, h in hits),
        [(c, q + 1) for c, q, _ in hits[:4]],
        len(literal),
    )
    assert hits, "no visit held for the cell RAM with four more in flight (c_every_stage_busy not reached)"
    assert any(head for _, _, head in hits), "no head visit held for the cell RAM with four more in flight"


class StalledLane(Lane):
    """A sink that takes a character a cycle, with stalls of 1 to 40 cycles at random while `stalling`."""

    def __init__(self, queue, rng):
        super().__init__(queue)
        self.rng = rng
        self.stalling = True
        self.stall_until = 0

    def sink_ready(self, cycle):
        if cycle < self.stall_until:
            return 0
        if self.stalling and self.rng.random() < 0.03:
            self.stall_until = cycle + self.rng.randrange(1, 41)
            return 0
        return 1


def pair_frames(rng, count, minimum):
    """Frames of packets for queues 25 and 26, each followed by up to `minimum` - 1 minimum records
    for the links."""
    special = (1, 2, 8, 9, 15, 16, 17, 24, 31, 32, 33, 63, 64, 65, 129)
    frames = []
    records = []
    source = 0
    while len(frames) < count:
        queue = rng.choice((LOCAL, ROUTED))
        length = rng.choice(special) if rng.random() < 0.4 else rng.randrange(1, 301)
        lengths = []
        rest = length
        while rest:
            lengths.append(min(rest, rng.choice([1, 3, 8, 16, 17, 40, 64, 65, 100, rng.randrange(1, 101)])))
            rest -= lengths[-1]
        source = source % LOCAL + 1
        packet = segment_records(source, payload(rng, address_of(queue, rng.random() < 0.5), length), lengths)
        if sum(map(len, packet)) > 1400:
            continue
        for _ in range(rng.randrange(minimum)):
            source = source % LOCAL + 1
            link = rng.randrange(1, N_LINKS + 1)
            packet.append(data_record(source, True, True, payload(rng, address_of(link, rng.random() < 0.5), 4)))
        if sum(map(len, records + packet)) > 1400:
            frames.append(records)
            records = []
        records += packet
    return frames


# events of the engine checker's pair cover points and of the lane checker's, by name
PAIR_EVENTS = (
    "c_pair_full",
    "c_pair_crossing",
    "c_pair_to_cell_end",
    "c_pair_end",
    "c_pair_short_of_room",
    "c_pair_head",
    "c_pair_behind_end",
    "c_pair_wraps",
)


def pair_watch(bench, counts, sizes):
    """Counts the cycles of each pair cover point, read from the checkers' ports, and the fill sizes
    that lanes 25 and 26 take."""
    dut = bench.dut
    check = dut.u_engine.u_check
    lanes = {q: dut.g_lane[q - 1].u_lane.u_check for q in (LOCAL, ROUTED)}

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(check.s3_valid.value) and int(check.move.value):
                paired = int(check.paired.value)
                size = int(check.size.value)
                pos = int(check.current_pos.value)
                to_end = size == int(check.current_count.value) - pos
                finish = int(check.finish_now.value)
                counts["c_pair_full"] += paired and size == 16
                counts["c_pair_crossing"] += paired and int(check.crossing.value)
                counts["c_pair_to_cell_end"] += paired and to_end and not finish
                counts["c_pair_end"] += paired and finish
                counts["c_pair_short_of_room"] += int(check.pair_fits.value) and not paired
            if int(check.s5_valid.value) and int(check.s5_head.value):
                counts["c_pair_head"] += int(check.head_chunk.value) > 8
            for q, lane in lanes.items():
                if int(lane.fill.value):
                    count = int(lane.fill_count.value)
                    sizes[q][count] = sizes[q].get(count, 0) + 1
                    counts["c_pair_behind_end"] += count > 8 and int(lane.to_ahead.value)
                    counts["c_pair_wraps"] += count > 8 and int(lane.tail.value) + count > 32

    return cocotb.start_soon(watch())


@cocotb.test()
async def paired_chunks(dut):
    """Queues 25 and 26 read two chunks a visit where the lane has room: packets of 1 to 300 bytes in
    segments of 1 to 100 bytes, with and without a deleted address byte, with minimum records for the
    links between them. The sinks first stall at random, so that the ring room cuts pairs to one
    chunk and the next packet loads behind the end. Then queued packets are read at a character a
    cycle while minimum records stream at the MAC limit and the writer holds visits back. Every packet
    is compared with the model and every pair case must occur."""
    log = dut._log
    bench = EngineBench(dut, seed=7)
    rng = bench.rng
    for q in (LOCAL, ROUTED):
        bench.lanes[q] = StalledLane(q, rng)
    await bench.start()
    counts = {name: 0 for name in PAIR_EVENTS}
    sizes = {LOCAL: {}, ROUTED: {}}
    pair_watch(bench, counts, sizes)
    seq = 0
    for records in pair_frames(rng, 12, 8):
        bench.send(frame(seq, records))
        seq += 1
    await bench.settle()

    # queued packets read at full speed while minimum records stream at the MAC limit
    for q in (LOCAL, ROUTED):
        bench.lanes[q].stalling = False
        bench.hold.add(q)
    for records in pair_frames(rng, 8, 1):
        bench.send(frame(seq, records))
        seq += 1
    await bench.settle(queues=[], tail=300)
    bench.hold.clear()
    source = 0
    for _ in range(12):
        records = []
        for _ in range(170):
            source = source % LOCAL + 1
            link = rng.randrange(1, N_LINKS + 1)
            records.append(data_record(source, True, True, payload(rng, address_of(link, rng.random() < 0.5), 4)))
        bench.send(frame(seq, records))
        seq += 1
    await bench.settle_idle("paired chunks")
    bench.check_masks()
    log.info(
        "paired_chunks: %d packets on lane 25 and %d on lane 26; fill sizes (bytes: fills) lane 25 %s, lane 26 %s; "
        "pair events %s",
        len(bench.out[LOCAL]),
        len(bench.out[ROUTED]),
        dict(sorted(sizes[LOCAL].items())),
        dict(sorted(sizes[ROUTED].items())),
        counts,
    )
    missed = [name for name, count in counts.items() if not count]
    assert not missed, f"pair cases not reached: {missed}"
    assert max(sizes[LOCAL]) == max(sizes[ROUTED]) == 16, "lanes 25 and 26 took no 16-byte fill"
