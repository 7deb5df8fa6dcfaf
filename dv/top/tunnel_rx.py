import cocotb
from cocotb.triggers import ClockCycles

from common import finish, setup, spill_checks
from sywmodel import REGS, TunnelReceiver
from sywtb.mac import CLOCK_HZ, RX_BEAT_CYCLES, RX_BURST
from tunnel_common import (
    DATA_CYCLES,
    END_CYCLES,
    WINDOW,
    busy_fraction,
    idle_free_errors,
    pack_records,
    port26_errors,
    remote_frames,
    rx_counter_errors,
    tunnel_on,
    watch_outputs,
    wire_bytes,
)

LINK_CAPACITY = 400e6
LOAD = 0.95
SETTLE = 4250
BUSY_LIMIT = 0.98
FRAME_BYTES = 1514


def address_of(link):
    return 31 + link


async def route_links(tb, delete=False):
    for link in range(1, tb.n + 1):
        await tb.set_route(address_of(link), [link], delete=delete)


def receive_packets(tb, sb, rng, count, length, outputs=None, sources=None):
    """`count` packets of `length` data characters from the tunnel, spread
    evenly over the links, each known to the scoreboard. Returns (remote
    source port, data, eep) triples for the frame packer."""
    packets = []
    for index in range(count):
        output = outputs[index] if outputs else index % tb.n + 1
        source = sources[index] if sources else output
        seq, chars = sb.payload(tb.tunnel_port, address_of(output), length - 1, rng)
        sb.add(tb.tunnel_port, seq, chars)
        packets.append((source, bytes(chars), False))
    return packets


def target_frames(tb, sb, rng):
    """Frames of the receive target for the window and a little beyond, with
    the receiver model fed with them. Returns the spacing in cycles, the
    frames, the model and the number of packets expected."""
    frame_bits = (FRAME_BYTES + 4) * 8
    spacing = frame_bits / (LOAD * tb.n * LINK_CAPACITY) * CLOCK_HZ
    frame_count = int(WINDOW / spacing) + 2
    per_frame = (FRAME_BYTES - 22) / 68
    packets = receive_packets(tb, sb, rng, int(frame_count * per_frame) + 1, 64)
    records = pack_records(packets, FRAME_BYTES)[:frame_count]
    if not records[-1][-1].last:
        records[-1].pop()
    frames = remote_frames(tb, records)
    model = TunnelReceiver(tb.tunnel, tb.router)
    model.set_on(True)
    for frame in frames:
        model.frame(frame)

    # packets cut off by the last frame are not expected
    complete = set()
    for queue in model.queues.values():
        for chars, _, _ in queue:
            complete.add((chars[1], chars[2] << 8 | chars[3]))
    for key in list(sb.expected):
        if key not in complete:
            del sb.expected[key]
    return spacing, frames, model, len(sb.expected)


async def deliver(tb, frames, spacing=None):
    """Hands frames to the MAC model, one every `spacing` cycles from now, or
    back to back at the contract's rate without it."""
    start = tb.cycle
    for index, frame in enumerate(frames):
        if spacing is not None:
            due = start + int(index * spacing)
            if due > tb.cycle:
                await ClockCycles(tb.dut.clk, due - tb.cycle)
        await tb.mac_rx.send(frame)
    await tb.mac_rx.wait()
    return start


async def check_all(tb, sb, model, errors, total):
    summary = sb.check()
    errors += sb.errors
    tb.log.info(f"{summary['delivered']} of {total} packets delivered from the tunnel")
    if summary["delivered"] != total:
        errors.append(f"{summary['delivered']} packets delivered from the tunnel, {total} sent")
    counter_errors, counters = await rx_counter_errors(tb, model.counts)
    errors += counter_errors
    tb.log.info(
        "receive counters: "
        + ", ".join(f"{n} {v}" for n, v in counters.items() if n.startswith("RX_"))
    )
    errors += await port26_errors(tb, counters)
    errors += await idle_free_errors(tb)
    return summary, counters


@cocotb.test()
async def test_receive_target(dut):
    """Frames of 1,514 bytes (1,518 on the wire with the FCS) at 95% of the
    links' capacity counted in frame bits. Preamble and gap are not counted."""
    tb, sb, rng = await setup(dut, seed=81)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    await route_links(tb)
    outputs = watch_outputs(tb)

    spacing, frames, model, total = target_frames(tb, sb, rng)
    offered = sum(wire_bytes(f) for f in frames) * 8 / (len(frames) * spacing / CLOCK_HZ)
    tb.log.info(
        f"{len(frames)} frames of {FRAME_BYTES} bytes every {spacing:.1f} cycles, "
        f"{offered / 1e9:.3f} Gbit/s in frame bits, {total} packets of 64 characters"
    )

    # window 10 to 100 us
    start = tb.cycle
    sender = cocotb.start_soon(deliver(tb, frames, spacing))
    await ClockCycles(tb.dut.clk, WINDOW)
    free_end = await tb.read(REGS.TUN_FREE)
    stop = start + WINDOW
    busy = {
        link: busy_fraction(outputs[link], start + SETTLE, stop) for link in range(1, tb.n + 1)
    }
    low = min(busy, key=busy.get)
    tb.log.info(
        f"transmitters busy from 10 to 100 us: min {busy[low]:.4f} (link {low}), "
        f"mean {sum(busy.values()) / tb.n:.4f}, max {max(busy.values()):.4f}"
    )
    tb.log.info(f"TUN_FREE at 100 us: {free_end} of 1024 cells free")
    for link, value in busy.items():
        if value < BUSY_LIMIT:
            errors.append(f"link {link}: transmitter busy {value:.4f} from 10 to 100 us")

    await sender
    await tb.idle(timeout=4 * WINDOW, quiet=400)
    summary, counters = await check_all(tb, sb, model, errors, total)
    errors += await spill_checks(tb, summary)
    finish(tb, errors)


@cocotb.test()
async def test_minimum_records(dut):
    """Frames of 8-byte records back to back at the MAC's worst contracted
    burst pattern, while every link and local stream 0 send one-character
    packets to an unmapped address, so each of them costs a route lookup."""
    tb, sb, rng = await setup(dut, seed=82)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    await route_links(tb)
    unmapped = 250
    frame_count = 10

    per_frame = (FRAME_BYTES - 22) // 8
    packets = receive_packets(tb, sb, rng, frame_count * per_frame, 4)
    records = pack_records(packets, FRAME_BYTES)
    frames = remote_frames(tb, records)
    model = TunnelReceiver(tb.tunnel, tb.router)
    model.set_on(True)
    for frame in frames:
        model.frame(frame)
    tb.log.info(
        f"{len(frames)} frames of {[len(r) for r in records]} records, "
        f"MAC contract {RX_BURST} beats then one every {RX_BEAT_CYCLES} cycles"
    )

    # background load on every input
    link_packets = 420
    for link in range(1, tb.n + 1):
        for _ in range(link_packets):
            tb.links.send(link, [unmapped, 0x100])
    local_packets = 300
    local = cocotb.start_soon(send_local(tb, unmapped, local_packets))

    start = tb.cycle
    await deliver(tb, frames)
    arrived = tb.cycle - start
    tb.log.info(f"frames delivered in {arrived} cycles, {len(packets) / arrived:.3f} records a cycle")
    await local
    await tb.idle(timeout=8 * WINDOW, quiet=400)

    # input rate while the frames arrived
    rates = []
    for source in tb.links.sources:
        taken = [p for p in source.sent if p.lead_cycle is not None and start <= p.lead_cycle < start + arrived]
        rates.append(len(taken) * (DATA_CYCLES + END_CYCLES) / arrived)
    tb.log.info(
        f"link inputs took one-character packets at {min(rates):.4f} to {max(rates):.4f} "
        f"of line rate while the frames arrived"
    )
    summary, counters = await check_all(tb, sb, model, errors, len(packets))
    for port in range(1, tb.local_port + 1):
        want = local_packets if port == tb.local_port else link_packets
        spill = await tb.read(REGS.PCNT_SPILL(port))
        if spill != want:
            errors.append(f"port {port}: SPILL {spill}, expected {want} unmapped packets")
    want = tb.n * link_packets + local_packets
    if counters["SPILL_UNMAPPED"] != want:
        errors.append(f"SPILL_UNMAPPED {counters['SPILL_UNMAPPED']}, expected {want}")
    finish(tb, errors)


async def send_local(tb, address, count):
    for _ in range(count):
        await tb.ln_send(0, [address])
    await tb.ln_tx[0].wait()


@cocotb.test()
async def test_interleaved_long_packets(dut):
    """24 remote sources each start a 4,096-character packet at once, each
    for its own idle output, with their 256-byte segments interleaved. The
    packets together need 1,536 cells, more than the buffer holds, so they
    pass only if every queue starts its packet on its first committed
    segment."""
    tb, sb, rng = await setup(dut, seed=83)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    await route_links(tb)
    outputs = [(link + 4) % tb.n + 1 for link in range(1, tb.n + 1)]
    sources = list(range(1, tb.n + 1))
    packets = receive_packets(tb, sb, rng, tb.n, 4096, outputs, sources)
    records = pack_records(packets, FRAME_BYTES, interleave=True)
    frames = remote_frames(tb, records)
    model = TunnelReceiver(tb.tunnel, tb.router)
    model.set_on(True)
    for frame in frames:
        model.frame(frame)
    tb.log.info(f"{len(frames)} frames, first frame sources {[r.source for r in records[0]]}")

    start = tb.cycle
    sender = cocotb.start_soon(deliver(tb, frames))
    lowest = 1024
    while not sender.done():
        lowest = min(lowest, await tb.read(REGS.TUN_FREE))
        await ClockCycles(tb.dut.clk, 200)
    tb.log.info(f"frames delivered in {tb.cycle - start} cycles, TUN_FREE low point {lowest}")
    await tb.idle(timeout=4 * WINDOW, quiet=400)
    tb.log.info(f"all packets out after {tb.cycle - start} cycles")
    summary, counters = await check_all(tb, sb, model, errors, tb.n)
    errors += await spill_checks(tb, summary)
    finish(tb, errors)
