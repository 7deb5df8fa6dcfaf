import cocotb
from cocotbext.axi import AxiStreamFrame

from sched_common import SlotWatch, configure_slots, finish, report, setup, swap_tables, write_rows
from sywmodel import REGS
from sywtb import EOP

ADDRESS = 41
IDLE_LIMIT = 170
# grant to output: the latency bound and two characters waiting in the
# output stage for the codec
LEAVE_SLACK = 10 + 2 * 11 + 4


def mask(*ports):
    value = 0
    for p in ports:
        value |= 1 << (p - 1)
    return value


class LinkRecorder:
    """Cycles in which the codec of one link was ready and the router offered
    nothing, and the cycle of every character taken, from the link bank's own
    sampling."""

    def __init__(self, tb, link):
        bank = tb.links
        self.bit = 1 << (link - 1)
        self.idle = []
        self.ready = 0
        self.takes = []
        sample = bank._sample
        take = bank._take
        sink = bank.sinks[link - 1]

        def sample_and_count(cycle):
            ready = bank._m_ready
            sample(cycle)
            if ready & self.bit:
                self.ready += 1
                if not bank._m_valid_prev & self.bit:
                    self.idle.append(cycle)

        def take_and_record(target, char, cycle):
            if target is sink:
                self.takes.append((cycle, char))
            take(target, char, cycle)

        bank._sample = sample_and_count
        bank._take = take_and_record
        # idle cycles are exactly those the bank would sleep through
        bank.stay_awake()

    def leads(self):
        """(cycle, characters) of every packet, from its first character."""
        packets = []
        current = None
        for cycle, char in self.takes:
            if current is None:
                current = (cycle, [])
            if char >= 0x100:
                packets.append(current)
                current = None
            else:
                current[1].append(char)
        return packets


class Streams:
    """Keeps every transmit stream saturated with short packets, each carrying
    its stream number after the scoreboard's source and sequence."""

    def __init__(self, tb, sb, rng, streams, lengths=(5, 16)):
        self.tb = tb
        self.sb = sb
        self.rng = rng
        self.streams = streams
        self.lengths = lengths
        self.running = True
        self.tasks = [cocotb.start_soon(self._feed(s)) for s in streams]

    async def _feed(self, stream):
        tb = self.tb
        source = tb.ln_tx[stream]
        while self.running:
            while self.running and source.queue_occupancy_frames < 4:
                seq, chars = self.sb.payload(tb.local_port, ADDRESS, self.rng.randint(*self.lengths), self.rng)
                chars[4] = stream
                self.sb.add(tb.local_port, seq, chars, end=EOP)
                data = bytes(chars)
                await source.send(AxiStreamFrame(data, tuser=[0] * len(data)))
            await tb.clocks(16)

    async def stop(self):
        self.running = False
        for task in self.tasks:
            await task


def owner(tb, row, mode, prio_order):
    """Stream that the row lets start, for saturated streams."""
    if mode == "whole_slot":
        proto = row >> tb.local_port
        return proto & 3 if proto >> 2 & 1 else None
    if not row >> (tb.local_port - 1) & 1:
        return None
    return prio_order[0]


def measure(tb, watch, recorder, start, end, mode, prio_order):
    """Idle cycles in every slot that lets a stream start, and the lateness of
    every leading character after the end of a slot its stream owns."""
    errors = []
    idle = sorted(recorder.idle)
    slots = watch.slot_bounds(start, end)
    worst = (0, None)
    per_slot = []
    for s, e, k, row in slots:
        if owner(tb, row, mode, prio_order) is None:
            continue
        count = sum(1 for c in idle if s <= c < e)
        per_slot.append(count)
        if count > worst[0]:
            worst = (count, (s, k))
        if count > IDLE_LIMIT:
            errors.append(f"{mode}: slot {k} from {s} to {e}: link idle {count} cycles, limit {IDLE_LIMIT}")
    report(tb, f"{mode} cycles with the codec ready, idle among them",
           (recorder.ready, len(recorder.idle)))
    report(tb, f"{mode} slots measured", len(per_slot))
    report(tb, f"{mode} worst idle in an allowed slot (cycles, slot start)", worst)
    report(tb, f"{mode} mean idle in an allowed slot (cycles)",
           f"{sum(per_slot) / max(1, len(per_slot)):.1f}")
    if not per_slot:
        errors.append(f"{mode}: no allowed slot measured")

    late = 0
    streams = {}
    for cycle, chars in recorder.leads():
        if cycle < start + 2000 or cycle > end or len(chars) < 5:
            continue
        stream = chars[4]
        streams[stream] = streams.get(stream, 0) + 1
        owned = [c for c in range(cycle - LEAVE_SLACK, cycle + 1)
                 if owner(tb, watch.row_cur.at(c), mode, prio_order) == stream]
        if not owned:
            errors.append(
                f"{mode}: leading character of stream {stream} left at {cycle}, no owned slot in the"
                f" {LEAVE_SLACK} cycles before"
            )
            continue
        lateness = cycle - owned[-1]
        late = max(late, lateness)
    report(tb, f"{mode} packets by stream", streams)
    report(tb, f"{mode} latest leading character after its owned slot ended (cycles)", late)
    return errors


async def run_mode(tb, sb, rng, watch, recorder, mode, epochs):
    streams = Streams(tb, sb, rng, range(4))
    await tb.clocks(500)
    start = tb.cycle
    await tb.clocks(epochs * 4 * 1024)
    end = tb.cycle
    await streams.stop()
    return start, end


@cocotb.test()
async def test_in_slot_idle(dut):
    """Saturated local streams to link 1, whole-slot and priority mode."""
    tb, sb, rng = await setup(dut, seed=91)
    watch = SlotWatch(dut)
    recorder = LinkRecorder(tb, 1)
    errors = []
    await tb.set_route(ADDRESS, [1])
    await configure_slots(tb, 1024, 4, k=2)
    local = tb.local_port
    rows = [mask(local, 2), mask(local), mask(3), mask(local, 4)]
    protocols = [0, 1, None, 2]
    await write_rows(tb, rows, protocols)
    await swap_tables(tb)
    # stream 1 has the highest priority, then 2, 0, 3
    await tb.write(REGS.LN_PRIO, 1 << 0 | 3 << 2 | 2 << 4 | 0 << 6)
    await tb.set_ctrl(master=True)
    await tb.clocks(50)
    await tb.set_ctrl(sched=True)

    start, end = await run_mode(tb, sb, rng, watch, recorder, "whole_slot", 8)
    errors += measure(tb, watch, recorder, start, end, "whole_slot", [1, 2, 0, 3])

    await tb.set_ctrl(share_prio=True)
    start, end = await run_mode(tb, sb, rng, watch, recorder, "priority", 8)
    errors += measure(tb, watch, recorder, start, end, "priority", [1, 2, 0, 3])

    await tb.idle(timeout=100000)
    summary = sb.check()
    errors += sb.errors
    missing = sb.missing(summary)
    report(tb, "local packets delivered", summary["delivered"])
    if missing:
        errors.append(f"{missing} local packets missing or partial")
    finish(tb, errors)
