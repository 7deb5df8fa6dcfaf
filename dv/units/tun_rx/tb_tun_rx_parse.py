import cocotb
from cocotb.handle import Force, Release
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from tb_tun_rx import N_LINKS, N_Q, Bench, payload
from tunrx_model import Route, data_record, frame, tc_record

ITEMS = 8
ROUTES = 4
FIFO_BEATS = 64
LOGICAL_FIRST = 32
P_DATA = 4
HOLD_CYCLES = 200


class QueueWatch:
    """Cycles in which the parser holds a unit that it cannot push."""

    def __init__(self, dut):
        self.dut = dut
        self.held = False
        self.item_full = 0
        self.route_full = 0
        self.both_full = 0
        self.both_full_pending = 0
        self.pops_held = 0
        self.fifo_peak = 0
        self.overflow = 0

    def counts(self):
        return {name: value for name, value in vars(self).items() if name not in ("dut", "held")}

    async def run(self):
        parse = self.dut.u_parse
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.rst_n.value):
                continue
            items = int(parse.item_count_reg.value)
            routes = int(parse.route_count_reg.value)
            pending = int(parse.route_pending_reg.value)
            unit = int(parse.beat_valid_reg.value)
            wants_lookup = (
                unit
                and int(parse.state_reg.value) == P_DATA
                and int(parse.first_unit_reg.value)
                and int(parse.first_segment_reg.value)
                and int(parse.lookup_addr.value) >= LOGICAL_FIRST
            )
            item_full = bool(unit and items == ITEMS)
            route_full = bool(wants_lookup and routes + pending == ROUTES)
            self.item_full += item_full
            self.route_full += route_full
            self.both_full += item_full and route_full
            self.both_full_pending += item_full and route_full and pending != 0
            if self.held:
                self.pops_held += int(self.dut.item_valid.value) and int(self.dut.item_ready.value)
            self.fifo_peak = max(self.fifo_peak, int(parse.in_count_reg.value))
            self.overflow += int(parse.overflow_reg.value)


@cocotb.test()
async def writer_held_queues_full(dut):
    """With the writer held, the parser fills its item and route queues, and every packet still arrives."""
    table = {
        40: Route(1 << 0),
        41: Route(1 << 1),
        42: Route(1 << 2, delete=True),
        43: Route(0b1001, multi=True),
        44: Route(1 << 3),
    }
    bench = Bench(dut, table=table, fast=True)
    await bench.start()
    rng = bench.rng
    parse = dut.u_parse
    watch = QueueWatch(dut)
    cocotb.start_soon(watch.run())
    await ClockCycles(dut.clk, 50)

    # The writer is held by forcing its running input low, which idles it as
    # a context sweep does, so it takes neither an item nor a route. Forcing
    # its item ready low instead would leave the writer acting on items that
    # the parser keeps.

    # lookups behind the writer's first logical address
    # The lookup port is held until the writer has taken the frame item and the
    # first record item, so that the first data unit enters an empty item queue
    # and four lookups are accepted before the item queue is full.
    bench.lookup_hold = True
    records = []
    for index in range(10):
        source = index % (N_LINKS + 1) + 1
        data = bytes([40 + index % 5]) + bytes(rng.randrange(256) for _ in range(index % 4))
        records.append(data_record(source, True, True, data))
    bench.send(frame(0, records))
    for _ in range(500):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.lookup_valid.value) and int(parse.item_count_reg.value) == 0:
            break
    else:
        assert False, "parser never offered its first lookup with an empty item queue"
    await RisingEdge(dut.clk)
    dut.running.value = Force(0)
    watch.held = True
    dut._log.info("writer held for %d cycles behind a lookup", HOLD_CYCLES)
    bench.lookup_hold = False
    await ClockCycles(dut.clk, HOLD_CYCLES)
    assert int(parse.item_count_reg.value) == ITEMS
    assert int(parse.route_count_reg.value) == ROUTES
    dut.running.value = Release()
    watch.held = False
    await bench.settle()
    bench.check()
    first_hold = watch.counts()

    # two frames queued behind an idle writer
    frames = []
    for seq in (1, 2):
        records = [
            data_record(1, True, False, payload(rng, 2, 70)),
            data_record(2, True, True, bytes([41, 9])),
            tc_record(seq, 1),
            data_record(3, True, True, b""),
            data_record(4, True, True, bytes([43]) + bytes(range(20))),
            data_record(1, False, True, bytes(range(30))),
            data_record(5, True, True, bytes([44, 1, 2])),
        ]
        frames.append(frame(seq, records))
    beats = sum((len(raw) + 7) // 8 for raw in frames)
    assert beats < FIFO_BEATS, f"{beats} beats do not fit in the input FIFO"

    dut.running.value = Force(0)
    watch.held = True
    dut._log.info("writer held for %d cycles at a frame boundary", HOLD_CYCLES)
    bench.burst = True
    for raw in frames:
        bench.send(raw)
    await ClockCycles(dut.clk, HOLD_CYCLES)
    assert bench.idle()
    assert int(parse.item_count_reg.value) == ITEMS
    dut.running.value = Release()
    watch.held = False
    bench.burst = False
    await bench.settle()
    bench.check()
    assert bench.tc == bench.model.tc

    # random traffic after the holds
    seq = 3
    started = set()
    for _ in range(30):
        records = []
        for source in rng.sample(range(1, N_LINKS + 2), 3):
            first = source not in started
            address = rng.choice([1, 2, 3, 40, 41, 42, 43, 44])
            data = payload(rng, address, rng.randrange(1, 120)) if first else bytes(rng.randrange(0, 120))
            last = rng.random() < 0.6
            records.append(data_record(source, first, last, data))
            if last:
                started.discard(source)
            else:
                started.add(source)
        bench.send(frame(seq, records))
        seq += 1
    bench.send(frame(seq, [data_record(source, False, True, bytes(2)) for source in range(1, N_LINKS + 2)]))
    await bench.settle()
    bench.check()
    assert int(dut.free_cells.value) == 1024 - N_Q

    dut._log.info("first hold %s", first_hold)
    dut._log.info("both holds %s", watch.counts())
    assert watch.pops_held == 0, "the writer took items while held"
    assert watch.overflow == 0 and watch.fifo_peak < FIFO_BEATS
    assert first_hold["both_full"] > 0, "item and route queues never full together with a lookup waiting"
    assert first_hold["both_full_pending"] > 0, "route queue never full with a lookup pending"
    assert watch.item_full > first_hold["item_full"], "item queue not full in the second hold"
