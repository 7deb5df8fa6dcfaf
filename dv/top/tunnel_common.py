from collections import deque

from cocotb.triggers import ClockCycles
from cocotb.utils import get_time_from_sim_steps

from sywmodel import REGS, DataRecord, build_frame
from sywmodel.tunnel import CELLS, SEGMENT_MAX
from sywtb.links import CLOCK_MHZ, CLOCK_PS, EEP

LINK_RATE = 400.0
DATA_CYCLES = CLOCK_MHZ * 10 / LINK_RATE
END_CYCLES = CLOCK_MHZ * 4 / LINK_RATE
WINDOW = 42500
HEADER_BYTES = 14 + 8
FCS_BYTES = 4

RX_COUNTERS = {
    "RX_FRAME": "good",
    "RX_BAD": "bad",
    "RX_IGNORED": "ignored",
    "RX_GAP": "gap",
    "RX_ORPHAN": "orphan",
    "RX_EEP_END": "eep_end",
    "RX_SPILL": "spill",
    "RX_SPILL_TABLE": "spill_table",
}


def char_cost(char):
    return DATA_CYCLES if char < 0x100 else END_CYCLES


async def tunnel_on(tb, on=True):
    await tb.set_ctrl(tunnel=on)
    for _ in range(50):
        running = bool(await tb.read(REGS.STATUS) & REGS.STATUS_TUNNEL_RUNNING)
        if running == on:
            return True
    return False


def frame_cycle(frame):
    return int(get_time_from_sim_steps(frame.sim_time_start, "ps")) // CLOCK_PS


def watch_outputs(tb):
    """Per-link (cycle, character) of every character the codec models take.

    The codec bank keeps only whole packets, so its take method is wrapped
    here to keep the cycle of each character as well."""
    log = {link: [] for link in range(1, tb.n + 1)}
    take = tb.links._take

    def logged(sink, char, cycle):
        log[sink.link].append((cycle, char))
        take(sink, char, cycle)

    tb.links._take = logged
    return log


def busy_fraction(events, start, stop):
    """Share of [start, stop) in which a codec was sending. A character taken
    in cycle c keeps the transmitter busy for its character time from c."""
    busy = 0.0
    for cycle, char in events:
        end = cycle + char_cost(char)
        if end <= start or cycle >= stop:
            continue
        busy += min(end, stop) - max(cycle, start)
    return busy / (stop - start)


def segment_order(packets, interleave):
    """Packets as cursors, in the order their segments are taken."""
    cursors = [[source, bytes(data), 0, eep] for source, data, eep in packets]
    if not interleave:
        for cursor in cursors:
            while True:
                yield cursor
                if cursor[2] >= len(cursor[1]):
                    break
        return
    waiting = {}
    order = []
    for cursor in cursors:
        if cursor[0] not in waiting:
            waiting[cursor[0]] = deque()
            order.append(cursor[0])
        waiting[cursor[0]].append(cursor)
    while order:
        for source in list(order):
            cursor = waiting[source][0]
            yield cursor
            if cursor[2] >= len(cursor[1]):
                waiting[source].popleft()
                if not waiting[source]:
                    order.remove(source)


def pack_records(packets, max_frame=1514, interleave=False):
    """Data records of (source, data, eep) packets in frames of at most
    `max_frame` bytes. A packet is cut into segments of at most 256 bytes and
    at the end of a frame, as a transmitter does. With `interleave`, sources
    take one segment each in turn."""
    room_total = max_frame - HEADER_BYTES
    frames = []
    records = []
    room = room_total
    for cursor in segment_order(packets, interleave):
        source, data, offset, eep = cursor
        if room < 8:
            frames.append(records)
            records = []
            room = room_total
        length = min(len(data) - offset, SEGMENT_MAX, room - 4)
        last = offset + length == len(data)
        records.append(
            DataRecord(source, data[offset : offset + length], first=offset == 0, last=last,
                       eep=eep and last)
        )
        room -= 4 + length + (-length % 4)
        cursor[2] = offset + length
        if last:
            cursor[2] = len(data) + 1
    if records:
        frames.append(records)
    return frames


def remote_frames(tb, record_lists, first_sequence=0):
    config = tb.tunnel
    return [
        build_frame(config, first_sequence + index, records, dst=config.local, src=config.remote)
        for index, records in enumerate(record_lists)
    ]


def wire_bytes(frame):
    """Bytes a received frame counts for on the wire: the frame, FCS included,
    without preamble and gap."""
    return len(frame) + FCS_BYTES


async def rx_counter_errors(tb, model_counts):
    """RX_* global counters against the receiver model's counts. The drop and
    timeout counters, which the model does not keep, must read zero."""
    counters = await tb.global_counters()
    errors = []
    for name, value in counters.items():
        if not name.startswith("RX_"):
            continue
        want = model_counts.get(RX_COUNTERS[name], 0) if name in RX_COUNTERS else 0
        if value != want:
            errors.append(f"counter {name}: {value}, expected {want}")
    return errors, counters


async def port26_errors(tb, counters):
    """SPILL of port 26 counts the receive spills (table errors included) and
    timeouts and the transmit spills, and its EEP counter the packets ended with EEP."""
    errors = []
    port = tb.tunnel_port
    spill = await tb.read(REGS.PCNT_SPILL(port))
    eep = await tb.read(REGS.PCNT_EEP(port))
    want_spill = (counters["RX_SPILL"] + counters["RX_SPILL_TABLE"] + counters["RX_TIMEOUT"]
                  + counters["TX_SPILL"])
    if spill != want_spill:
        errors.append(
            f"port {port} SPILL {spill}, expected RX_SPILL + RX_SPILL_TABLE + RX_TIMEOUT + TX_SPILL"
            f" = {want_spill}"
        )
    if eep != counters["RX_EEP_END"]:
        errors.append(f"port {port} EEP {eep}, expected RX_EEP_END {counters['RX_EEP_END']}")
    return errors


async def idle_free_errors(tb):
    """An idle receiver keeps one reserve cell for each of its N_LINKS + 2
    queues."""
    free = await tb.read(REGS.TUN_FREE)
    want = CELLS - (tb.n + 2)
    tb.log.info(f"TUN_FREE {free} when idle, expected {want}")
    if free != want:
        return [f"TUN_FREE {free} on an idle receiver, expected {want}"]
    return []


def link_packets(tb, link):
    """Packets taken by a codec model as (characters, end marker), with the
    lone EEP owed after reset left out."""
    sink = tb.links.sinks[link - 1]
    packets = []
    for packet in sink.packets:
        if not packet.chars and packet.end == EEP and not packets:
            continue
        packets.append((list(packet.chars), packet.end, packet.stopped))
    return packets


def compare_link(tb, link, expected, errors, name=""):
    seen = link_packets(tb, link)
    label = f"{name}: " if name else ""
    for index in range(max(len(seen), len(expected))):
        if index >= len(seen):
            chars, end = expected[index]
            errors.append(f"{label}link {link}: packet {index} of {len(chars)} chars missing")
            continue
        if index >= len(expected):
            chars, end, _ = seen[index]
            errors.append(
                f"{label}link {link}: extra packet {index} of {len(chars)} chars {chars[:6]} end {end:#x}"
            )
            continue
        chars, end, stopped = seen[index]
        want, want_end = expected[index]
        if stopped or chars != list(want) or end != want_end:
            errors.append(
                f"{label}link {link}: packet {index} has {len(chars)} chars end {end:#x}"
                f"{' (link stopped)' if stopped else ''}, expected {len(want)} chars end {want_end:#x}"
                f"{'' if chars[:len(want)] == list(want)[:len(chars)] else ', data differs'}"
            )
    return seen


async def wait_frames(tb, count, timeout):
    for _ in range(timeout // 8):
        if tb.mac_tx.monitor.count() >= count:
            return True
        await ClockCycles(tb.dut.clk, 8)
    return False


def take_frames(tb, checker=None):
    """Frames the MAC model took since the last call, as (first beat cycle,
    bytes). The aborted one-beat frame owed after reset resets `checker`,
    and every other frame is handed to it."""
    frames = []
    for data, user, frame in tb.mac_tx.frames():
        if user and len(data) == 1 and data[0] == 0:
            if checker is not None:
                checker.reset()
            continue
        if user and checker is not None:
            checker.errors.append(f"frame of {len(data)} bytes with tuser set")
        frames.append((frame_cycle(frame), data))
        if checker is not None:
            checker.frame(data, frame_cycle(frame))
    return frames
