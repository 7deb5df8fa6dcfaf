import cocotb
from cocotb.triggers import ClockCycles

from common import finish, setup
from sywmodel import REGS, DataRecord, TimeCodeRecord, TunnelTxChecker, build_frame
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
from tunnel_corner import FLUSH, Remote, packet, segments, tunnel_and_routes, whole


def splice_errors(tb, link, heads, name):
    """A packet that leaves `link` longer than the head it was opened with
    carries data of a later session."""
    errors = []
    for chars, end, _ in link_packets(tb, link):
        for head in heads:
            if chars[: len(head)] == list(head) and len(chars) > len(head):
                errors.append(f"{name}: link {link} packet of {len(chars)} characters joins "
                              f"data after its {len(head)}-character head")
    return errors


@cocotb.test()
async def test_restart_first_frame_lost(dut):
    """The far end restarts after a first segment, and the first frame of its
    new session is lost. In the second round the old session sent three
    frames, so that the lost frames of the new session end exactly at the
    number the receiver expects. The session number must end the open packet
    with EEP both times, and the continuation must not join it."""
    tb, sb, rng = await setup(dut, seed=131)
    errors = await tunnel_and_routes(tb)
    remote = Remote(tb, session=7)

    # session 7 frame 0 opens a packet of source 3, session 8 frame 0 is lost
    opened = packet(rng, 41, 300)
    head, tail = segments(3, opened, [200])
    single = packet(rng, 42, 40)
    await remote.send([head])
    await ClockCycles(tb.dut.clk, 300)
    await remote.send([], restart=True, lost=True)
    await remote.send([tail, whole(4, single)])
    await tb.idle(timeout=40000, quiet=400)
    counters = await tb.global_counters()
    want = {"RX_EEP_END": 1, "RX_GAP": 1, "RX_ORPHAN": 1, "RX_FRAME": 2}
    for name, value in want.items():
        if counters[name] != value:
            errors.append(f"first round: {name} {counters[name]}, expected {value}")
    compare_link(tb, 2, [(list(head.data), EEP)], errors, "first round")
    compare_link(tb, 3, [(list(single), EOP)], errors, "first round")

    # session 8 sends frames 2 to 4 and leaves a packet open, session 9 loses
    # frames 0 to 4 and its frame 5 continues source 3
    second = packet(rng, 41, 300)
    head2, tail2 = segments(3, second, [100])
    filler = [packet(rng, 43, 20) for _ in range(2)]
    await remote.send([whole(5, filler[0])])
    await remote.send([whole(5, filler[1])])
    await remote.send([head2])
    await ClockCycles(tb.dut.clk, 300)
    expected = remote.model.expected
    await remote.send([], restart=True, lost=True)
    while remote.sequence < expected:
        await remote.send([], lost=True)
    if expected != 5 or remote.sequence != expected:
        errors.append(f"testbench: new session at {remote.sequence}, model expects {expected}")
    register = await tb.read(REGS.TUN_SEQ) >> 16
    if register != expected:
        errors.append(f"TUN_SEQ expected receive number {register} before the restart, model {expected}")
    late = packet(rng, 42, 30)
    await remote.send([tail2, whole(4, late)])
    await tb.idle(timeout=40000, quiet=400)

    compare_link(tb, 2, [(list(head.data), EEP), (list(head2.data), EEP)], errors, "session")
    compare_link(tb, 3, [(list(single), EOP), (list(late), EOP)], errors, "session")
    compare_link(tb, 4, [(list(f), EOP) for f in filler], errors, "session")
    for link in (2, 3, 4):
        model_packets = remote.expected(link)
        seen = [(c, e) for c, e, _ in link_packets(tb, link)]
        if seen != model_packets:
            errors.append(f"link {link}: {len(seen)} packets differ from the receiver model's "
                          f"{len(model_packets)}")
    errors += splice_errors(tb, 2, [head.data, head2.data], "session")
    tb.log.info(f"model counts {remote.model.counts}")
    counter_errors, counters = await rx_counter_errors(tb, remote.model.counts)
    errors += counter_errors
    want = {"RX_EEP_END": 2, "RX_GAP": 2, "RX_ORPHAN": 2, "RX_FRAME": 6}
    for name, value in want.items():
        if counters[name] != value:
            errors.append(f"{name} {counters[name]}, expected {value}")
    errors += await port26_errors(tb, counters)
    errors += await idle_free_errors(tb)
    sequence = await tb.read(REGS.TUN_SEQ) >> 16
    if sequence != remote.sequence:
        errors.append(f"TUN_SEQ expected receive number {sequence}, expected {remote.sequence}")
    finish(tb, errors)


async def one_frame(tb, checker, link, rng, name, errors):
    """One packet from `link` into the tunnel, taken as one frame by the
    checker. Returns the frame."""
    data = [rng.randrange(256) for _ in range(12)]
    tb.links.send(link, [tb.tunnel_port] + data + [EOP])
    if not await wait_frames(tb, 1, 4 * FLUSH + 2000):
        errors.append(f"{name}: no frame")
        return None
    await ClockCycles(tb.dut.clk, 100)
    frames = take_frames(tb, checker)
    if len(frames) != 1:
        errors.append(f"{name}: {len(frames)} frames")
    return frames[-1] if frames else None


@cocotb.test()
async def test_session_register(dut):
    """TUN_SESSION from reset through turning the tunnel on and off and
    writes, against the frames that leave and the frames that arrive."""
    tb, sb, rng = await setup(dut, seed=132)
    errors = []
    await tb.write(REGS.FLUSH, FLUSH)
    checker = TunnelTxChecker(tb.tunnel, tb.n)
    take_frames(tb, checker)

    async def expect_register(value, name):
        seen = await tb.read(REGS.TUN_SESSION)
        if seen != value:
            errors.append(f"{name}: TUN_SESSION {seen:#010x}, expected {value:#010x}")

    await expect_register(0, "after reset")
    for turn, write in enumerate([None, None, 0x1234, 0xFFFF]):
        if write is not None:
            await tb.write(REGS.TUN_SESSION, write)
            checker.write_session(write)
        if not await tunnel_on(tb):
            errors.append("STATUS.TUNNEL_RUNNING not set")
        checker.restart()
        number = (checker.session_base + 1) & 0xFFFF
        await one_frame(tb, checker, 1, rng, f"session {number:#x}", errors)
        await one_frame(tb, checker, 2, rng, f"session {number:#x}", errors)
        await expect_register(number, f"turn {turn}, running")

        # a write while on changes the readback and the next session only
        if turn == 1:
            await tb.write(REGS.TUN_SESSION, 0x0100)
            checker.write_session(0x0100)
            await one_frame(tb, checker, 3, rng, "after a write while on", errors)
            await expect_register(0x0100, "written while on")
        if not await tunnel_on(tb, False):
            errors.append("STATUS.TUNNEL_RUNNING still set")
    errors += checker.errors

    # the receive half follows the session of the last committed frame
    errors += await tunnel_and_routes(tb)
    remote = Remote(tb, session=0x4321)
    await remote.send([whole(1, packet(rng, 41, 10))])
    await tb.idle(timeout=20000, quiet=400)
    transmit = (checker.session_base + 1) & 0xFFFF
    await expect_register(0x4321 << 16 | transmit, "after a received frame")
    await remote.send([whole(1, packet(rng, 41, 10))], restart=True)
    await remote.send([whole(1, packet(rng, 41, 10))], bad=True, restart=True)
    await tb.idle(timeout=20000, quiet=400)
    await expect_register(0x4322 << 16 | transmit, "after a bad frame of a new session")
    await tunnel_on(tb, False)
    await expect_register(0x4322 << 16 | transmit, "tunnel off")
    finish(tb, errors)


@cocotb.test()
async def test_time_code_records(dut):
    """A frame with two time-code records is malformed: it is rolled back,
    its data records have no effect and no code is forwarded. A frame with
    one delivers it at its commit."""
    tb, sb, rng = await setup(dut, seed=133)
    errors = await tunnel_and_routes(tb)
    config = tb.tunnel
    start = len(tb.links.tc_received)
    dropped = packet(rng, 41, 20)
    kept = packet(rng, 41, 20)
    two = build_frame(config, 0, [TimeCodeRecord(1), DataRecord(3, dropped), TimeCodeRecord(2)],
                      dst=config.local, src=config.remote)
    one = build_frame(config, 0, [DataRecord(3, kept), TimeCodeRecord(1, 2)],
                      dst=config.local, src=config.remote)
    await tb.mac_rx.send(two)
    await tb.mac_rx.wait()
    await tb.idle(timeout=20000, quiet=400)
    codes = tb.links.tc_received[start:]
    if codes:
        errors.append(f"time-codes forwarded from the malformed frame: {codes}")
    bad = await tb.global_counter("RX_BAD")
    if bad != 1:
        errors.append(f"RX_BAD {bad} after the frame with two time-code records, expected 1")
    await tb.mac_rx.send(one)
    await tb.mac_rx.wait()
    await tb.idle(timeout=20000, quiet=400)
    codes = sorted((link, value, flags) for _, link, value, flags in tb.links.tc_received[start:])
    want = [(link, 1, 2) for link in range(1, tb.n + 1)]
    if codes != want:
        errors.append(f"time-code of the good frame forwarded as {codes}, expected {want}")
    compare_link(tb, 2, [(list(kept), EOP)], errors, "time-code records")
    counter_errors, counters = await tb.expect_counters(
        {"RX_BAD": 1, "RX_FRAME": 1}, names=[n for n in RX_NAMES])
    errors += counter_errors
    time = (await tb.read(REGS.STATUS)) >> REGS.STATUS_TIME_SHIFT & 0xFF
    if time != (2 << 6 | 1):
        errors.append(f"STATUS time {time:#x}, expected value 1 and flags 2")
    finish(tb, errors)


RX_NAMES = ["RX_FRAME", "RX_BAD", "RX_IGNORED", "RX_GAP", "RX_ORPHAN", "RX_QUEUE_DROP",
            "RX_NO_CELL", "RX_EEP_END", "RX_SPILL", "RX_TIMEOUT"]
