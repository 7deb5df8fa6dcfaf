from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiStreamFrame

from common import finish, setup, spill_checks
from sywmodel import REGS, DataRecord, TunnelReceiver, build_frame, parse_frame
from tunnel_common import (
    compare_link,
    idle_free_errors,
    port26_errors,
    rx_counter_errors,
    take_frames,
    tunnel_on,
)

FLUSH = 256
LOW = 0xFFFFFFFF


def register_words(config):
    """The register words of the settings that shape or judge a frame."""
    return {
        REGS.MAC_LOCAL_LO: config.local & LOW,
        REGS.MAC_LOCAL_HI: config.local >> 32,
        REGS.MAC_REMOTE_LO: config.remote & LOW,
        REGS.MAC_REMOTE_HI: config.remote >> 32,
        REGS.VLAN: config.tci & 0xFFFF | config.vlan_en << 16,
        REGS.ETHERTYPE: config.ethertype,
        REGS.MAX_FRAME: config.max_frame,
    }


def with_word(config, address, value):
    """The setting after one register write."""
    if address == REGS.MAC_LOCAL_LO:
        return replace(config, local=config.local & ~LOW | value)
    if address == REGS.MAC_LOCAL_HI:
        return replace(config, local=config.local & LOW | value << 32)
    if address == REGS.MAC_REMOTE_LO:
        return replace(config, remote=config.remote & ~LOW | value)
    if address == REGS.MAC_REMOTE_HI:
        return replace(config, remote=config.remote & LOW | value << 32)
    if address == REGS.VLAN:
        return replace(config, tci=value & 0xFFFF, vlan_en=bool(value >> 16 & 1))
    if address == REGS.ETHERTYPE:
        return replace(config, ethertype=value)
    if address == REGS.MAX_FRAME:
        return replace(config, max_frame=value)
    raise ValueError(f"register {address:#x} does not shape a frame")


async def write_setting(tb, config):
    for address, value in register_words(config).items():
        await tb.write(address, value)


class Writer:
    """Writes registers one at a time, starting each a random number of
    cycles in the range `gaps` after the one before, or as soon as that one
    ends. Every setting it passes through goes to `written` with the cycle
    in which its write started."""

    def __init__(self, tb, rng, config, gaps, written=None):
        self.tb = tb
        self.rng = rng
        self.config = config
        self.gaps = gaps
        self.written = written
        self.settings = [config]
        self.writes = 0
        self.first = None
        self.last = None
        self.running = True

    async def write(self, address, value):
        start = self.tb.cycle
        if self.first is None:
            self.first = start
        self.last = start
        await self.tb.write(address, value)
        self.writes += 1
        self.config = with_word(self.config, address, value)
        self.settings.append(self.config)
        if self.written is not None:
            self.written(self.config, start)
        wait = start + self.rng.randint(*self.gaps) - self.tb.cycle
        if wait > 0:
            await ClockCycles(self.tb.dut.clk, wait)

    async def move_to(self, target):
        """Writes the registers in which `target` differs, in random order."""
        now = register_words(self.config)
        changes = [(a, v) for a, v in register_words(target).items() if now[a] != v]
        self.rng.shuffle(changes)
        for address, value in changes:
            await self.write(address, value)

    async def cycle_through(self, writes):
        index = 0
        while self.running:
            await self.write(*writes[index % len(writes)])
            index += 1

    def mean_gap(self):
        if self.writes < 2:
            return 0.0
        return (self.last - self.first) / (self.writes - 1)


# transmit

def tunnel_traffic(tb, sb, rng, packets_per_link, lengths):
    """Packets to port 26 from every link, back to back."""
    total = 0
    for _ in range(packets_per_link):
        for link in range(1, tb.n + 1):
            sb.send_link(link, tb.tunnel_port, rng.randint(*lengths), rng)
            total += 1
    return total


def links_busy(tb):
    return any(source.packet is not None or source.queue for source in tb.links.sources)


async def transmit_while_written(tb, sb, writer, change, total):
    """Runs `change` while the links still send, then checks every frame
    and packet."""
    errors = []
    while links_busy(tb):
        await change()
    await tb.idle(timeout=200000, quiet=3 * FLUSH)
    frames = take_frames(tb, sb.tunnel_checker)
    summary = sb.check()
    errors += sb.errors
    tb.log.info(
        f"{writer.writes} register writes {writer.mean_gap():.1f} cycles apart on average, "
        f"{len(frames)} frames, {summary['delivered']} of {total} packets decoded"
    )
    if summary["delivered"] != total:
        errors.append(f"{summary['delivered']} packets decoded from the frames, {total} sent")
    counter_errors, counters = await tb.expect_counters({"TX_FRAME": len(frames)},
                                                        names={"TX_FRAME", "TX_SPILL"})
    errors += counter_errors
    errors += await spill_checks(tb, summary)
    errors += await port26_errors(tb, counters)
    return errors, frames


@cocotb.test()
async def test_transmit_vlan_written(dut):
    """VLAN switched between (EN 1, TCI 0x0CA1) and (EN 0, TCI 0x035E) every
    10 to 80 cycles while packets from every link are packed into frames.
    Each frame must be tagged with 0x0CA1 or untagged, and each packet must
    arrive once."""
    tb, sb, rng = await setup(dut, seed=121)
    tagged = replace(tb.tunnel, vlan_en=True, tci=0x0CA1)
    untagged = replace(tb.tunnel, vlan_en=False, tci=0x035E)
    await write_setting(tb, tagged)
    tb.tunnel.vlan_en, tb.tunnel.tci = True, 0x0CA1
    await tb.write(REGS.FLUSH, FLUSH)
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")

    writer = Writer(tb, rng, tagged, (10, 80), sb.tunnel_checker.written)
    total = tunnel_traffic(tb, sb, rng, 40, (8, 100))

    async def change():
        await writer.move_to(untagged if writer.config.vlan_en else tagged)

    found, frames = await transmit_while_written(tb, sb, writer, change, total)
    errors += found

    # tags counted apart from the checker
    tags = {}
    for _, data in frames:
        vlan = parse_frame(data).vlan
        tags[vlan] = tags.get(vlan, 0) + 1
    tb.log.info("frames by tag: " + ", ".join(
        f"{'untagged' if t is None else hex(t)} {n}" for t, n in tags.items()))
    for vlan, count in tags.items():
        if vlan not in (None, 0x0CA1):
            errors.append(f"{count} frames tagged with TCI {vlan:#06x}, written settings give "
                          f"0x0ca1 or no tag")
    if not tags.get(None) or not tags.get(0x0CA1):
        errors.append(f"frames by tag {tags}: both settings must occur")
    finish(tb, errors)


def random_setting(rng, config):
    return replace(
        config,
        local=0x020000000000 | rng.getrandbits(40),
        remote=0x060000000000 | rng.getrandbits(40),
        ethertype=rng.choice([0x88B5, 0x88B7, 0x9000, 0x22F0]),
        vlan_en=rng.random() < 0.5,
        tci=rng.getrandbits(16),
        max_frame=rng.choice([128, 300, 700, 1514]),
    )


@cocotb.test()
async def test_transmit_header_registers_written(dut):
    """MAC_LOCAL, MAC_REMOTE, VLAN, ETHERTYPE and MAX_FRAME written one
    register at a time, 5 to 40 cycles apart, toward a new random setting
    every 20 to 200 cycles while frames are built. Each frame's header and
    size must match one setting in force between the previous frame's
    setting and its own first beat."""
    tb, sb, rng = await setup(dut, seed=122)
    errors = []
    await tb.write(REGS.FLUSH, FLUSH)
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    writer = Writer(tb, rng, tb.tunnel, (5, 40), sb.tunnel_checker.written)
    total = tunnel_traffic(tb, sb, rng, 40, (8, 100))

    async def change():
        await writer.move_to(random_setting(rng, tb.tunnel))
        await ClockCycles(tb.dut.clk, rng.randint(20, 200))

    found, frames = await transmit_while_written(tb, sb, writer, change, total)
    errors += found
    used = sb.tunnel_checker.setting
    tb.log.info(f"{len(writer.settings)} settings, the last frame matched setting {used}")
    finish(tb, errors)


# receive

def verdict_errors(settings, frames, router):
    """Each setting judged alone by the receiver model must ignore every
    frame."""
    errors = []
    for index, setting in enumerate(settings):
        model = TunnelReceiver(setting, router)
        model.set_on(True)
        for number, data in enumerate(frames):
            verdict = model.frame(data)
            if verdict != "ignored":
                errors.append(f"frame {number} is {verdict} under setting {index} {setting}")
    return errors


def receive_frames(tb, rng, count, vlan=None):
    """Frames to MAC_LOCAL numbered from zero, each with one to three whole
    packets for the links, padded to 64 to 300 bytes."""
    config = tb.tunnel
    frames = []
    for sequence in range(count):
        records = []
        for link in rng.sample(range(1, tb.n + 1), rng.randint(1, 3)):
            body = [rng.randrange(256) for _ in range(rng.randint(4, 40))]
            records.append(DataRecord(link, bytes([39 + link] + body)))
        data = build_frame(config, sequence, records, dst=config.local, src=config.remote,
                           vlan=vlan, session=1)
        data += bytes(max(0, rng.randint(64, 300) - len(data)))
        frames.append(data)
    return frames


def slow_beats(rng, longest):
    """A pause generator that lets one beat pass after 0 to `longest` idle
    cycles."""
    while True:
        for _ in range(rng.randint(0, longest)):
            yield True
        yield False


async def receive_while_written(tb, rng, frames, start, writes, longest_pause=None):
    """Sends `frames` back to back while `writes` are made in turn every 5
    to 8 cycles. Every frame must be ignored and counted, and no packet may
    leave. With `longest_pause` each beat comes after 0 to that many idle
    cycles, well below the MAC's rate limit."""
    errors = []
    if not await tunnel_on(tb):
        errors.append("STATUS.TUNNEL_RUNNING not set")
    for link in range(1, tb.n + 1):
        await tb.set_route(39 + link, [link])
    await write_setting(tb, start)
    writer = Writer(tb, rng, start, (5, 8))
    running = cocotb.start_soon(writer.cycle_through(writes))
    await ClockCycles(tb.dut.clk, 20)

    if longest_pause is None:
        for data in frames:
            await tb.mac_rx.send(data)
        await tb.mac_rx.wait()
    else:
        source = tb.mac_rx.source
        source.set_pause_generator(slow_beats(rng, longest_pause))
        for data in frames:
            await source.send(AxiStreamFrame(data, tuser=[0] * len(data)))
        await source.wait()
        source.clear_pause_generator()
        source.pause = False
    # parsing can trail arrival by 64 beats
    await ClockCycles(tb.dut.clk, 200)
    writer.running = False
    await running
    await tb.idle(timeout=40000, quiet=400)

    settings = list({str(s): s for s in writer.settings}.values())
    tb.log.info(f"{len(frames)} frames, {writer.writes} writes {writer.mean_gap():.1f} cycles apart "
                f"on average, {len(settings)} settings held")
    errors += verdict_errors(settings, frames, tb.router)
    found, counters = await rx_counter_errors(tb, {"ignored": len(frames)})
    errors += found
    tb.log.info(", ".join(f"{n} {v}" for n, v in counters.items() if n.startswith("RX_") and v))
    errors += await port26_errors(tb, counters)
    errors += await idle_free_errors(tb)
    for link in range(1, tb.n + 1):
        compare_link(tb, link, [], errors, "ignored frames")
    return errors


@cocotb.test()
async def test_receive_vlan_written(dut):
    """Frames tagged with VID 0x0B2 back to back while VLAN is written
    alternately to (EN 1, TCI 0x0A1) and (EN 0, TCI 0x0B2). Either setting
    rejects every frame."""
    tb, _, rng = await setup(dut, seed=123)
    start = replace(tb.tunnel, vlan_en=True, tci=0x00A1)
    writes = [(REGS.VLAN, 0x000B2), (REGS.VLAN, 1 << 16 | 0x00A1)]
    frames = receive_frames(tb, rng, 96, vlan=0x00B2)
    errors = await receive_while_written(tb, rng, frames, start, writes)
    finish(tb, errors)


@cocotb.test()
async def test_receive_address_ethertype_written(dut):
    """Untagged frames to MAC_LOCAL with the tunnel's EtherType back to back
    while MAC_LOCAL_LO and ETHERTYPE are written in turn. The settings held
    pair the frame's address with another EtherType, or another address with
    either EtherType, so each rejects every frame. The write order never
    passes through the frame's own address and EtherType together.

    Any two settings one write apart differ in one register only, so a
    frame judged partly under each still matches one of them. Only a mix of
    settings two writes apart can pass a frame, so the beats come one every
    1 to 13 cycles to spread the address and EtherType over several writes."""
    tb, _, rng = await setup(dut, seed=124)
    config = tb.tunnel
    other_low = config.local & LOW ^ 0x10
    other_type = 0x88B7
    start = replace(config, ethertype=other_type)
    writes = [
        (REGS.MAC_LOCAL_LO, other_low),
        (REGS.ETHERTYPE, config.ethertype),
        (REGS.ETHERTYPE, other_type),
        (REGS.MAC_LOCAL_LO, config.local & LOW),
    ]
    frames = receive_frames(tb, rng, 96)
    errors = await receive_while_written(tb, rng, frames, start, writes, longest_pause=12)
    finish(tb, errors)
