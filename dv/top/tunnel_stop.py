import cocotb
from cocotb.triggers import RisingEdge

from common import finish, setup
from sywmodel import REGS, parse_frame
from sywmodel.tunnel import turn_off_fates
from sywtb import EOP
from tunnel_common import take_frames, tunnel_on

FLUSH = 2600
DATA = 31
OFFSETS = range(-2, 41)
SOURCE = 1


def full_rate(tb, link):
    source = tb.links.sources[link - 1]
    source.data_cycles = 1.0
    source.end_cycles = 1.0


class Sessions:
    """Frames sorted into the sessions that the test opened, for the frame
    checker. Every turn-on starts a session whose number is one more than the
    last, so a frame with RESTART set must carry the number of the latest
    turn-on before its first beat."""

    def __init__(self, tb, checker):
        self.tb = tb
        self.checker = checker
        self.starts = []
        self.frames = 0

    async def turn_on(self):
        self.starts.append(self.tb.cycle)
        return await tunnel_on(self.tb)

    def take(self):
        frames = []
        for cycle, data in take_frames(self.tb):
            if parse_frame(data).restart:
                session = sum(1 for start in self.starts if start < cycle)
                self.checker.restart()
                self.checker.write_session(session - 1)
            self.checker.frame(data, cycle)
            frames.append((cycle, data))
        self.frames += len(frames)
        return frames


async def tunnel_counters(tb):
    return {
        "TX_FRAME": await tb.global_counter("TX_FRAME"),
        "TX_SPILL": await tb.global_counter("TX_SPILL"),
        "SPILL_TIMEOUT": await tb.global_counter("SPILL_TIMEOUT"),
        "SPILL_26": await tb.read(REGS.PCNT_SPILL(tb.tunnel_port)),
        "SPILL_INPUTS": sum([await tb.read(REGS.PCNT_SPILL(p)) for p in range(1, tb.local_port + 1)]),
    }


def mac_hold(tb, hold=True):
    """Holds the MAC's tready low by taking its byte credit away. tready is
    cleared here as well, because the MAC model sleeps while idle and would
    otherwise take one more beat."""
    mac = tb.mac_tx
    mac.credit = -1e18 if hold else 8.0
    if hold:
        mac.ready = 0
        tb.dut.m_mac_axis_tready.value = 0


class TimedTurnOff:
    """Offers a packet on a link at full rate and completes the APB write that
    clears CTRL.TUNNEL_EN exactly `offset` cycles after the packet's address
    is accepted.

    Both are driven from the codec bank's per-cycle work, so that the
    character and the APB phases line up to the cycle. The address is
    planned for the fourth cycle after arming, and the test checks that it
    was accepted there."""

    def __init__(self, tb, link, chars, offset):
        self.tb = tb
        self.dut = tb.dut
        self.link = link
        self.chars = chars
        self.packet = None
        self.completed = None
        self.phase = None
        self.armed = None
        self.offset = offset
        self.value = tb.ctrl & ~REGS.CTRL_TUNNEL_EN
        bank = tb.links
        self.bank = bank
        self.original = (bank._sample, bank._prepare)

        def sampled(cycle):
            self._sample(cycle)
            self.original[0](cycle)

        def prepared(cycle):
            self._prepare(cycle)
            self.original[1](cycle)

        bank._sample = sampled
        bank._prepare = prepared
        bank.stay_awake()

    @property
    def lead(self):
        return self.armed + 4

    def _sample(self, cycle):
        if self.phase == "access" and int(self.dut.s_apb_pready.value):
            self.completed = cycle
            self.phase = "done"

    def _prepare(self, cycle):
        dut = self.dut
        if self.armed is None:
            self.armed = cycle
        if cycle + 1 == self.lead:
            self.packet = self.tb.links.send(self.link, self.chars)
        if self.phase is None and cycle + 2 == self.lead + self.offset:
            dut.s_apb_psel.value = 1
            dut.s_apb_penable.value = 0
            dut.s_apb_pwrite.value = 1
            dut.s_apb_paddr.value = REGS.CTRL
            dut.s_apb_pwdata.value = self.value
            dut.s_apb_pstrb.value = 0xF
            dut.s_apb_pprot.value = 0
            self.phase = "setup"
        elif self.phase == "setup":
            dut.s_apb_penable.value = 1
            self.phase = "access"
        elif self.phase == "done":
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            self.phase = "idle"

    async def run(self, limit=500):
        tb = self.tb
        async with tb.apb_lock:
            for _ in range(limit):
                await RisingEdge(self.dut.clk)
                if self.phase == "idle" and self.packet is not None and self.packet.lead_cycle is not None:
                    break
            self.bank._sample, self.bank._prepare = self.original
            self.bank.stay_awake(False)
        tb.ctrl = self.value
        tb.tcode.tunnel_on = False
        if self.phase != "idle":
            raise AssertionError(f"APB write of CTRL not completed within {limit} cycles")
        return self.packet.lead_cycle, self.completed


async def flush_session(dut, seed):
    """Bench with link 1 at the full rate, FLUSH set and a session started."""
    tb, sb, rng = await setup(dut, seed=seed)
    errors = []
    full_rate(tb, SOURCE)
    await tb.write(REGS.FLUSH, FLUSH)
    tb.tunnel.flush = FLUSH
    sessions = Sessions(tb, sb.tunnel_checker)
    if not await sessions.turn_on():
        errors.append("STATUS.TUNNEL_RUNNING not set")
    return tb, sb, rng, sessions, errors


async def turn_off_round(tb, sb, rng, sessions, offset):
    """One packet of 31 data characters from link 1 to port 26 with the
    tunnel turned off at `offset`. Returns the fate seen, the model's fates
    and the errors."""
    errors = []
    before = await tunnel_counters(tb)
    seq, chars = sb.payload(SOURCE, tb.tunnel_port, DATA, rng)
    entry = sb.add(SOURCE, seq, chars)
    timed = TimedTurnOff(tb, SOURCE, chars + [EOP], offset)
    lead, off = await timed.run()
    entry.link_packet = timed.packet
    if off - lead != offset:
        errors.append(f"offset {offset}: write completed {off - lead} cycles after the address")

    await tb.clocks(200)
    if not await sessions.turn_on():
        errors.append(f"offset {offset}: STATUS.TUNNEL_RUNNING not set again")
    await tb.clocks(FLUSH + 800)
    await tb.idle(timeout=20000, quiet=400)
    frames = sessions.take()
    sb.collect()
    after = await tunnel_counters(tb)
    delta = {name: after[name] - before[name] for name in after}
    accepted = [cycle for cycle, _ in timed.packet.accepted]

    sent = [port for port in entry.deliveries if port == tb.tunnel_port]
    spilled = delta["TX_SPILL"] == 1 and delta["SPILL_26"] == 1
    fates = turn_off_fates(lead, off, DATA, tb.tunnel)
    fate = "sent" if sent and not delta["TX_SPILL"] else "spilled" if spilled and not sent else None
    tb.log.info(f"offset {offset}: address at {lead}, EOP at {accepted[-1]}, write completed at {off}, "
                f"{len(frames)} frames, TX_SPILL +{delta['TX_SPILL']}, port 26 SPILL +{delta['SPILL_26']}"
                f", fate {fate}, model {sorted(fates)}")
    if fate is None:
        errors.append(
            f"offset {offset}: packet {'sent' if sent else 'not sent'}, TX_SPILL +{delta['TX_SPILL']}, "
            f"port 26 SPILL +{delta['SPILL_26']}, expected it sent whole or counted once in both"
        )
    elif fate not in fates:
        errors.append(f"offset {offset}: packet {fate}, the model allows {sorted(fates)}")
    if delta["TX_SPILL"] != delta["SPILL_26"]:
        errors.append(f"offset {offset}: TX_SPILL +{delta['TX_SPILL']}, port 26 SPILL +{delta['SPILL_26']}")
    if delta["SPILL_TIMEOUT"] or delta["SPILL_INPUTS"]:
        errors.append(f"offset {offset}: input spills +{delta['SPILL_INPUTS']}, "
                      f"timeouts +{delta['SPILL_TIMEOUT']}")
    if delta["TX_FRAME"] != len(frames):
        errors.append(f"offset {offset}: TX_FRAME +{delta['TX_FRAME']}, MAC saw {len(frames)}")
    return fate, errors


@cocotb.test()
async def test_turn_off_offsets(dut):
    """Link 1 sends [26, 31 data characters, EOP] at one character a cycle,
    and the write that clears TUNNEL_EN completes from 2 cycles before to 40
    cycles after the address is accepted. Each time the packet must be sent
    whole after the tunnel is on again, or counted once in TX_SPILL and in
    port 26's SPILL counter, as the model allows for that offset. A later
    write finds the packet no less far along, so the fates must change from
    sent to spilled once."""
    tb, sb, rng, sessions, errors = await flush_session(dut, seed=171)
    fates = {}
    for offset in OFFSETS:
        fates[offset], round_errors = await turn_off_round(tb, sb, rng, sessions, offset)
        errors += round_errors
    sequence = [fates[offset] for offset in OFFSETS]
    tb.log.info("fates by offset: " + " ".join(f"{o}:{f}" for o, f in fates.items()))
    changes = sum(1 for a, b in zip(sequence, sequence[1:]) if a != b)
    if sequence[0] != "sent" or sequence[-1] != "spilled" or changes != 1:
        errors.append("fates by offset do not change once from sent to spilled: "
                      + " ".join(f"{o}:{f}" for o, f in fates.items()))
    summary = sb.check()
    errors += sb.errors
    if summary["delivered"] != sequence.count("sent"):
        errors.append(f"{summary['delivered']} packets through the tunnel, {sequence.count('sent')} "
                      f"rounds sent theirs")
    finish(tb, errors)


HELD_PACKETS = 200
HOLD_LIMIT = 20000
FIRST_LENGTHS = range(3, 35, 4)


async def fill_until_held(tb, sb, rng, entries, still=64):
    """Keeps two packets of 31 data characters queued on link 1 until the
    block has left a character offered untaken for `still` cycles. Returns
    False if that never happens."""
    source = tb.links.sources[SOURCE - 1]
    last = tb.cycle
    taken = 0
    for _ in range(HOLD_LIMIT // 8):
        while len(source.queue) < 2 and len(entries) < HELD_PACKETS:
            entries.append(sb.send_link(SOURCE, tb.tunnel_port, DATA, rng))
        await tb.clocks(8)
        count = sum(len(e.link_packet.accepted) for e in entries)
        if count != taken:
            taken = count
            last = tb.cycle
        elif source.valid and tb.cycle - last >= still:
            return True
        if source.idle():
            return False
    return False


async def held_lane_round(tb, sb, rng, sessions, first):
    """The MAC holds tready low while link 1 sends a packet of `first` data
    characters and then packets of 31 at one character a cycle, until the
    lane holds link 1 back. The tunnel is turned off, the MAC resumes and the
    tunnel is turned on again."""
    errors = []
    before = await tunnel_counters(tb)
    mac_hold(tb)
    entries = [sb.send_link(SOURCE, tb.tunnel_port, first, rng)]
    if not await fill_until_held(tb, sb, rng, entries):
        errors.append(f"first packet of {first}: link 1 was never held back")
    held = sum(len(e.link_packet.accepted) for e in entries)
    if not await tunnel_on(tb, False):
        errors.append(f"first packet of {first}: STATUS.TUNNEL_RUNNING still set")
    await tb.clocks(300)
    mac_hold(tb, False)
    await tb.clocks(3000)
    if not await sessions.turn_on():
        errors.append(f"first packet of {first}: STATUS.TUNNEL_RUNNING not set again")
    await tb.idle(timeout=200000, quiet=FLUSH + 400)
    frames = sessions.take()
    sb.collect()
    after = await tunnel_counters(tb)
    delta = {name: after[name] - before[name] for name in after}

    missing = [e for e in entries if tb.tunnel_port not in e.deliveries]
    tb.log.info(f"first packet of {first}: held after {held} characters, {len(frames)} frames, "
                f"packets {[e.sequence for e in missing]} missing, TX_SPILL +{delta['TX_SPILL']}, "
                f"port 26 SPILL +{delta['SPILL_26']}")
    if not missing:
        errors.append(f"first packet of {first}: no packet lost, so nothing was staged at the turn-off")
    if delta["TX_SPILL"] != len(missing) or delta["SPILL_26"] != len(missing):
        errors.append(
            f"first packet of {first}: {len(missing)} packets never left, TX_SPILL +{delta['TX_SPILL']}"
            f", port 26 SPILL +{delta['SPILL_26']}"
        )
    if delta["SPILL_TIMEOUT"] or delta["SPILL_INPUTS"]:
        errors.append(f"first packet of {first}: input spills +{delta['SPILL_INPUTS']}, "
                      f"timeouts +{delta['SPILL_TIMEOUT']}")
    if delta["TX_FRAME"] != len(frames):
        errors.append(f"first packet of {first}: TX_FRAME +{delta['TX_FRAME']}, MAC saw {len(frames)}")
    return errors


@cocotb.test()
async def test_turn_off_held_lane(dut):
    """The tunnel is turned off while the MAC holds tready low and link 1's
    lane holds its input because its staging space is full. The length of
    the first packet moves the packet boundaries against the staging space,
    so that some rounds find a granted packet with none of its data staged.
    Every packet must leave whole in a frame or be counted once."""
    tb, sb, rng, sessions, errors = await flush_session(dut, seed=172)
    for first in FIRST_LENGTHS:
        errors += await held_lane_round(tb, sb, rng, sessions, first)
    sb.check()
    errors += sb.errors
    finish(tb, errors)


RANDOM_ROUNDS = 30
RANDOM_FLUSH = 256


async def feed(tb, sb, rng, addresses, running):
    """Keeps two packets queued on every link while `running` holds a true
    first element."""
    while running[0]:
        for link in range(1, tb.n + 1):
            source = tb.links.sources[link - 1]
            while len(source.queue) < 2:
                length = rng.choice([3, 4, 8, 16, 31, rng.randint(3, 64), rng.randint(100, 300)])
                sb.send_link(link, rng.choice(addresses[link]), length, rng)
        await tb.clocks(16)


@cocotb.test()
async def test_turn_off_random(dut):
    """Every link sends to the tunnel by path address and by two logical
    addresses, one kept and one deleted, and to the other links, while the
    tunnel is turned off and on again 30 times. Every packet accepted must
    leave each destination exactly once or be counted as spilled."""
    tb, sb, rng = await setup(dut, seed=173)
    errors = []
    tunnel = tb.tunnel_port
    full_rate(tb, 1)
    await tb.write(REGS.FLUSH, RANDOM_FLUSH)
    tb.tunnel.flush = RANDOM_FLUSH
    await tb.set_route(60, [tunnel])
    await tb.set_route(61, [tunnel], delete=True)
    addresses = {}
    for link in range(1, tb.n + 1):
        others = [p for p in range(1, tb.n + 1) if p != link]
        addresses[link] = [tunnel, tunnel, 60, 61] + others
    sessions = Sessions(tb, sb.tunnel_checker)
    if not await sessions.turn_on():
        errors.append("STATUS.TUNNEL_RUNNING not set")

    running = [True]
    feeder = cocotb.start_soon(feed(tb, sb, rng, addresses, running))
    for _ in range(RANDOM_ROUNDS):
        await tb.clocks(rng.randint(200, 2500))
        if not await tunnel_on(tb, False):
            errors.append("STATUS.TUNNEL_RUNNING still set after turning the tunnel off")
        await tb.clocks(rng.randint(600, 1500))
        if not await sessions.turn_on():
            errors.append("STATUS.TUNNEL_RUNNING not set again")
        sessions.take()
    running[0] = False
    await feeder
    await tb.idle(timeout=400000, quiet=RANDOM_FLUSH + 1000)
    sessions.take()

    summary = sb.check()
    errors += sb.errors
    counters = await tunnel_counters(tb)
    lost = [e for e in sb.expected.values() if not e.deliveries]
    to_tunnel = [e for e in lost if tunnel in e.result.ports]
    elsewhere = [e for e in lost if tunnel not in e.result.ports]
    sent = sum(1 for e in sb.expected.values() if tunnel in e.result.ports)
    tb.log.info(f"{len(sb.expected)} packets, {sent} to the tunnel, {len(to_tunnel)} of them never left, "
                f"{sessions.frames} frames, TX_SPILL {counters['TX_SPILL']}")
    if counters["TX_SPILL"] != len(to_tunnel) or counters["SPILL_26"] != len(to_tunnel):
        errors.append(f"{len(to_tunnel)} packets for the tunnel never left, TX_SPILL "
                      f"{counters['TX_SPILL']}, port 26 SPILL {counters['SPILL_26']}")
    if elsewhere:
        errors.append(f"{len(elsewhere)} packets for the links never left, first {elsewhere[0].key}")
    if counters["SPILL_TIMEOUT"] or counters["SPILL_INPUTS"]:
        errors.append(f"input spills {counters['SPILL_INPUTS']}, timeouts {counters['SPILL_TIMEOUT']}")
    if counters["TX_FRAME"] != sessions.frames:
        errors.append(f"TX_FRAME {counters['TX_FRAME']}, MAC saw {sessions.frames}")
    if sum(summary["partial"].values()):
        errors.append(f"partial packets at the outputs: {summary['partial']}")
    finish(tb, errors)
