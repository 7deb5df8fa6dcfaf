import cocotb
from cocotb.triggers import ClockCycles

from common import finish, setup
from sywmodel import REGS, DataRecord, TunnelReceiver, TunnelTxChecker, build_frame, parse_frame
from sywmodel.tunnel import FrameError
from sywtb import EEP, EOP
from tunnel_common import (
    compare_link,
    idle_free_errors,
    link_packets,
    port26_errors,
    rx_counter_errors,
    take_frames,
    tunnel_on,
    wait_frames,
)

FLUSH = 256


class Remote:
    """Far end of the tunnel: numbers the frames it sends and keeps the
    receiver model up to date with every frame the block sees."""

    def __init__(self, tb, session=1):
        self.tb = tb
        self.model = TunnelReceiver(tb.tunnel, tb.router)
        self.model.set_on(True)
        self.sequence = 0
        self.session = session

    async def send(self, records, bad=False, lost=False, restart=False):
        """With `restart` the far end starts a new session: the next session
        number, sequence zero and RESTART set."""
        config = self.tb.tunnel
        if restart:
            self.sequence = 0
            self.session = (self.session + 1) & 0xFFFF
        frame = build_frame(config, self.sequence, records, dst=config.local, src=config.remote,
                            restart=restart, session=self.session)
        self.sequence = (self.sequence + 1) & 0xFFFF
        if lost:
            return
        await self.send_bytes(frame, bad=bad)

    async def send_bytes(self, data, bad=False):
        self.model.frame(data, bad=bad)
        await self.tb.mac_rx.send(data, bad=bad)
        await self.tb.mac_rx.wait()

    def expected(self, link):
        return [(chars, end) for chars, end, _ in self.model.queues[link]]


def packet(rng, address, length):
    return bytes([address] + [rng.randrange(256) for _ in range(length - 1)])


def segments(source, data, cuts, eep=False):
    """Records of one packet cut at the given offsets."""
    edges = [0] + list(cuts) + [len(data)]
    records = []
    for index in range(len(edges) - 1):
        last = index == len(edges) - 2
        records.append(
            DataRecord(source, data[edges[index] : edges[index + 1]], first=index == 0,
                       last=last, eep=eep and last)
        )
    return records


def whole(source, data, eep=False):
    return DataRecord(source, data, eep=eep)


async def rx_sequence(tb):
    return await tb.read(REGS.TUN_SEQ) >> 16


async def tunnel_and_routes(tb):
    """Tunnel on and address 39 + n routed to link n. Returns the errors."""
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    for link in range(1, tb.n + 1):
        await tb.set_route(39 + link, [link])
    return errors


async def receiver_setup(dut, seed):
    """Bench with the tunnel on, address 39 + n routed to link n, and a far
    end that sends frames."""
    tb, _, rng = await setup(dut, seed=seed)
    errors = await tunnel_and_routes(tb)
    return tb, rng, Remote(tb), errors


async def receiver_errors(tb, remote, sequence=True):
    """Receive counters, port 26, free cells and, unless told not to, the
    expected receive number, each against the receiver model."""
    errors, counters = await rx_counter_errors(tb, remote.model.counts)
    errors += await port26_errors(tb, counters)
    errors += await idle_free_errors(tb)
    if sequence is not False:
        expected = remote.sequence if sequence is True else sequence
        seen = await rx_sequence(tb)
        if seen != expected:
            errors.append(f"TUN_SEQ receive number {seen}, expected {expected}")
    return errors


async def irq_errors(tb, bits, name):
    status = await tb.read(REGS.IRQ_STATUS)
    missing = bits & ~status
    if missing:
        return [f"{name}: IRQ_STATUS {status:#06x}, bits {missing:#06x} not set"]
    return []


@cocotb.test()
async def test_lost_frame(dut):
    tb, sb, rng = await setup(dut, seed=101)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    await tb.set_route(40, [2])
    await tb.set_route(41, [3])
    remote = Remote(tb)
    first = packet(rng, 40, 500)
    other = packet(rng, 41, 20)
    after = packet(rng, 40, 30)
    head, middle, tail = segments(3, first, [200, 400])

    await remote.send([head, whole(4, other)])
    await ClockCycles(tb.dut.clk, 400)
    await remote.send([middle], lost=True)
    await remote.send([tail, whole(3, after)])
    await tb.idle(timeout=40000, quiet=400)

    compare_link(tb, 2, remote.expected(2), errors, "lost frame")
    compare_link(tb, 3, remote.expected(3), errors, "lost frame")
    if remote.expected(2)[0] != (list(first[:200]), EEP):
        errors.append(f"model gives {remote.expected(2)[0][1]:#x} for the packet that lost its middle")
    tb.log.info(f"model counts {remote.model.counts}")
    errors += await receiver_errors(tb, remote, sequence=3)
    errors += await irq_errors(tb, REGS.IRQ_TUN_RX_GAP | REGS.IRQ_TUN_RX_DROP, "lost frame")
    finish(tb, errors)


@cocotb.test()
async def test_bad_frame(dut):
    tb, rng, remote, errors = await receiver_setup(dut, 102)

    # a bad frame followed by a good frame with the same number
    long_packet = packet(rng, 41, 600)
    single = packet(rng, 42, 24)
    opened = packet(rng, 43, 150)
    head, middle, tail = segments(3, long_packet, [200, 400])
    opened_head, opened_tail = segments(5, opened, [100])
    await remote.send([head])
    await ClockCycles(tb.dut.clk, 300)
    retry = remote.sequence
    await remote.send([middle, whole(4, single), opened_head], bad=True)
    remote.sequence = retry
    await remote.send([middle, whole(4, single), opened_head])
    await remote.send([tail, opened_tail])
    await tb.idle(timeout=40000, quiet=400)
    for link in (2, 3, 4):
        compare_link(tb, link, remote.expected(link), errors, "bad frame repeated")
    tb.log.info(f"after the repeated frame: model counts {remote.model.counts}")

    # a bad frame that is not repeated
    second = packet(rng, 41, 450)
    head, middle, tail = segments(3, second, [150, 300])
    await remote.send([head])
    await remote.send([middle], bad=True)
    await remote.send([tail])
    await tb.idle(timeout=40000, quiet=400)
    for link in (2, 3, 4):
        compare_link(tb, link, remote.expected(link), errors, "bad frame")
    tb.log.info(f"model counts {remote.model.counts}")
    errors += await receiver_errors(tb, remote, sequence=False)
    errors += await irq_errors(
        tb, REGS.IRQ_TUN_RX_ERROR | REGS.IRQ_TUN_RX_GAP | REGS.IRQ_TUN_RX_DROP, "bad frame"
    )
    finish(tb, errors)


@cocotb.test()
async def test_short_and_foreign_frames(dut):
    """A 1-byte and a 13-byte frame, a 14-byte frame of another EtherType, a
    14-byte frame of the tunnel's EtherType and a frame marked bad, each
    after a good frame and while a segmented packet is open. Counters and
    the error interrupt are checked against the model after every step."""
    tb, rng, remote, errors = await receiver_setup(dut, 112)
    config = tb.tunnel
    empty = build_frame(config, 0, [], dst=config.local, src=config.remote)
    foreign = empty[:12] + bytes([0x08, 0x00])

    def rejected():
        return remote.model.counts.get("bad", 0) + remote.model.counts.get("ignored", 0)

    async def step_errors(name, before):
        await ClockCycles(tb.dut.clk, 200)
        found, _ = await rx_counter_errors(tb, remote.model.counts)
        found = [f"{name}: {error}" for error in found]
        counts = remote.model.counts
        flagged = rejected() > before
        status = await tb.read(REGS.IRQ_STATUS)
        if flagged != bool(status & REGS.IRQ_TUN_RX_ERROR):
            found.append(f"{name}: IRQ_STATUS {status:#06x}, frame error bit expected "
                         f"{'set' if flagged else 'clear'}")
        await tb.write(REGS.IRQ_STATUS, 0xFFFFFFFF)
        tb.log.info(f"after the {name}: model counts {counts}")
        return found

    # open packet on source 3 spans every step
    long_packet = packet(rng, 42, 800)
    head, second, third, fourth, fifth, tail = segments(3, long_packet,
                                                        [160, 320, 480, 560, 640])
    cut = packet(rng, 43, 300)
    cut_head, cut_middle, cut_tail = segments(4, cut, [100, 200])
    await tb.write(REGS.IRQ_STATUS, 0xFFFFFFFF)
    await remote.send([head, whole(1, packet(rng, 40, 30))])
    errors += await step_errors("first frame", 0)

    steps = [
        ("1-byte frame", empty[:1], [second, whole(2, packet(rng, 41, 20))]),
        ("13-byte frame", empty[:13], [third, whole(1, packet(rng, 40, 45))]),
        ("14-byte frame of EtherType 0x0800", foreign, [fourth, cut_head]),
        ("14-byte frame of the tunnel's EtherType", empty[:14], [fifth]),
    ]
    for name, data, records in steps:
        before = rejected()
        await remote.send_bytes(data)
        await remote.send(records)
        errors += await step_errors(name, before)

    # marked bad: its records are lost and the next frame is a gap
    before = rejected()
    await remote.send([tail, cut_middle, whole(2, packet(rng, 41, 25))], bad=True)
    await remote.send([cut_tail, whole(1, packet(rng, 40, 35))])
    errors += await step_errors("frame marked bad", before)
    await tb.idle(timeout=40000, quiet=400)

    for link in range(1, tb.n + 1):
        compare_link(tb, link, remote.expected(link), errors, "short and foreign frames")
    errors += await receiver_errors(tb, remote)
    finish(tb, errors)


@cocotb.test()
async def test_malformed_records(dut):
    """Frames with one data record from source port 0, N_LINKS + 2 or 31,
    of 257 bytes, or whose padding runs past the end of the frame, each
    after good records of its own frame and while a segmented packet is
    open. The good records follow in a frame of the same number, and a
    frame at the limits (source N_LINKS + 1, 256 bytes) must be good."""
    tb, rng, remote, errors = await receiver_setup(dut, 113)
    config = tb.tunnel

    long_packet = packet(rng, 42, 900)
    head, *middles, tail = segments(3, long_packet, [120, 240, 360, 480, 600, 700, 800])
    await remote.send([head])
    cases = [
        ("source port 0", DataRecord(0, packet(rng, 40, 20)), 0),
        ("source port N_LINKS + 2", DataRecord(tb.n + 2, packet(rng, 40, 20)), 0),
        ("source port 31", DataRecord(31, packet(rng, 40, 20)), 0),
        ("record of 257 bytes", DataRecord(4, packet(rng, 43, 257)), 0),
        ("record padding past the frame", DataRecord(4, packet(rng, 43, 61)), 3),
    ]
    for (name, record, cut), middle in zip(cases, middles):
        good = [middle, whole(2, packet(rng, 41, 30))]
        data = build_frame(config, remote.sequence, good + [record], dst=config.local,
                           src=config.remote, session=remote.session, pad=False)
        before = remote.model.counts.get("bad", 0)
        await remote.send_bytes(data[: len(data) - cut])
        await remote.send(good)
        await ClockCycles(tb.dut.clk, 200)
        if remote.model.counts.get("bad", 0) != before + 1:
            errors.append(f"{name}: the model does not take the frame as malformed")
        found, _ = await rx_counter_errors(tb, remote.model.counts)
        errors += [f"{name}: {error}" for error in found]

    edge = [middles[-1], tail, whole(tb.n + 1, packet(rng, 41, 30)),
            whole(4, packet(rng, 43, 256))]
    await remote.send(edge)
    await tb.idle(timeout=40000, quiet=400)
    tb.log.info(f"model counts {remote.model.counts}")

    for link in range(1, tb.n + 1):
        compare_link(tb, link, remote.expected(link), errors, "malformed records")
    if remote.expected(3) != [(list(long_packet), EOP)]:
        errors.append("the model does not deliver the long packet whole")
    errors += await receiver_errors(tb, remote)
    errors += await irq_errors(tb, REGS.IRQ_TUN_RX_ERROR, "malformed records")
    finish(tb, errors)


@cocotb.test()
async def test_queue_limit(dut):
    """Queues 2 and 3 are limited to three cells, one of which each queue
    keeps in reserve. On queue 2 the third packet's first segment is refused
    and its later segments are discarded with it. Queue 3 has its link
    stopped, so its packet's last segment is refused and ends the packet."""
    tb, sb, rng = await setup(dut, seed=103)
    errors = await tunnel_and_routes(tb)
    limit = 3
    await tb.write(REGS.PORT_QUEUE_LIMIT(2), limit)
    await tb.write(REGS.PORT_QUEUE_LIMIT(3), limit)
    value = await tb.read(REGS.PORT_QUEUE_LIMIT(2))
    if value != limit:
        errors.append(f"QUEUE_LIMIT reads {value}, written {limit}")
    tb.links.set_running(3, False)
    await ClockCycles(tb.dut.clk, 20)
    remote = Remote(tb)

    first = packet(rng, 41, 64)
    second = packet(rng, 41, 64)
    dropped = packet(rng, 41, 192)
    later = packet(rng, 41, 40)
    cut = packet(rng, 42, 192)
    drop_head, drop_middle, drop_tail = segments(3, dropped, [64, 128])
    await remote.send([whole(1, first), whole(2, second), drop_head] + segments(4, cut, [64]))
    await ClockCycles(tb.dut.clk, 2000)
    await remote.send([drop_middle])
    await remote.send([drop_tail, whole(3, later)])
    await ClockCycles(tb.dut.clk, 1000)
    free_stopped = await tb.read(REGS.TUN_FREE)
    tb.links.set_running(3, True)
    await tb.idle(timeout=40000, quiet=400)

    compare_link(tb, 2, [(list(first), EOP), (list(second), EOP), (list(later), EOP)], errors)
    compare_link(tb, 3, [(list(cut[:64]), EEP)], errors)
    counters = await tb.global_counters()
    tb.log.info(
        f"TUN_FREE with link 3 stopped {free_stopped}; "
        + ", ".join(f"{n} {v}" for n, v in counters.items() if n.startswith("RX_"))
    )
    # the refused first segment is a drop, the packet cut by a refused later
    # segment is delivered and counted as ended with EEP
    want = {"RX_FRAME": 3, "RX_QUEUE_DROP": 1, "RX_EEP_END": 1}
    for name, value in counters.items():
        if name.startswith("RX_") and value != want.get(name, 0):
            errors.append(f"counter {name}: {value}, expected {want.get(name, 0)}")
    errors += await port26_errors(tb, counters)
    errors += await idle_free_errors(tb)
    errors += await irq_errors(tb, REGS.IRQ_TUN_RX_DROP, "queue limit")
    finish(tb, errors)


@cocotb.test()
async def test_short_packets(dut):
    """One packet at a time, of 1 to 17 data characters, into an idle
    tunnel. Each must leave whole in a frame of its own once FLUSH has run
    out."""
    tb, sb, rng = await setup(dut, seed=104)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    await tb.write(REGS.FLUSH, FLUSH)
    await tb.set_route(40, [tb.tunnel_port])
    checker = TunnelTxChecker(tb.tunnel, tb.n)
    take_frames(tb, checker)
    latencies = []
    for length in range(1, 18):
        link = (length - 1) % tb.n + 1
        chars = [40] + [rng.randrange(256) for _ in range(length - 1)]
        end = EEP if length == 9 else EOP
        sent = tb.links.send(link, chars + [end])
        if not await wait_frames(tb, 1, 4 * FLUSH + 1000):
            errors.append(f"length {length}: no frame")
            continue
        await ClockCycles(tb.dut.clk, 2 * FLUSH)
        frames = take_frames(tb, checker)
        packets = list(checker.packets)
        checker.packets.clear()
        if len(frames) != 1 or len(packets) != 1:
            errors.append(f"length {length}: {len(frames)} frames, {len(packets)} packets")
            continue
        cycle, data = frames[0]
        records = parse_frame(data).records
        if len(records) != 1:
            errors.append(f"length {length}: {len(records)} records in its frame")
        source, got, got_end, _ = packets[0]
        if (source, got, got_end) != (link, chars, end):
            errors.append(
                f"length {length}: port {source}, {len(got)} chars end {got_end:#x}, "
                f"expected port {link}, {chars} end {end:#x}"
            )
        latency = cycle - sent.lead_cycle
        latencies.append(latency)
        if latency < FLUSH:
            errors.append(f"length {length}: frame {latency} cycles after the address, FLUSH {FLUSH}")
    tb.log.info(f"frame start after the address character, lengths 1 to 17: {latencies}")
    errors += checker.errors
    counter_errors, counters = await tb.expect_counters({"TX_FRAME": checker.frames})
    errors += counter_errors
    finish(tb, errors)


@cocotb.test()
async def test_empty_packets(dut):
    """Path address 26 and nothing else. Each must leave as one zero-length
    record with both segment flags set, in order among its source's
    packets. In the other direction a zero-length first segment only ends
    its source's open packet."""
    tb, sb, rng = await setup(dut, seed=105)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    await tb.write(REGS.FLUSH, FLUSH)
    checker = TunnelTxChecker(tb.tunnel, tb.n)
    take_frames(tb, checker)
    tunnel = tb.tunnel_port

    # one alone
    tb.links.send(1, [tunnel, EOP])
    if not await wait_frames(tb, 1, 4 * FLUSH + 1000):
        errors.append("lone empty packet: no frame")
    await ClockCycles(tb.dut.clk, 2 * FLUSH)
    frames = take_frames(tb, checker)
    if [p[:3] for p in checker.packets] != [(1, [], EOP)]:
        errors.append(f"lone empty packet: {[p[:3] for p in checker.packets]} in {len(frames)} frames")
    checker.packets.clear()

    # runs of them from every link, then a packet with data
    count = 60
    expected = {}
    for link in range(1, tb.n + 1):
        expected[link] = []
        for index in range(count):
            end = EEP if (index + link) % 3 == 0 else EOP
            tb.links.send(link, [tunnel, end])
            expected[link].append(([], end))
        data = [rng.randrange(256) for _ in range(10)]
        tb.links.send(link, [tunnel] + data + [EOP])
        expected[link].append((data, EOP))
    await tb.idle(timeout=60000, quiet=3 * FLUSH)
    frames = take_frames(tb, checker)
    empty_records = 0
    for _, data in frames:
        try:
            for record in parse_frame(data).records:
                if isinstance(record, DataRecord) and not record.data:
                    empty_records += 1
                    if not (record.first and record.last):
                        errors.append(f"zero-length record of port {record.source} "
                                      f"with first {record.first} last {record.last}")
        except FrameError as error:
            errors.append(str(error))
    seen = {link: [] for link in expected}
    for source, chars, end, _ in checker.packets:
        seen.setdefault(source, []).append((chars, end))
    for link in expected:
        if seen[link] != expected[link]:
            got = [(len(c), e) for c, e in seen[link]]
            errors.append(f"link {link}: {len(got)} packets {got[:8]}..., expected {len(expected[link])}")
    tb.log.info(f"{empty_records} zero-length records in {len(frames)} frames")
    if empty_records != count * tb.n:
        errors.append(f"{empty_records} zero-length records, {count * tb.n} empty packets sent")
    errors += checker.errors
    counter_errors, counters = await tb.expect_counters({"TX_FRAME": checker.frames})
    errors += counter_errors

    # received zero-length first segments end their source's packet only
    await tb.set_route(42, [2])
    remote = Remote(tb)
    opened = packet(rng, 42, 300)
    after = packet(rng, 42, 20)
    head, _ = segments(3, opened, [200])
    await remote.send([head, whole(4, b"")])
    await ClockCycles(tb.dut.clk, 300)
    await remote.send([whole(3, b""), whole(3, after)])
    await tb.idle(timeout=40000, quiet=400)
    compare_link(tb, 2, remote.expected(2), errors, "received empty packets")
    tb.log.info(f"received empty packets: model counts {remote.model.counts}")
    errors += await receiver_errors(tb, remote, sequence=False)
    finish(tb, errors)


@cocotb.test()
async def test_receive_off_on(dut):
    """The tunnel is turned off while a received packet is open and on again
    before its last segment arrives. The frame with its middle is ignored,
    and the tail must not be joined to the head."""
    tb, rng, remote, errors = await receiver_setup(dut, 106)
    split = packet(rng, 41, 600)
    other = packet(rng, 42, 30)
    after = packet(rng, 41, 30)
    head, middle, tail = segments(3, split, [256, 512])

    await remote.send([head, whole(4, other)])
    await ClockCycles(tb.dut.clk, 400)
    if not await tunnel_on(tb, False):
        errors.append("STATUS.TUNNEL_RUNNING still set after turning the tunnel off")
    remote.model.set_on(False)
    await remote.send([middle])
    await ClockCycles(tb.dut.clk, 200)
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set again")
    remote.model.set_on(True)
    await remote.send([tail, whole(3, after)])
    await tb.idle(timeout=40000, quiet=400)

    for link in (2, 3):
        compare_link(tb, link, remote.expected(link), errors, "off and on")
    for chars, end, _ in link_packets(tb, 2):
        if len(chars) > 256:
            errors.append(f"link 2: packet of {len(chars)} chars joins data across the off period")
    tb.log.info(f"model counts {remote.model.counts}")
    errors += await receiver_errors(tb, remote)
    finish(tb, errors)


@cocotb.test()
async def test_remote_restart(dut):
    """The far end restarts while a packet is open, once with a sequence
    number that is a gap and once with the number the receiver expects, so
    that only RESTART tells it. Neither may join the open packet to the
    segment that follows the restart."""
    tb, rng, remote, errors = await receiver_setup(dut, 109)

    # restart that is also a gap
    split = packet(rng, 42, 400)
    after = packet(rng, 42, 30)
    head, tail = segments(3, split, [256])
    await remote.send([head], restart=True)
    await ClockCycles(tb.dut.clk, 300)
    await remote.send([tail, whole(3, after)], restart=True)
    await tb.idle(timeout=40000, quiet=400)
    tb.log.info(f"restart with a gap: model counts {remote.model.counts}")

    # restart with the expected number
    remote.sequence = 0xFFFE
    split = packet(rng, 43, 600)
    after = packet(rng, 43, 30)
    head, middle, tail = segments(4, split, [200, 400])
    await remote.send([head])
    await remote.send([middle])
    await ClockCycles(tb.dut.clk, 300)
    await remote.send([tail, whole(4, after)], restart=True)
    await tb.idle(timeout=40000, quiet=400)
    tb.log.info(f"restart without a gap: model counts {remote.model.counts}")

    for link in (3, 4):
        compare_link(tb, link, remote.expected(link), errors, "restart")
    errors += await receiver_errors(tb, remote)
    finish(tb, errors)


@cocotb.test()
async def test_transmit_off_on(dut):
    """The tunnel is turned off while a long packet is passing into it and on
    again while the rest of that packet still arrives from its link. Frames
    after turning on start again from sequence zero and must carry none of
    its tail."""
    tb, sb, rng = await setup(dut, seed=107)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    await tb.write(REGS.FLUSH, FLUSH)
    tunnel = tb.tunnel_port
    long_data = [rng.randrange(256) for _ in range(1500)]
    long_packet = tb.links.send(1, [tunnel] + long_data + [EOP])
    for _ in range(2000):
        if len(long_packet.accepted) >= 500:
            break
        await ClockCycles(tb.dut.clk, 16)
    off_cycle = tb.cycle
    if not await tunnel_on(tb, False):
        errors.append("STATUS.TUNNEL_RUNNING still set after turning the tunnel off")
    await ClockCycles(tb.dut.clk, 300)
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set again")
    on_cycle = tb.cycle
    for _ in range(2000):
        if tb.links.sources[0].packet is None:
            break
        await ClockCycles(tb.dut.clk, 16)
    else:
        errors.append(f"link 1 stalled with {len(long_packet.accepted)} characters of 1,502 taken")
    tail_end = tb.cycle
    late = [rng.randrange(256) for _ in range(40)]
    other = [rng.randrange(256) for _ in range(40)]
    tb.links.send(1, [tunnel] + late + [EOP])
    tb.links.send(2, [tunnel] + other + [EOP])
    await tb.idle(timeout=40000, quiet=3 * FLUSH)
    tb.log.info(f"off at {off_cycle}, on at {on_cycle}, tail of the long packet accepted by {tail_end}")

    # the far end restarts its numbering at sequence zero
    checker = TunnelTxChecker(tb.tunnel, tb.n)
    before = []
    after = []
    for cycle, data in take_frames(tb):
        frame = parse_frame(data)
        if cycle > on_cycle and not after:
            checker.restart()
            if frame.sequence != 0:
                errors.append(f"first frame after turning on has sequence {frame.sequence}")
        (after if cycle > on_cycle else before).append(frame)
        checker.frame(data, cycle)
    head = [b for f in before for r in f.records if isinstance(r, DataRecord) and r.source == 1
            for b in r.data]
    tb.log.info(
        f"{len(before)} frames before turning on with {len(head)} bytes of the long packet, "
        f"{len(after)} after"
    )
    if head != long_data[: len(head)]:
        errors.append("the long packet's head differs from what link 1 sent")
    opened = set()
    for frame in after:
        for record in frame.records:
            if not isinstance(record, DataRecord):
                continue
            if record.first:
                opened.add(record.source)
            elif record.source not in opened:
                errors.append(
                    f"frame {frame.sequence} after turning on continues port {record.source}'s "
                    f"packet with {len(record.data)} bytes"
                )
    packets = [(s, c, e) for s, c, e, _ in checker.packets]
    want = [(1, late, EOP), (2, other, EOP)]
    if sorted(packets) != sorted(want):
        errors.append(f"packets after turning on: {[(s, len(c), e) for s, c, e in packets]}, "
                      f"expected ports 1 and 2 with 40 characters each")
    errors += checker.errors
    counter_errors, counters = await tb.expect_counters(
        {"TX_FRAME": len(before) + len(after), "TX_SPILL": 1}
    )
    errors += counter_errors
    errors += await port26_errors(tb, counters)
    finish(tb, errors)


@cocotb.test()
async def test_stopped_link(dut):
    """Received packets for stopped links. The direct queue's packets are
    spilled one after another by the reader's head-of-line timeout, a group
    with no running member is spilled at once, and a distribution member
    that does not run is removed."""
    tb, sb, rng = await setup(dut, seed=108)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    hol = 4
    await tb.set_hol(tb.tunnel_port, hol)
    await tb.set_route(40, [3])
    await tb.set_route(41, [2, 3])
    await tb.set_route(42, [3, 4], distribution=True)
    await tb.set_route(43, [1])
    tb.links.set_running(2, False)
    tb.links.set_running(3, False)
    await ClockCycles(tb.dut.clk, 20)
    free_before = await tb.read(REGS.TUN_FREE)
    remote = Remote(tb)

    waiting = [packet(rng, 40, 64), packet(rng, 40, 100)]
    group = packet(rng, 41, 30)
    spread = packet(rng, 42, 30)
    direct = packet(rng, 43, 30)
    await remote.send([whole(1, waiting[0]), whole(1, waiting[1]), whole(2, group),
                       whole(3, spread), whole(4, direct)])
    committed = tb.cycle

    # timeouts as they are counted
    marks = []
    last = 0
    while tb.cycle - committed < 8 * hol * 64:
        value = await tb.global_counter("RX_TIMEOUT")
        if value != last:
            marks.append((tb.cycle - committed, value))
            last = value
        await ClockCycles(tb.dut.clk, 8)
    tb.log.info(f"RX_TIMEOUT (cycles after the frame, count) {marks}, HOL {hol} x 64 cycles")
    steps = [cycle for cycle, _ in marks]
    if [value for _, value in marks] != [1, 2]:
        errors.append(f"reader timeouts counted as {marks}, expected one at a time up to 2")
    elif not (hol - 1) * 64 <= steps[1] - steps[0] <= hol * 64 + 200:
        errors.append(f"second timeout {steps[1] - steps[0]} cycles after the first")
    free_after = await tb.read(REGS.TUN_FREE)
    tb.log.info(f"TUN_FREE {free_before} before the frame, {free_after} after the timeouts")

    counters = await tb.global_counters()
    tb.log.info(", ".join(f"{n} {v}" for n, v in counters.items() if v))
    want = {"RX_FRAME": 1, "RX_TIMEOUT": 2, "RX_SPILL": 1}
    for name, value in counters.items():
        if name.startswith("RX_") and value != want.get(name, 0):
            errors.append(f"counter {name}: {value}, expected {want.get(name, 0)}")
    if counters["MCAST_REMOVED"] != 1:
        errors.append(f"MCAST_REMOVED {counters['MCAST_REMOVED']}, expected 1")
    drain = await tb.read(REGS.PCNT_DRAIN(3))
    if drain != 1:
        errors.append(f"port 3 DRAIN {drain}, expected 1 for the removed member")
    errors += await port26_errors(tb, counters)

    # the links run again and the queues still work
    tb.links.set_running(2, True)
    tb.links.set_running(3, True)
    await ClockCycles(tb.dut.clk, 20)
    again = packet(rng, 40, 30)
    group_again = packet(rng, 41, 30)
    await remote.send([whole(1, again), whole(2, group_again)])
    await tb.idle(timeout=40000, quiet=400)
    compare_link(tb, 1, [(list(direct), EOP)], errors, "stopped links")
    compare_link(tb, 4, [(list(spread), EOP)], errors, "stopped links")
    on_two = [tuple(c) for c, e, s in link_packets(tb, 2)]
    on_three = [tuple(c) for c, e, s in link_packets(tb, 3)]
    if tuple(again) not in on_three:
        errors.append("link 3: packet sent after the link ran again not delivered")
    if (on_two + on_three).count(tuple(group_again)) != 1:
        errors.append("group packet sent after the links ran again not delivered once")
    extra = [c for c in on_two + on_three if c not in (tuple(again), tuple(group_again))]
    if extra:
        errors.append(f"links 2 and 3: {len(extra)} packets sent while they were stopped")
    errors += await idle_free_errors(tb)
    finish(tb, errors)


async def refused_packet_errors(tb, remote, rng, link, source, refused, name):
    """Let the stopped link of a packet cut by a refused segment run, then
    send one more packet from the same source. The link must take the
    packet's 64-byte first segment with an EEP and then the new packet, and
    the counters must show the packet's four frames and the new one as good
    and the cut packet once, as ended with EEP."""
    await ClockCycles(tb.dut.clk, 300)
    tb.links.set_running(link, True)
    await tb.idle(timeout=40000, quiet=400)
    after = packet(rng, refused[0], 40)
    await remote.send([whole(source, after)])
    await tb.idle(timeout=40000, quiet=400)

    errors = []
    compare_link(tb, link, [(list(refused[:64]), EEP), (list(after), EOP)], errors, name)
    counters = await tb.global_counters()
    want = {"RX_FRAME": 5, "RX_EEP_END": 1}
    for counter, value in counters.items():
        if counter.startswith("RX_") and value != want.get(counter, 0):
            errors.append(f"{name}: counter {counter}: {value}, expected {want.get(counter, 0)}")
    errors += await port26_errors(tb, counters)
    errors += await irq_errors(tb, REGS.IRQ_TUN_RX_DROP, name)
    return errors, counters


@cocotb.test()
async def test_refused_segment_followers(dut):
    """A later segment refused by its queue limit, followed by more segments
    of the same packet that would fit. The packet leaves with its first
    segment and an EEP, the followers are discarded, and the packet is
    counted once, as ended with EEP. A new packet of the same source then
    passes."""
    tb, sb, rng = await setup(dut, seed=110)
    errors = await tunnel_and_routes(tb)
    await tb.write(REGS.PORT_QUEUE_LIMIT(3), 3)
    tb.links.set_running(3, False)
    await ClockCycles(tb.dut.clk, 20)
    remote = Remote(tb)

    # queue 3 holds its reserve cell, the first segment's cell and the open
    # packet's reserve, so the two-cell middle segment is refused
    refused = packet(rng, 42, 64 + 128 + 64 + 40)
    head, middle, follower, tail = segments(4, refused, [64, 192, 256], eep=False)
    other = packet(rng, 41, 50)
    await remote.send([head])
    await remote.send([middle])
    await ClockCycles(tb.dut.clk, 300)
    free_after_refusal = await tb.read(REGS.TUN_FREE)
    await remote.send([follower, whole(1, other)])
    await remote.send([tail])
    refused_errors, counters = await refused_packet_errors(tb, remote, rng, 3, 4, refused,
                                                           "followers")
    errors += refused_errors

    compare_link(tb, 2, [(list(other), EOP)], errors, "other queue")
    for chars, end, _ in link_packets(tb, 3):
        if len(chars) > 64 and chars[:64] == list(refused[:64]):
            errors.append(f"link 3: {len(chars)} characters, data after the refusal was joined")
    tb.log.info(f"TUN_FREE after the refusal {free_after_refusal}; "
                + ", ".join(f"{n} {v}" for n, v in counters.items() if n.startswith("RX_")))
    errors += await idle_free_errors(tb)
    finish(tb, errors)


async def fill_free(tb, remote, rng, target, queues):
    """Whole packets into stopped queues until TUN_FREE reads `target`. A
    whole packet takes the queue's reserve cell for its first data cell and
    one new cell for each further data cell and for the queue's next reserve,
    so a 256-byte packet takes 4 free cells and a 64-byte one takes 1."""
    free = await tb.read(REGS.TUN_FREE)
    turn = 0
    while free > target:
        big = min((free - target) // 4, 5)
        size = 256 if big else 64
        count = big if big else min(free - target, 20)
        records = []
        for _ in range(count):
            queue = queues[turn % len(queues)]
            turn += 1
            records.append(whole(queue, packet(rng, 39 + queue, size)))
        await remote.send(records)
        await ClockCycles(tb.dut.clk, 100)
        now = await tb.read(REGS.TUN_FREE)
        taken = count * (4 if big else 1)
        if now != free - taken:
            return now, f"TUN_FREE {now} after {count} packets of {size} bytes, expected {free - taken}"
        free = now
    return free, None


@cocotb.test()
async def test_refused_segment_followers_no_cell(dut):
    """As above, but the later segment is refused because the buffer has too
    few free cells. Queues 1 to 3 are filled until five cells are free, the
    first segment of a packet for queue 4 takes two (its cell and the open
    packet's reserve, plus the queue's next reserve in place of the one it
    used), and its four-cell middle segment then finds three."""
    tb, sb, rng = await setup(dut, seed=111)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    for link in range(1, tb.n + 1):
        await tb.set_route(39 + link, [link])
        await tb.write(REGS.PORT_QUEUE_LIMIT(link), 1024)
        tb.links.set_running(link, False)
    await ClockCycles(tb.dut.clk, 20)
    remote = Remote(tb)
    free, problem = await fill_free(tb, remote, rng, 5, [1, 2, 3])
    if problem:
        errors.append(problem)
    await tb.clear_counters()

    refused = packet(rng, 43, 64 + 256 + 64 + 40)
    head, middle, follower, tail = segments(5, refused, [64, 320, 384])
    await remote.send([head])
    await ClockCycles(tb.dut.clk, 100)
    after_head = await tb.read(REGS.TUN_FREE)
    if after_head != free - 2:
        errors.append(f"TUN_FREE {after_head} after the first segment, expected {free - 2}")
    await remote.send([middle])
    await remote.send([follower])
    await remote.send([tail])
    refused_errors, counters = await refused_packet_errors(tb, remote, rng, 4, 5, refused,
                                                           "no cell")
    errors += refused_errors
    tb.log.info(f"TUN_FREE {free} before the packet, {after_head} after its first segment; "
                + ", ".join(f"{n} {v}" for n, v in counters.items() if n.startswith("RX_")))
    finish(tb, errors)
