import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

from rx_drive import (
    MAC_BURST,
    N_LINKS,
    N_Q,
    Lookups,
    beats_of,
    check_delivered,
    count_events,
    drive_beat,
    idle_beat,
    lane_outputs,
    refill,
    reset,
)
from tunrx_model import (
    EEP,
    EOP,
    EV_BAD,
    EV_EEP_END,
    EV_FRAME,
    EV_GAP,
    EV_IGNORED,
    EV_NO_CELL,
    EV_ORPHAN,
    EV_QUEUE_DROP,
    EV_SPILL,
    EV_SPILL_TABLE,
    EV_TIMEOUT,
    MAC_LOCAL,
    MAC_REMOTE,
    SYNC_ETHERTYPE,
    N_EVENTS,
    Route,
    RxModel,
    data_record,
    frame,
    mac_text,
    tc_record,
)


class Bench:
    def __init__(self, dut, table=None, limits=None, hold=False, hol=1024, seed=1, fast=False, allowed=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.table = table if table is not None else {}
        self.limits = limits or [256] * N_Q
        self.hold = set(range(1, N_Q + 1)) if hold is True else set(hold or [])
        self.hol = hol
        self.allowed = (1 << N_Q) - 1 if allowed is None else allowed
        self.model = RxModel(N_LINKS, self.table, self.limits, hold=bool(self.hold), allowed=self.allowed)
        self.frames = []
        self.events = [0] * N_EVENTS
        self.out = {q: [] for q in range(1, N_Q + 1)}
        self.masks = []
        self.tc = []
        self.burst = False
        self.fast = fast
        self.cycle = 0
        self.lookup_hold = False
        self.flood = []

    async def start(self):
        await reset(self.dut, self.limits, self.hol, self.allowed, lookup_ready=0)
        cocotb.start_soon(self.mac())
        cocotb.start_soon(self.environment())

    # frames to the MAC stream, at most 8 + n/2.72 beats in any n cycles
    def send(self, raw, bad=False, **kwargs):
        self.frames.append((raw, bad))
        return self.model.receive(raw, bad=bad, **kwargs)

    async def mac(self):
        dut = self.dut
        tokens = float(MAC_BURST)
        beats = []
        while True:
            await RisingEdge(dut.clk)
            tokens = refill(tokens)

            # beats beyond the contract, one a cycle
            if self.flood and not beats:
                drive_beat(dut, *self.flood.pop(0))
                continue

            if not beats and self.frames:
                beats = beats_of(*self.frames.pop(0))
            if beats and tokens >= 1 and (self.burst or self.rng.random() < 0.8):
                tokens -= 1
                drive_beat(dut, *beats.pop(0))
            else:
                idle_beat(dut)

    def idle(self):
        return not self.frames and not self.flood

    # route lookups, lanes and events, sampled once a cycle
    async def environment(self):
        dut = self.dut
        lookups = Lookups(dut, self.table, self.allowed)
        owner = {q: False for q in range(1, N_Q + 1)}
        current = {q: [] for q in range(1, N_Q + 1)}
        grant_next = 0
        in_grant_next = 0
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            lookups.drive(self.cycle)
            lookup_ready = int(self.fast or self.rng.random() < 0.7)
            dut.lookup_ready.value = 0 if self.lookup_hold else lookup_ready
            dut.dir_grant.value = grant_next
            dut.grant.value = in_grant_next
            ready = 0
            for q in range(1, N_Q):
                if self.fast or self.rng.random() < 0.6:
                    ready |= 1 << (q - 1)
            dut.m_dir_ready.value = ready
            dut.m_in_ready.value = int(self.fast or self.rng.random() < 0.6)

            await ReadOnly()
            lookups.sample(self.cycle)
            count_events(dut, self.events)
            if int(dut.tc_valid.value):
                self.tc.append((int(dut.tc_value.value), int(dut.tc_flags.value)))

            grant_next = 0
            in_grant_next = 0
            for q, lane_req, lane_valid, char, route in lane_outputs(dut):
                lane_ready = ready >> (q - 1) & 1 if q < N_Q else int(dut.m_in_ready.value)
                if not owner[q]:
                    assert not lane_valid, f"lane {q} valid without a grant"
                    if lane_req and q not in self.hold and (self.fast or self.rng.random() < 0.5):
                        owner[q] = True
                        if q < N_Q:
                            grant_next |= 1 << (q - 1)
                        else:
                            in_grant_next = 1
                            self.masks.append(route)
                elif lane_valid and lane_ready:
                    if char & 0x100:
                        self.out[q].append((bytes(current[q]), char))
                        current[q] = []
                        owner[q] = False
                    else:
                        current[q].append(char)

    async def drain(self, cycles=3000):
        while not self.idle():
            await ClockCycles(self.dut.clk, 50)
        await ClockCycles(self.dut.clk, cycles)

    async def settle(self, limit=200000, queues=None):
        """Wait until every expected packet has left, or the limit."""
        await self.drain(500)
        waited = 0
        while waited < limit:
            if all(len(self.out[q]) >= len(self.model.delivered(q)) for q in queues or range(1, N_Q + 1)):
                break
            await ClockCycles(self.dut.clk, 500)
            waited += 500
        await ClockCycles(self.dut.clk, 500)

    def check(self, queues=None, events=True):
        check_delivered(self.model, self.out.get, queues)
        if events:
            for i in range(N_EVENTS):
                if i == EV_TIMEOUT:
                    continue
                assert self.events[i] == self.model.events[i], (
                    f"event {i}: seen {self.events[i]}, expected {self.model.events[i]}"
                )


def payload(rng, address, length):
    return bytes([address]) + bytes(rng.randrange(256) for _ in range(length - 1))


@cocotb.test()
async def good_frames(dut):
    """Single and multi-record frames to path and logical addresses, time-codes at commit."""
    table = {40: Route(1 << 1), 41: Route(1 << 2, delete=True), 42: Route(0b1001, multi=True)}
    bench = Bench(dut, table=table)
    await bench.start()
    rng = bench.rng
    seq = 0
    for n in range(12):
        records = []
        for src in range(1, N_LINKS + 2):
            address = rng.choice([1, 2, 3, N_LINKS + 1, 40, 41, 42])
            records.append(data_record(src, True, True, payload(rng, address, rng.randrange(1, 200))))
        if n % 4 == 0:
            records.append(tc_record(n, 1))
        bench.send(frame(seq, records))
        seq += 1
    await bench.settle()
    bench.check()
    assert bench.tc == bench.model.tc
    assert all(m == (0b1001, 1) for m in bench.masks)
    assert int(dut.rx_sequence.value) == seq
    assert int(dut.free_cells.value) == 1024 - N_Q


@cocotb.test()
async def single_packet_released(dut):
    """After one delivered packet and nothing behind it, the queue holds only its reserve cell."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    bench.send(frame(0, [data_record(1, True, True, payload(rng, 3, 40))]))
    await bench.settle()
    bench.check()
    assert int(dut.free_cells.value) == 1024 - N_Q


@cocotb.test()
async def segmented_and_interleaved(dut):
    """Packets of up to 2,000 bytes cut into segments, sources interleaved in one frame."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    open_packets = {}
    seq = 0
    for _ in range(60):
        records = []
        for src in rng.sample(range(1, N_LINKS + 2), 3):
            if src not in open_packets:
                address = rng.choice([1, 2, N_LINKS + 1])
                open_packets[src] = payload(rng, address, rng.randrange(1, 2000))
            data = open_packets[src]
            first = len(data) == 0 or not hasattr(data, "started")
            cut = min(len(data), rng.choice([0, 1, 3, 64, 65, 200, 256]))
            piece, rest = data[:cut], data[cut:]
            started = src in getattr(bench, "started", set())
            bench.started = getattr(bench, "started", set())
            last = not rest
            records.append(data_record(src, not started, last, piece, eep=rng.random() < 0.1))
            if last:
                del open_packets[src]
                bench.started.discard(src)
            else:
                open_packets[src] = rest
                bench.started.add(src)
            del first
        bench.send(frame(seq, records))
        seq += 1
    await bench.settle()
    bench.check()


@cocotb.test()
async def bad_and_malformed(dut):
    """Bad FCS and malformed frames in the middle of a segmented packet are rolled back."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    head = payload(rng, 2, 100)
    bench.send(frame(0, [data_record(1, True, False, head)]))
    bench.send(frame(1, [data_record(1, False, False, bytes(50))]), bad=True)
    bench.send(frame(1, [data_record(1, False, False, bytes(range(50)))]))
    bench.send(frame(2, [data_record(1, False, True, bytes(range(10)))], version=1))
    bench.send(frame(2, [data_record(1, False, True, bytes(8)), bytes([0xC0, 0, 0, 0])], count=2))
    bench.send(frame(2, [data_record(1, False, True, bytes(8))], count=3))
    bench.send(frame(2, [data_record(1, False, True, bytes(range(20)))]))
    await bench.settle()
    bench.check()
    assert bench.model.events[EV_BAD] == 4


@cocotb.test()
async def ignored_frames(dut):
    """Frames for another address, EtherType or tag are ignored and counted."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    good = lambda seq: frame(seq, [data_record(1, True, True, payload(rng, 1, 30))])
    bench.send(good(0))
    bench.send(frame(1, [data_record(1, True, True, payload(rng, 1, 30))], dst=MAC_LOCAL + 1))
    bench.send(frame(1, [data_record(1, True, True, payload(rng, 1, 30))], ethertype=0x0800))
    bench.send(frame(1, [data_record(1, True, True, payload(rng, 1, 30))], vid=5))
    bench.send(good(1))
    await bench.settle()
    bench.check()
    assert bench.model.events[EV_IGNORED] == 3


@cocotb.test()
async def vlan_tagged(dut):
    """With the tag rule on, only frames with the configured VID are taken."""
    bench = Bench(dut)
    await bench.start()
    dut.cfg_vlan_en.value = 1
    dut.cfg_vlan_vid.value = 0x123
    rng = bench.rng
    bench.send(frame(0, [data_record(2, True, True, payload(rng, 2, 40))], vid=0x123), vlan=0x123)
    bench.send(frame(1, [data_record(2, True, True, payload(rng, 2, 40))], vid=0x124), vlan=0x123)
    bench.send(frame(1, [data_record(2, True, True, payload(rng, 2, 40))]), vlan=0x123)
    bench.send(frame(1, [data_record(2, True, True, payload(rng, 3, 40))], vid=0x123), vlan=0x123)
    await bench.settle()
    bench.check()


@cocotb.test()
async def gaps_and_wrap(dut):
    """A lost frame in mid-packet ends open packets, the sequence wraps without a gap."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    bench.send(frame(0xFFFE, [data_record(1, True, False, payload(rng, 1, 80)), data_record(2, True, False, payload(rng, 2, 10))]))
    bench.send(frame(0xFFFF, [data_record(1, False, False, bytes(30))]))
    bench.send(frame(0x0000, [data_record(1, False, False, bytes(30))]))
    # frame 1 is lost
    bench.send(frame(0x0002, [data_record(1, False, True, bytes(30)), data_record(3, True, True, payload(rng, 3, 5))]))
    await bench.settle()
    bench.check()
    assert bench.model.events[EV_GAP] == 1 and bench.model.events[EV_ORPHAN] == 1
    assert int(dut.rx_sequence.value) == 3


@cocotb.test()
async def tunnel_off_on(dut):
    """Turning the tunnel off in mid-packet ends the packet; the next frame sets the sequence."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    bench.send(frame(10, [data_record(1, True, False, payload(rng, 1, 70))]))
    await bench.drain(500)
    dut.cfg_tunnel_en.value = 0
    bench.model.tunnel_off()
    await ClockCycles(dut.clk, 100)
    bench.model.tunnel_on = False
    bench.send(frame(11, [data_record(1, False, False, bytes(40))]))
    await bench.drain(500)
    dut.cfg_tunnel_en.value = 1
    bench.model.tunnel_on = True
    bench.send(frame(40, [data_record(1, False, True, bytes(40)), data_record(2, True, True, payload(rng, 2, 9))]))
    await bench.settle()
    bench.check()
    assert bench.model.events[EV_EEP_END] == 1


@cocotb.test()
async def queue_limit(dut):
    """A held queue takes packets up to its limit; the next first segment is dropped and a later segment ends its packet."""
    limits = [256] * N_Q
    limits[0] = 8
    bench = Bench(dut, limits=limits, hold=[1])
    await bench.start()
    rng = bench.rng
    bench.send(frame(0, [data_record(1, True, True, payload(rng, 1, 100))]))
    bench.send(frame(1, [data_record(2, True, False, payload(rng, 1, 64))]))
    bench.send(frame(2, [data_record(3, True, True, payload(rng, 1, 200))]))
    bench.send(frame(3, [data_record(2, False, False, bytes(200))]))
    bench.send(frame(4, [data_record(2, False, True, bytes(2))]))
    await bench.drain()
    bench.check(queues=range(2, N_Q + 1))
    assert bench.model.events[EV_QUEUE_DROP] == 1 and bench.model.events[EV_EEP_END] == 1
    assert bench.events[EV_QUEUE_DROP] == 1 and bench.events[EV_EEP_END] == 1
    bench.hold.clear()
    await bench.settle()
    bench.check()


@cocotb.test()
async def buffer_full(dut):
    """With every output held, first segments find no cell once the buffer is used up."""
    bench = Bench(dut, limits=[2047] * N_Q, hold=True)
    await bench.start()
    rng = bench.rng
    seq = 0
    for n in range(300):
        records = [data_record(src, True, True, payload(rng, src, 256)) for src in (1, 2)]
        bench.send(frame(seq, records))
        seq += 1
    await bench.drain()
    assert bench.model.events[EV_NO_CELL] > 0
    assert bench.events[EV_NO_CELL] == bench.model.events[EV_NO_CELL]
    assert int(dut.free_cells.value) == bench.model.free
    bench.hold.clear()
    await bench.settle()
    bench.check()
    assert int(dut.free_cells.value) == 1024 - N_Q


@cocotb.test()
async def cells_reused(dut):
    """Random traffic long enough to use every cell several times."""
    table = {50: Route(1 << 3), 51: Route(0b0110)}
    bench = Bench(dut, table=table)
    await bench.start()
    rng = bench.rng
    seq = 0
    started = set()
    for _ in range(400):
        records = []
        for src in rng.sample(range(1, N_LINKS + 2), 2):
            first = src not in started
            data = payload(rng, rng.choice([1, 2, 3, 4, 50, 51]), rng.randrange(1, 256)) if first else bytes(rng.randrange(0, 256))
            last = rng.random() < 0.5
            records.append(data_record(src, first, last, data))
            if last:
                started.discard(src)
            else:
                started.add(src)
        bench.send(frame(seq, records), bad=rng.random() < 0.05)
        seq += 1
        if len(bench.frames) > 20:
            await ClockCycles(dut.clk, 200)
    closing = [data_record(src, False, True, bytes(3)) for src in range(1, N_LINKS + 2)]
    bench.send(frame(seq, closing))
    await bench.settle()
    bench.check()
    assert not bench.model.ctx
    assert int(dut.free_cells.value) == 1024 - N_Q


@cocotb.test()
async def minimum_records_burst(dut):
    """Frames of minimum-size records at the MAC's fastest contracted pattern."""
    table = {60: Route(1 << 0), 61: Route(1 << 3)}
    bench = Bench(dut, table=table, fast=True)
    bench.burst = True
    await bench.start()
    rng = bench.rng
    seq = 0
    for _ in range(8):
        addresses = [1, 2, 3, 4, 5, 60, 61]
        records = [data_record(rng.randrange(1, N_LINKS + 2), True, True, bytes([rng.choice(addresses), 1, 2, 3])) for _ in range(180)]
        bench.send(frame(seq, records))
        seq += 1
    await bench.settle()
    bench.check()


@cocotb.test()
async def every_cell_taken_twice(dut):
    """Minimum-size records until every cell has been taken from the free list at least twice."""
    table = {60: Route(1 << 0), 61: Route(0b1001, multi=True)}
    bench = Bench(dut, table=table, fast=True)
    bench.burst = True
    await bench.start()
    rng = bench.rng

    # takes seen at the writer's port to the free list
    takes = [0] * 1024

    async def count_takes():
        writer = dut.u_write
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            count = int(writer.take_count.value)
            if count >= 1:
                takes[int(writer.take_cell0.value)] += 1
            if count == 2:
                takes[int(writer.take_cell1.value)] += 1

    cocotb.start_soon(count_takes())

    # One take per record, and about 2,100 takes pass every cell twice. A queue
    # without packets keeps its first reserved cell, so address 61 is a
    # distribution route to feed the routed queue.
    addresses = [1, 2, 3, 4, 5, 60, 61]
    for seq in range(16):
        records = [
            data_record(rng.randrange(1, N_LINKS + 2), True, True, bytes([rng.choice(addresses), 1, 2, 3]))
            for _ in range(180)
        ]
        bench.send(frame(seq, records))
    await bench.settle()
    bench.check()
    assert bench.masks and all(m == (0b1001, 1) for m in bench.masks)
    assert sum(takes) >= 16 * 180
    missed = [cell for cell, count in enumerate(takes) if count < 2]
    assert not missed, f"{len(missed)} cells taken fewer than twice, first {missed[:8]}"
    assert int(dut.free_cells.value) == 1024 - N_Q


@cocotb.test()
async def reader_timeout(dut):
    """A packet whose output never grants is spilled by the head-of-line timeout."""
    bench = Bench(dut, hold=[3], hol=4)
    await bench.start()
    rng = bench.rng
    bench.send(frame(0, [data_record(1, True, True, payload(rng, 3, 20))]))
    bench.send(frame(1, [data_record(2, True, True, payload(rng, 2, 20))]))
    await bench.drain(1000)
    assert bench.events[EV_TIMEOUT] == 1
    assert bench.out[3] == []
    bench.check(queues=[2])


@cocotb.test()
async def timeout_value_change(dut):
    """A new head-of-line timeout applies to a waiting tunnel queue only from its next packet."""
    bench = Bench(dut, hold=[3], hol=40)
    await bench.start()
    rng = bench.rng
    bench.send(frame(0, [data_record(1, True, True, payload(rng, 3, 20))]))
    while not int(dut.dir_req_valid.value) >> 2 & 1:
        await RisingEdge(dut.clk)

    # lowered below the time already waited, the packet keeps its 40 steps
    await ClockCycles(dut.clk, 5 * 64)
    dut.cfg_hol_timeout.value = 2
    await ClockCycles(dut.clk, 33 * 64)
    assert bench.events[EV_TIMEOUT] == 0
    await ClockCycles(dut.clk, 2 * 64 + 100)
    assert bench.events[EV_TIMEOUT] == 1

    # the next packet waits at most 2 steps
    bench.send(frame(1, [data_record(2, True, True, payload(rng, 3, 20))]))
    await ClockCycles(dut.clk, 600)
    assert bench.events[EV_TIMEOUT] == 2
    assert bench.out[3] == []


@cocotb.test()
async def timeout_edges(dut):
    """Head-of-line timeouts of packets already read to their end, and grants around the deadline."""
    bench = Bench(dut, hold=[3], hol=2, fast=True)
    await bench.start()
    rng = bench.rng

    async def requested():
        while not int(dut.dir_req_valid.value) >> 2 & 1:
            await RisingEdge(dut.clk)

    # short packets fit the lane whole before the timeout spills them
    sent = 0
    for length in (2, 5, 9):
        bench.send(frame(sent, [data_record(1, True, True, payload(rng, 3, length))]))
        sent += 1
        await requested()
        await ClockCycles(dut.clk, 300)
    assert bench.events[EV_TIMEOUT] == 3
    assert bench.out[3] == []

    # the hold is lifted 0 to 199 cycles after the request, so one grant
    # lands in the cycle after the deadline step
    packets = []
    for offset in range(200):
        data = payload(rng, 3, 12 + offset % 40)
        packets.append(data[1:])
        timeouts = bench.events[EV_TIMEOUT]
        delivered = len(bench.out[3])
        bench.send(frame(sent, [data_record(1, True, True, data)]))
        sent += 1
        await requested()
        await ClockCycles(dut.clk, offset)
        bench.hold.discard(3)
        while bench.events[EV_TIMEOUT] == timeouts and len(bench.out[3]) == delivered:
            await RisingEdge(dut.clk)
        bench.hold.add(3)
        await ClockCycles(dut.clk, 20)
    await ClockCycles(dut.clk, 500)

    spilled = bench.events[EV_TIMEOUT] - 3
    seen = bench.out[3]
    assert len(seen) + spilled == len(packets)
    assert 0 < spilled < len(packets)
    remaining = iter(packets)
    for data, end in seen:
        assert end == EOP
        assert data in remaining, "a delivered packet was not sent, or came out of order"
    assert int(dut.free_cells.value) == 1024 - N_Q


@cocotb.test()
async def restart_hidden_by_loss(dut):
    """The remote restarts and the first frame of its new session, the one with the restart flag, is lost.
    The next frame's session number ends the open packet, so the continuation is an orphan."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    bench.send(frame(0, [data_record(1, True, False, payload(rng, 1, 20))], session=1))
    # remote restarts in session 2, frame 0 of the new session (a first segment of source 1) is lost
    bench.send(frame(1, [data_record(1, False, True, bytes(range(7)))], session=2))
    await bench.settle()
    bench.check()
    assert bench.events[EV_EEP_END] == 1 and bench.events[EV_GAP] == 1 and bench.events[EV_ORPHAN] == 1
    assert len(bench.out[1]) == 1 and bench.out[1][0][1] == EEP
    assert int(dut.rx_sequence.value) == 2 and int(dut.rx_session.value) == 2


@cocotb.test()
async def session_change(dut):
    """A frame of a new session, or with the restart flag, ends every open packet and counts a gap only
    when its number is not 0; a rolled-back frame of a new session has no effect."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    assert int(dut.rx_session.value) == 0

    # new session without loss, the expected number is not 0
    bench.send(frame(6, [data_record(1, True, False, payload(rng, 1, 40)), data_record(2, True, False, payload(rng, 2, 90))], session=7))
    bench.send(frame(0, [data_record(1, False, True, bytes(range(12))), data_record(3, True, True, payload(rng, 3, 7))], session=8, flags=1))
    await bench.settle()
    bench.check()
    assert bench.events[EV_GAP] == 0 and bench.events[EV_EEP_END] == 2 and bench.events[EV_ORPHAN] == 1
    assert int(dut.rx_sequence.value) == 1 and int(dut.rx_session.value) == 8

    # new session without the flag, whose number 0 equals the expected one
    bench.send(frame(0xFFFF, [data_record(4, True, False, payload(rng, 4, 30))], session=8))
    bench.send(frame(0, [data_record(4, False, True, bytes(5))], session=9))
    await bench.settle()
    bench.check()
    assert bench.events[EV_GAP] == 1 and bench.events[EV_EEP_END] == 3 and bench.events[EV_ORPHAN] == 2
    assert int(dut.rx_session.value) == 9

    # the restart flag alone, with the session number unchanged
    bench.send(frame(1, [data_record(2, True, False, payload(rng, 2, 30))], session=9))
    bench.send(frame(0, [data_record(2, False, True, bytes(5))], session=9, flags=1))
    await bench.settle()
    bench.check()
    assert bench.events[EV_GAP] == 1 and bench.events[EV_EEP_END] == 4 and bench.events[EV_ORPHAN] == 3

    # bad and malformed frames of a new session are rolled back whole
    bench.send(frame(1, [data_record(5, True, False, payload(rng, 1, 70))], session=9))
    bench.send(frame(0, [data_record(5, False, False, bytes(9))], session=10, flags=1), bad=True)
    bench.send(frame(0, [data_record(5, False, False, bytes(9))], session=10, version=3))
    bench.send(frame(2, [data_record(5, False, False, bytes(9))], session=10, count=2))
    bench.send(frame(2, [data_record(5, False, True, bytes(range(20)))], session=9))
    await bench.settle()
    bench.check()
    assert bench.events[EV_EEP_END] == 4 and bench.events[EV_BAD] == 3
    assert int(dut.rx_sequence.value) == 3 and int(dut.rx_session.value) == 9

    # back to an earlier session number, and frames lost at the start of a session
    bench.send(frame(3, [data_record(3, True, False, payload(rng, 3, 50))], session=9))
    bench.send(frame(4, [data_record(3, False, False, bytes(8))], session=7))
    bench.send(frame(5, [data_record(3, False, True, bytes(8)), data_record(1, True, True, payload(rng, 1, 11))], session=7))
    await bench.settle()
    bench.check()
    assert bench.events[EV_GAP] == 2 and bench.events[EV_EEP_END] == 5 and bench.events[EV_ORPHAN] == 5
    assert int(dut.rx_sequence.value) == 6 and int(dut.rx_session.value) == 7

    # the reserved bits next to the flag are ignored
    bench.send(frame(6, [data_record(1, True, False, payload(rng, 2, 20))], session=7, flags=0xFE))
    bench.send(frame(7, [data_record(1, False, True, bytes(4))], session=7))
    await bench.settle()
    bench.check()
    assert bench.events[EV_EEP_END] == 5


@cocotb.test()
async def session_after_tunnel_on(dut):
    """The first frame after the tunnel is turned on takes any session and number without a gap."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    bench.send(frame(0, [data_record(1, True, True, payload(rng, 1, 10))], session=3, flags=1))
    bench.send(frame(1, [data_record(2, True, False, payload(rng, 2, 200))], session=3))
    bench.send(frame(2, [data_record(2, False, True, bytes(range(100)))], session=3))
    await bench.drain(500)
    dut.cfg_tunnel_en.value = 0
    bench.model.tunnel_off()
    await ClockCycles(dut.clk, 100)
    assert int(dut.rx_session.value) == 3
    dut.cfg_tunnel_en.value = 1
    bench.send(frame(300, [data_record(3, True, False, payload(rng, 3, 33))], session=0x8001))
    bench.send(frame(301, [data_record(3, False, True, bytes(range(33)))], session=0x8001))
    await bench.settle()
    bench.check()
    assert bench.events[EV_EEP_END] == 0 and bench.events[EV_GAP] == 0
    assert int(dut.rx_sequence.value) == 302 and int(dut.rx_session.value) == 0x8001


@cocotb.test()
async def timecode_records(dut):
    """One time-code record a frame is delivered at each commit, in order; a frame with two is malformed
    and rolled back with its data records."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    bench.send(frame(0, [tc_record(3, 1), data_record(1, True, False, payload(rng, 1, 30))]))
    bench.send(frame(1, [data_record(1, False, False, bytes(10)), tc_record(4, 2)]))
    bench.send(frame(2, [tc_record(5, 0), data_record(1, False, False, bytes(10)), tc_record(6, 0)]))
    bench.send(frame(2, [tc_record(7, 3), tc_record(8, 3)]))
    bench.send(frame(2, [data_record(1, False, True, bytes(range(10))), tc_record(9, 0)]), bad=True)
    bench.send(frame(2, [data_record(1, False, True, bytes(range(10)))]))
    bench.send(frame(3, [tc_record(10, 1)]))
    await bench.settle()
    bench.check()
    assert bench.model.tc == [(3, 1), (4, 2), (10, 1)]
    assert bench.tc == bench.model.tc, bench.tc
    assert bench.events[EV_BAD] == 3 and bench.events[EV_GAP] == 0
    assert len(bench.out[1]) == 1 and bench.out[1][0][1] == EOP and len(bench.out[1][0][0]) == 49


@cocotb.test()
async def allowed_mask(dut):
    """Path and logical addresses outside port 26's allowed mask are spilled and counted, and the rest of
    a spilled packet is discarded."""
    denied_path = 2
    allowed = ((1 << N_Q) - 1) & ~(1 << (denied_path - 1)) & ~(1 << N_LINKS)
    table = {70: Route(1 << 0), 71: Route(1 << (denied_path - 1)), 72: Route(0b101, multi=True), 73: Route(0b011)}
    bench = Bench(dut, table=table, allowed=allowed)
    await bench.start()
    rng = bench.rng
    seq = 0
    for address in (1, denied_path, 3, N_LINKS + 1, 70, 71, 72, 73):
        bench.send(frame(seq, [data_record(1, True, True, payload(rng, address, 25))]))
        seq += 1
    # a denied packet in two segments: the second is dropped, not an orphan
    bench.send(frame(seq, [data_record(2, True, False, payload(rng, denied_path, 64))]))
    bench.send(frame(seq + 1, [data_record(2, False, True, bytes(range(30)))]))
    bench.send(frame(seq + 2, [data_record(2, True, True, payload(rng, 3, 9))]))
    await bench.settle()
    bench.check()
    assert bench.events[EV_SPILL] == 5 and bench.events[EV_ORPHAN] == 0
    assert len(bench.out[1]) == 2 and len(bench.out[3]) == 2
    assert bench.out[denied_path] == [] and bench.out[N_LINKS + 1] == []


@cocotb.test()
async def table_error_spill(dut):
    """A lookup answered with a table error spills the packet and counts the
    table-error spill alone; the rest of a segmented packet is dropped, not
    an orphan, and other spills keep their own event."""
    allowed = ((1 << N_Q) - 1) & ~(1 << 1)
    table = {80: Route(1 << 0, table_error=True), 81: Route(1 << 0), 82: Route(0, valid=False, table_error=True)}
    bench = Bench(dut, table=table, allowed=allowed)
    await bench.start()
    rng = bench.rng
    bench.send(frame(0, [data_record(1, True, True, payload(rng, 80, 20))]))
    bench.send(frame(1, [data_record(2, True, False, payload(rng, 80, 64))]))
    bench.send(frame(2, [data_record(2, False, True, bytes(range(30))),
                         data_record(3, True, True, payload(rng, 81, 12))]))
    bench.send(frame(3, [data_record(1, True, True, payload(rng, 82, 9)),
                         data_record(3, True, True, payload(rng, 2, 9))]))
    await bench.settle()
    bench.check()
    assert bench.events[EV_SPILL_TABLE] == 3, bench.events
    assert bench.events[EV_SPILL] == 1 and bench.events[EV_ORPHAN] == 0
    assert len(bench.out[1]) == 1 and len(bench.out[1][0][0]) == 12


@cocotb.test()
async def mac_overrun(dut):
    """A MAC burst beyond the beat contract while the parser waits on a lookup loses beats of its own
    frame only. That frame is rolled back as bad, and the frame ahead of it in the input FIFO and the
    frame after it are delivered whole."""
    table = {40: Route(1 << 1)}
    bench = Bench(dut, table=table)
    await bench.start()
    rng = bench.rng

    # parser held at the first data unit of the frame ahead
    bench.lookup_hold = True
    bench.send(frame(0, [data_record(1, True, True, payload(rng, 40, 120))]))
    await bench.drain(200)

    # 100 beats back to back, the last 10 after the fifo has drained
    raw = frame(1, [data_record(2, True, True, payload(rng, 2, 256)) for _ in range(3)])
    bench.model.receive(raw, bad=True)
    beats = beats_of(raw)
    assert len(beats) > 100
    bench.flood = beats[:-10]
    while bench.flood:
        await ClockCycles(dut.clk, 10)
    await ClockCycles(dut.clk, 20)
    bench.lookup_hold = False
    await ClockCycles(dut.clk, 400)
    bench.flood = beats[-10:]
    while bench.flood:
        await ClockCycles(dut.clk, 10)

    bench.send(frame(1, [data_record(3, True, True, payload(rng, 3, 50))]))
    await bench.settle()
    bench.check()
    assert bench.model.events[EV_BAD] == 1
    assert len(bench.out[2]) == 1 and len(bench.out[3]) == 1 and bench.out[1] == []
    assert int(dut.rx_sequence.value) == 2


SYNC_GROUP = 0x030000000000


def sync_frame(number, dst=SYNC_GROUP, vid=None, ethertype=SYNC_ETHERTYPE, length=60):
    """Sync frame bytes without FCS: version 1, domain 0, flags 0, the cycle
    number and a zero correction, padded or cut to `length`."""
    body = bytes([1, 0, 0, 0]) + number.to_bytes(4, "big") + bytes(4)
    if vid is None:
        pkt = Ether(dst=mac_text(dst), src=mac_text(MAC_REMOTE), type=ethertype) / Raw(body)
    else:
        pkt = Ether(dst=mac_text(dst), src=mac_text(MAC_REMOTE), type=0x8100) / Dot1Q(vlan=vid, type=ethertype) / Raw(body)
    raw = bytes(pkt)
    return (raw + bytes(max(0, length - len(raw))))[:length]


async def wait_quiet(bench):
    """Until every frame has left the MAC stream and the parser is done with it."""
    await bench.drain(500)


@cocotb.test()
async def sync_frames_between_tunnel_frames(dut):
    """Sync frames between tunnel frames are discarded uncounted and leave the
    sequence alone, tagged or not, for any address, even when marked bad."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    records = lambda src: [data_record(src, True, True, payload(rng, src, 30))]
    sent = [
        bench.send(frame(0, records(1))),
        bench.send(sync_frame(7)),
        bench.send(frame(1, records(2))),
        bench.send(sync_frame(8, vid=5)),
        bench.send(sync_frame(8, dst=MAC_LOCAL)),
        bench.send(sync_frame(9, dst=MAC_LOCAL + 7), bad=True),
        bench.send(sync_frame(9, length=14)),
        bench.send(sync_frame(9, vid=0, length=18)),
        bench.send(frame(2, records(3))),
        # a frame of the tunnel EtherType with a sync payload is still a tunnel frame
        bench.send(sync_frame(10, dst=MAC_LOCAL, ethertype=0x88B5)),
        bench.send(frame(3, records(1))),
    ]
    assert sent.count("sync") == 6 and sent.count("bad") == 1
    await bench.settle()
    bench.check()
    assert bench.events[EV_IGNORED] == 0 and bench.events[EV_GAP] == 0
    assert bench.events[EV_BAD] == 1
    assert int(dut.rx_sequence.value) == 4


@cocotb.test()
async def sync_frames_tunnel_off(dut):
    """With the tunnel off a sync frame is still uncounted, while any other frame is ignored."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    bench.send(frame(20, [data_record(1, True, True, payload(rng, 1, 30))]))
    await wait_quiet(bench)
    dut.cfg_tunnel_en.value = 0
    bench.model.tunnel_off()
    await ClockCycles(dut.clk, 100)
    bench.model.tunnel_on = False
    bench.send(sync_frame(1))
    bench.send(sync_frame(2, vid=9))
    bench.send(frame(21, [data_record(1, True, True, payload(rng, 1, 30))]))
    bench.send(sync_frame(3, dst=MAC_LOCAL))
    await wait_quiet(bench)
    assert bench.events[EV_IGNORED] == 1
    dut.cfg_tunnel_en.value = 1
    bench.model.tunnel_on = True
    bench.send(sync_frame(4))
    bench.send(frame(30, [data_record(2, True, True, payload(rng, 2, 30))]))
    bench.send(sync_frame(5, vid=1))
    bench.send(frame(31, [data_record(3, True, True, payload(rng, 3, 30))]))
    await bench.settle()
    bench.check()
    assert bench.events[EV_IGNORED] == 1 and bench.events[EV_GAP] == 0
    assert int(dut.rx_sequence.value) == 32


@cocotb.test()
async def sync_frames_tag_rule(dut):
    """With the tag rule on, sync frames of any tag or none are discarded
    uncounted, and tunnel frames keep their rule."""
    bench = Bench(dut)
    await bench.start()
    dut.cfg_vlan_en.value = 1
    dut.cfg_vlan_vid.value = 0x123
    rng = bench.rng
    records = lambda src: [data_record(src, True, True, payload(rng, src, 40))]
    bench.send(frame(0, records(2), vid=0x123), vlan=0x123)
    bench.send(sync_frame(1, vid=0x123), vlan=0x123)
    bench.send(sync_frame(1, vid=0x124), vlan=0x123)
    bench.send(sync_frame(1), vlan=0x123)
    bench.send(frame(1, records(2)), vlan=0x123)
    bench.send(frame(1, records(3), vid=0x123), vlan=0x123)
    await bench.settle()
    bench.check()
    assert bench.events[EV_IGNORED] == 1 and bench.events[EV_GAP] == 0
    assert int(dut.rx_sequence.value) == 2


@cocotb.test()
async def sync_ethertype_edges(dut):
    """A frame that ends inside its EtherType is no sync frame, and an EtherType
    equal to both registers makes a sync frame."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    # the byte after the frame reads zero on the stream, so 0x8800 would match it
    dut.cfg_sync_ethertype.value = 0x8800
    bench.model.sync_ethertype = 0x8800
    header = bytes.fromhex("020000000001") + bytes.fromhex("020000000002")
    assert bench.send(header + b"\x88") == "ignored"
    assert bench.send(header + b"\x81\x00\x00\x05\x88") == "ignored"
    assert bench.send(header + b"\x88\x00") == "sync"
    bench.send(frame(0, [data_record(1, True, True, payload(rng, 1, 30))]))
    await wait_quiet(bench)
    assert bench.events[EV_IGNORED] == 2

    dut.cfg_sync_ethertype.value = 0x88B5
    bench.model.sync_ethertype = 0x88B5
    await ClockCycles(dut.clk, 10)
    assert bench.send(frame(1, [data_record(2, True, True, payload(rng, 2, 30))])) == "sync"
    await wait_quiet(bench)
    dut.cfg_sync_ethertype.value = SYNC_ETHERTYPE
    bench.model.sync_ethertype = SYNC_ETHERTYPE
    await ClockCycles(dut.clk, 10)
    bench.send(frame(1, [data_record(3, True, True, payload(rng, 3, 30))]))
    await bench.settle()
    bench.check()
    assert bench.events[EV_IGNORED] == 2 and bench.events[EV_GAP] == 0
    assert int(dut.rx_sequence.value) == 2


# register writes inside a frame's Ethernet header
P_ETH = 0
OTHER_VID = 0x0A1
FRAME_VID = 0x0B2
OTHER_TYPE = 0x1234


async def write_in_header(dut, units, writes):
    """Apply `writes` once the parser has taken `units` header units of the
    next frame, 0 for the cycle that takes the first one."""
    parse = dut.u_parse
    for _ in range(5000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        waiting = int(parse.state_reg.value) == P_ETH
        position = int(parse.eth_pos_reg.value)
        if units == 0 and waiting and position == 0 and int(parse.take.value):
            break
        if units > 0 and waiting and position == units:
            break
    else:
        assert False, f"the parser never took {units} header units"
    await FallingEdge(dut.clk)
    for name, value in writes.items():
        getattr(dut, name).value = value


def apply_settings(dut, settings):
    for name, value in settings.items():
        getattr(dut, name).value = value


def model_settings(settings):
    """RxModel arguments for the register values of `settings`."""
    vlan = settings["cfg_vlan_vid"] if settings["cfg_vlan_en"] else None
    return {"vlan": vlan, "mac_local": settings["cfg_mac_local"], "ethertype": settings["cfg_ethertype"]}


@cocotb.test()
async def settings_written_in_header(dut):
    """VLAN, ETHERTYPE, SYNC_ETHERTYPE and MAC_LOCAL written while a frame's
    header is parsed: the frame is judged by the values of the cycle that
    takes its first unit, and a write in that very cycle applies to it."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    base = {
        "cfg_mac_local": MAC_LOCAL,
        "cfg_vlan_en": 0,
        "cfg_vlan_vid": 0,
        "cfg_ethertype": 0x88B5,
        "cfg_sync_ethertype": SYNC_ETHERTYPE,
    }
    tag = lambda vid: {"cfg_vlan_en": 1, "cfg_vlan_vid": vid}
    untagged = {"cfg_vlan_en": 0, "cfg_vlan_vid": 0}
    # before, written, header units taken before the write, frame tag, frame EtherType
    cases = [
        (tag(OTHER_VID), {"cfg_vlan_en": 0, "cfg_vlan_vid": FRAME_VID}, 3, FRAME_VID, 0x88B5),
        (tag(OTHER_VID), {"cfg_vlan_en": 0, "cfg_vlan_vid": FRAME_VID}, 1, FRAME_VID, 0x88B5),
        ({"cfg_vlan_en": 0, "cfg_vlan_vid": FRAME_VID}, tag(OTHER_VID), 1, FRAME_VID, 0x88B5),
        ({"cfg_vlan_en": 0, "cfg_vlan_vid": FRAME_VID}, tag(OTHER_VID), 2, FRAME_VID, 0x88B5),
        (tag(FRAME_VID), untagged, 1, FRAME_VID, 0x88B5),
        (tag(FRAME_VID), {"cfg_vlan_vid": OTHER_VID}, 2, FRAME_VID, 0x88B5),
        (untagged, tag(FRAME_VID), 1, None, 0x88B5),
        (untagged, tag(FRAME_VID), 0, FRAME_VID, 0x88B5),
        (untagged, {"cfg_ethertype": OTHER_TYPE}, 1, None, 0x88B5),
        (untagged, {"cfg_ethertype": OTHER_TYPE}, 0, None, 0x88B5),
        (tag(FRAME_VID), {"cfg_ethertype": OTHER_TYPE}, 3, FRAME_VID, 0x88B5),
        (untagged, {"cfg_mac_local": MAC_LOCAL + 1}, 1, None, 0x88B5),
        (untagged, {"cfg_mac_local": MAC_LOCAL + 1}, 0, None, 0x88B5),
        (untagged, {"cfg_sync_ethertype": 0x88B7}, 1, None, SYNC_ETHERTYPE),
        (tag(FRAME_VID), {"cfg_sync_ethertype": 0x88B7}, 3, FRAME_VID, SYNC_ETHERTYPE),
        (untagged, {"cfg_sync_ethertype": 0x88B5}, 1, None, 0x88B5),
    ]
    seq = 0
    outcomes = []
    wrong = []
    for before, written, units, vid, ethertype in cases:
        settings = {**base, **before}
        apply_settings(dut, settings)
        await ClockCycles(dut.clk, 5)
        # a write in the cycle of the first unit belongs to the frame
        judged = {**settings, **written} if units == 0 else settings
        bench.model.sync_ethertype = judged["cfg_sync_ethertype"]
        raw = frame(seq, [data_record(1 + seq % (N_LINKS + 1), True, True, payload(rng, 2, 24))], vid=vid,
                    ethertype=ethertype)
        writer = cocotb.start_soon(write_in_header(dut, units, written))
        outcome = bench.send(raw, **model_settings(judged))
        outcomes.append(outcome)
        seq += outcome == "good"
        await writer
        await wait_quiet(bench)
        seen = (bench.events[EV_FRAME], bench.events[EV_IGNORED])
        expected = (bench.model.events[EV_FRAME], bench.model.events[EV_IGNORED])
        if seen != expected:
            wrong.append(f"case {len(outcomes) - 1} ({outcome}): frames and ignored {seen}, expected {expected}")
            bench.events[EV_FRAME], bench.events[EV_IGNORED] = expected
    assert not wrong, "; ".join(wrong)
    bench.model.sync_ethertype = SYNC_ETHERTYPE
    apply_settings(dut, base)
    dut._log.info("outcomes %s", outcomes)
    assert outcomes == [
        "ignored", "ignored", "ignored", "ignored", "good", "good", "good", "good",
        "good", "ignored", "good", "good", "ignored", "sync", "sync", "good",
    ]
    await bench.settle()
    bench.check()


@cocotb.test()
async def tunnel_off_in_header(dut):
    """The tunnel turned off after a frame's first unit: the frame is taken,
    and its open packet is closed with an EEP after it. Turned off in the
    cycle of the first unit, the frame is ignored."""
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    for seq, units in ((0, 1), (1, 0)):
        dut.cfg_tunnel_en.value = 1
        bench.model.tunnel_on = True
        await ClockCycles(dut.clk, 5)
        writer = cocotb.start_soon(write_in_header(dut, units, {"cfg_tunnel_en": 0}))
        bench.model.tunnel_on = units != 0
        bench.send(frame(seq, [data_record(1, True, False, payload(rng, 1, 40))]))
        bench.model.tunnel_off()
        await writer
        await wait_quiet(bench)
    assert bench.model.events[EV_EEP_END] == 1 and bench.model.events[EV_IGNORED] == 1
    dut.cfg_tunnel_en.value = 1
    bench.model.tunnel_on = True
    bench.send(frame(5, [data_record(1, False, True, bytes(8)), data_record(2, True, True, payload(rng, 2, 9))]))
    await bench.settle()
    bench.check()


# more than 255 receive events of one kind in a frame
@cocotb.test()
async def many_events_in_frame(dut):
    """Two frames of 300 continuation records without a packet, one frame of
    300 first segments of one source, and 300 first segments refused by the
    queue limit: every event is counted."""
    limits = [256] * N_Q
    limits[0] = 2
    bench = Bench(dut, limits=limits, hold=[1])
    await bench.start()
    rng = bench.rng

    # both frames reach the MAC back to back
    orphans = [data_record(1 + n % (N_LINKS + 1), False, True, b"") for n in range(300)]
    assert len(frame(0, orphans)) == 1222
    bench.burst = True
    bench.send(frame(0, orphans))
    bench.send(frame(1, orphans))
    await bench.drain(1500)
    seen = {"orphan": bench.events[EV_ORPHAN]}

    # every first segment but the first ends the packet before it
    ended = [data_record(2, True, False, bytes([2 + n % N_LINKS])) for n in range(300)]
    bench.send(frame(2, ended))
    await bench.drain(1500)
    seen["eep"] = bench.events[EV_EEP_END]

    # queue 1 holds its reserve and one packet at its limit of two cells
    refused = [data_record(3, True, True, bytes([1, n % 256])) for n in range(301)]
    bench.send(frame(3, refused))
    await bench.drain(1500)
    seen["queue drop"] = bench.events[EV_QUEUE_DROP]
    assert seen == {"orphan": 2 * 300, "eep": 300 - 1, "queue drop": 300}

    bench.send(frame(4, [data_record(2, False, True, bytes(4))]))
    bench.hold.clear()
    await bench.settle()
    bench.check()
