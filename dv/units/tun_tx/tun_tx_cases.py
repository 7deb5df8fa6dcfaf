import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge

from tunnel_frames import EEP, EOP, REC_DATA, REC_TCODE, FrameError, Reassembly, decode, mac_text

CW = 9
CLOCK_HZ = 425e6
DATA_CYCLES = 10.625
END_CYCLES = 4.25
CODEC_FIFO = 8
MAC_BYTES_PER_CYCLE = 10e9 / 8 / CLOCK_HZ
MAC_FRAME_OVERHEAD = 4 + 20
EV_FRAME = 1
EV_SPILL = 2

# four times the longest case, so a hang fails in about a minute
WATCHDOG_US = 400

MAC_LOCAL = 0x020000000001
MAC_REMOTE = 0x020000000002
ETHERTYPE = 0x88B5


class Lane:
    """Characters offered to one lane, either back to back with optional gaps
    or paced at the link rate through a codec FIFO."""

    def __init__(self, index):
        self.index = index
        self.queue = deque()
        self.paced = False
        self.gap = 0.0
        self.fifo = deque()
        self.next_arrival = 0.0
        self.offer = None
        self.accepted = []
        self.arrived = 0
        self.held = 0.0
        self.sent_packets = []
        self.current = bytearray()

    def send(self, data, end=EOP):
        for byte in data:
            self.queue.append(byte)
        self.queue.append(end)

    def send_chars(self, chars):
        self.queue.extend(chars)

    def idle(self):
        return not self.queue and not self.fifo and self.offer is None


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.n_links = int(dut.N_LINKS.value)
        self.sources = self.n_links + 1
        self.lanes = [Lane(i) for i in range(self.sources)]
        self.cycle = 0
        self.mac_mode = "always"
        self.mac_probability = 1.0
        self.mac_budget = 0.0
        self.mac_ready = 0
        self.beats = []
        self.frames = []
        self.frame_errors = []
        self.abort_seen = False
        self.first_beat_checked = False
        self.events = {EV_FRAME: 0, EV_SPILL: 0}
        self.frame_events = []
        self.spill_events = []
        self.running_trace = []
        self.tc_pulse = None
        self.config = {}
        # session number model: the base of the next session and the current one
        self.session_base = 0
        self.session = 0

    async def start(self, **config):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        dut.rst_n.value = 0
        dut.s_lane_valid.value = 0
        dut.s_lane_data.value = 0
        dut.tc_valid.value = 0
        dut.tc_value.value = 0
        dut.tc_flags.value = 0
        dut.m_mac_tready.value = 0
        dut.session_write.value = 0
        dut.session_value.value = 0
        self.configure(
            tunnel_en=0,
            mac_local=MAC_LOCAL,
            mac_remote=MAC_REMOTE,
            vlan_en=0,
            vlan_tci=0,
            ethertype=ETHERTYPE,
            max_frame=1514,
            flush=1024,
        )
        self.configure(**config)
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())

    def configure(self, **config):
        dut = self.dut
        names = {
            "tunnel_en": dut.cfg_tunnel_en,
            "mac_local": dut.cfg_mac_local,
            "mac_remote": dut.cfg_mac_remote,
            "vlan_en": dut.cfg_vlan_en,
            "vlan_tci": dut.cfg_vlan_tci,
            "ethertype": dut.cfg_ethertype,
            "max_frame": dut.cfg_max_frame,
            "flush": dut.cfg_flush_timeout,
        }
        for key, value in config.items():
            if key == "tunnel_en" and value and not self.config.get("tunnel_en"):
                self.session = (self.session_base + 1) & 0xFFFF
                self.session_base = self.session
            names[key].value = value
            self.config[key] = value

    async def write_session(self, value):
        """One-cycle register write, taken at the next clock edge."""
        self.dut.session_write.value = 1
        self.dut.session_value.value = value
        await RisingEdge(self.dut.clk)
        self.dut.session_write.value = 0
        self.session_base = value

    async def reset(self, cycles=3):
        """Block reset with the configuration and the MAC left as they are."""
        self.dut.rst_n.value = 0
        for lane in self.lanes:
            lane.queue.clear()
            lane.fifo.clear()
            lane.offer = None
            lane.current = bytearray()
            lane.sent_packets = []
        await self.cycles(cycles)
        self.session_base = 0
        self.session = 1 if self.config.get("tunnel_en") else 0
        self.session_base = self.session
        self.beats = []
        self.first_beat_checked = False
        self.abort_seen = False
        self.frames = []
        self.dut.rst_n.value = 1

    def timecode(self, value, flags):
        self.tc_pulse = (value, flags)

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_idle(self, limit, settle=0):
        """Wait until every lane has delivered its characters, then `settle`
        cycles more."""
        start = self.cycle
        while any(not lane.idle() for lane in self.lanes):
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, "lanes still busy"
        await self.cycles(settle)

    async def wait_frames(self, count, limit):
        start = self.cycle
        while len(self.frames) < count:
            await RisingEdge(self.dut.clk)
            assert self.cycle - start < limit, f"{len(self.frames)} of {count} frames after {limit} cycles"

    def _mac_ready_next(self):
        if self.mac_mode == "always":
            return 1
        if self.mac_mode == "random":
            return int(random.random() < self.mac_probability)
        if self.mac_mode == "10g":
            self.mac_budget = min(self.mac_budget + MAC_BYTES_PER_CYCLE, 8.0)
            return int(self.mac_budget >= 0)
        return 0

    def _lane_offer(self, lane):
        if lane.offer is not None:
            return lane.offer
        if lane.paced:
            if lane.fifo:
                lane.offer = lane.fifo.popleft()
        elif lane.queue:
            if lane.gap and random.random() < lane.gap:
                return None
            lane.offer = lane.queue.popleft()
        return lane.offer

    def _pace(self, lane):
        # link characters enter the codec fifo at the link rate, held back when it is full
        if not lane.paced or not lane.queue:
            return
        if self.cycle >= lane.next_arrival and len(lane.fifo) < CODEC_FIFO:
            char = lane.queue.popleft()
            lane.fifo.append(char)
            lane.arrived += 1
            cost = END_CYCLES if char >= 0x100 else DATA_CYCLES
            if self.cycle - lane.next_arrival < 1:
                lane.next_arrival += cost
            else:
                lane.held += self.cycle - lane.next_arrival
                lane.next_arrival = self.cycle + cost

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # transfers in the cycle that just ended
            ready = int(dut.s_lane_ready.value)
            for lane in self.lanes:
                if lane.offer is not None and (ready >> lane.index) & 1:
                    lane.accepted.append((self.cycle, lane.offer))
                    if lane.offer >= 0x100:
                        lane.sent_packets.append((bytes(lane.current), lane.offer))
                        lane.current = bytearray()
                    else:
                        lane.current.append(lane.offer)
                    lane.offer = None
            if int(dut.m_mac_tvalid.value) and self.mac_ready:
                self._beat()
            evt = int(dut.evt.value)
            if evt & EV_FRAME:
                self.events[EV_FRAME] += 1
                self.frame_events.append(self.cycle)
            if evt & EV_SPILL:
                self.events[EV_SPILL] += 1
                self.spill_events.append(self.cycle)
            self.running_trace.append(int(dut.tunnel_running.value))
            if len(self.running_trace) > 64:
                self.running_trace.pop(0)

            # drive the next cycle
            valid = 0
            data = 0
            for lane in self.lanes:
                self._pace(lane)
                char = self._lane_offer(lane)
                if char is not None:
                    valid |= 1 << lane.index
                    data |= char << (CW * lane.index)
            dut.s_lane_valid.value = valid
            dut.s_lane_data.value = data
            self.mac_ready = self._mac_ready_next()
            dut.m_mac_tready.value = self.mac_ready
            if self.tc_pulse is not None:
                dut.tc_valid.value = 1
                dut.tc_value.value = self.tc_pulse[0]
                dut.tc_flags.value = self.tc_pulse[1]
                self.tc_pulse = None
            else:
                dut.tc_valid.value = 0

    def _beat(self):
        dut = self.dut
        tdata = int(dut.m_mac_tdata.value)
        tkeep = int(dut.m_mac_tkeep.value)
        tlast = int(dut.m_mac_tlast.value)
        tuser = int(dut.m_mac_tuser.value)
        if self.mac_mode == "10g":
            self.mac_budget -= bin(tkeep).count("1") + (MAC_FRAME_OVERHEAD if tlast else 0)
        if not self.first_beat_checked:
            self.first_beat_checked = True
            self.abort_seen = tkeep == 0x01 and tdata == 0 and tlast == 1 and tuser == 1
            return
        if tuser:
            self.frame_errors.append(f"tuser set at cycle {self.cycle}")
        nbytes = bin(tkeep).count("1")
        self.beats.append((self.cycle, tdata.to_bytes(8, "little")[:nbytes]))
        if tlast:
            raw = b"".join(chunk for _, chunk in self.beats)
            start = self.beats[0][0]
            self.beats = []
            try:
                frame = decode(raw, start, self.cycle)
            except FrameError as error:
                self.frame_errors.append(f"cycle {self.cycle}: {error}: {raw.hex()}")
                return
            self.frames.append(frame)

    def check_frames(self, reassembly=None, first_sequence=0):
        """Format rules of every frame seen so far and packet reassembly."""
        assert self.abort_seen, "the first beat after reset is not the aborted frame"
        assert not self.frame_errors, self.frame_errors[:5]
        max_frame = self.config["max_frame"]
        reassembly = reassembly or Reassembly()
        expected_sequence = first_sequence
        for frame in self.frames:
            assert len(frame.raw) <= max_frame, f"frame of {len(frame.raw)} bytes above {max_frame}"
            assert frame.dst == mac_text(self.config["mac_remote"]), frame.dst
            assert frame.src == mac_text(self.config["mac_local"]), frame.src
            assert frame.ethertype == self.config["ethertype"], hex(frame.ethertype)
            if self.config["vlan_en"]:
                assert frame.tci == self.config["vlan_tci"], frame.tci
            else:
                assert frame.tci is None, "tag without VLAN.EN"
            assert frame.sequence == expected_sequence & 0xFFFF, (frame.sequence, expected_sequence)
            assert frame.restart == (frame is self.frames[0]), f"restart flag {frame.restart} in frame {frame.sequence}"
            assert frame.session == self.session, f"session {frame.session} in frame {frame.sequence}, expected {self.session}"
            expected_sequence += 1
            assert frame.records, "frame without records"
            reassembly.apply(frame)
        return reassembly

    def check_packets(self, reassembly, lanes=None):
        for lane in self.lanes if lanes is None else lanes:
            sent = lane.sent_packets
            got = reassembly.packets.get(lane.index + 1, [])
            assert len(got) == len(sent), f"lane {lane.index + 1}: {len(got)} of {len(sent)} packets"
            for number, (expected, seen) in enumerate(zip(sent, got)):
                assert expected == seen, (
                    f"lane {lane.index + 1} packet {number}: sent {expected[0].hex()} "
                    f"end {expected[1]:x}, got {seen[0].hex()} end {seen[1]:x}"
                )


def random_bytes(rng, length):
    return bytes(rng.getrandbits(8) for _ in range(length))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_and_single_lengths(dut):
    """One packet of each length 1 to 17 into an idle tunnel arrives whole in one
    frame once the flush timeout has run."""
    bench = Bench(dut)
    flush = 300
    await bench.start(tunnel_en=1, flush=flush)
    await bench.cycles(20)
    assert int(dut.tunnel_running.value) == 1
    assert int(dut.tx_sequence.value) == 0
    rng = random.Random(11)
    for length in range(1, 18):
        lane = bench.lanes[(length * 7) % bench.sources]
        data = random_bytes(rng, length)
        lane.send(data, EOP if length % 5 else EEP)
        await bench.wait_idle(200)
        first_cycle = lane.accepted[-length - 1][0]
        await bench.wait_frames(length, flush + 400)
        frame = bench.frames[-1]
        assert len(frame.records) == 1, frame.records
        record = frame.records[0]
        assert record.kind == REC_DATA and record.port == lane.index + 1
        assert record.first and record.last and record.data == data
        assert record.eep == (length % 5 == 0)
        waited = frame.start - first_cycle
        assert flush <= waited <= flush + 200, f"length {length}: frame {waited} cycles after the first byte"
        assert int(dut.tx_sequence.value) == length
    await bench.cycles(50)
    assert bench.events[EV_FRAME] == 17
    assert bench.events[EV_SPILL] == 0
    reassembly = bench.check_frames()
    bench.check_packets(reassembly)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def empty_packets_and_late_end(dut):
    """End markers with no data, more than the end queue holds, and end markers
    that arrive after their data was sent."""
    bench = Bench(dut)
    flush = 256
    await bench.start(tunnel_en=1, flush=flush)
    await bench.cycles(10)
    lane = bench.lanes[3 % bench.sources]
    for number in range(10):
        lane.send(b"", EOP if number % 3 else EEP)
    await bench.wait_idle(2000)
    await bench.cycles(flush + 300)

    late = bench.lanes[17 % bench.sources]
    rng = random.Random(5)
    for end in (EOP, EEP):
        data = random_bytes(rng, 21)
        late.send_chars(list(data))
        await bench.wait_idle(200)
        frames_before = len(bench.frames)
        await bench.wait_frames(frames_before + 1, flush + 400)
        assert bench.frames[-1].records[-1].data == data
        assert not bench.frames[-1].records[-1].last
        late.send_chars([end])
        await bench.wait_frames(frames_before + 2, flush + 400)
        record = bench.frames[-1].records[-1]
        assert record.port == late.index + 1 and not record.first and record.last and record.data == b""
        assert record.eep == (end == EEP)
    await bench.cycles(100)
    reassembly = bench.check_frames()
    empties = reassembly.packets.get(lane.index + 1, [])
    assert empties == [(b"", EOP if n % 3 else EEP) for n in range(10)], empties
    bench.check_packets(reassembly, [lane])
    assert reassembly.packets.get(late.index + 1) == late.sent_packets[:2]
    assert bench.events[EV_SPILL] == 0


async def random_traffic(bench, rng, packets, lanes, max_len, settle):
    for _ in range(packets):
        lane = bench.lanes[rng.choice(lanes)]
        length = rng.choice([0, 1, 2, 3, 5, 8, 13, rng.randint(1, max_len), rng.randint(1, max_len)])
        lane.send(random_bytes(rng, length), EEP if rng.random() < 0.1 else EOP)
    for lane in bench.lanes:
        lane.gap = rng.choice([0.0, 0.3, 0.8])
    await bench.wait_idle(400000)
    await bench.cycles(settle)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def interleaved_sources_backpressure(dut):
    """Many sources at once with random gaps, MAC holding tready low at random."""
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=400)
    bench.mac_mode = "random"
    bench.mac_probability = 0.4
    rng = random.Random(23)
    await random_traffic(bench, rng, 600, range(bench.sources), 700, 4000)
    reassembly = bench.check_frames()
    bench.check_packets(reassembly)
    assert bench.events[EV_FRAME] == len(bench.frames)
    assert bench.events[EV_SPILL] == 0
    records = sum(len(frame.records) for frame in bench.frames)
    dut._log.info(f"{len(bench.frames)} frames, {records} records")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def maximum_frame_size(dut):
    """Frames never exceed the maximum size, and fill to it under load."""
    rng = random.Random(31)
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=2600)
    offset = 0
    for max_frame, vlan in ((64, 0), (100, 1), (1000, 0), (1518, 1), (1514, 0)):
        bench.configure(max_frame=max_frame, vlan_en=vlan, vlan_tci=0x6007)
        await bench.cycles(5)
        await random_traffic(bench, rng, 150, range(bench.sources), 400, 3000)
        frames = bench.frames[offset:]
        largest = max(len(frame.raw) for frame in frames)
        dut._log.info(f"max {max_frame}: {len(frames)} frames, largest {largest}")
        assert largest <= max_frame
        # a few staging regions cannot hold a large frame, so frames start half full
        if bench.sources * 256 >= 2 * max_frame:
            assert largest >= max_frame - 10, f"no frame near {max_frame} bytes under load"
        for frame in frames:
            assert (frame.tci is not None) == bool(vlan)
        offset = len(bench.frames)
    # check_frames uses the configuration in force at the end, so check sizes above
    assert not bench.frame_errors, bench.frame_errors[:5]
    reassembly = Reassembly()
    sequence = 0
    for frame in bench.frames:
        assert frame.sequence == sequence
        assert frame.restart == (sequence == 0)
        sequence += 1
        reassembly.apply(frame)
    bench.check_packets(reassembly)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def timecode_records(dut):
    """A waiting time-code goes first in the next frame, a newer one replaces it."""
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=2600)
    await bench.cycles(10)
    bench.timecode(5, 2)
    await bench.wait_frames(1, 300)
    records = bench.frames[0].records
    assert len(records) == 1 and records[0].kind == REC_TCODE
    assert (records[0].value, records[0].flags) == (5, 2)

    bench.timecode(6, 1)
    await bench.cycles(1)
    bench.timecode(7, 3)
    await bench.wait_frames(2, 300)
    await bench.cycles(400)
    assert len(bench.frames) == 2, "the replaced code was sent on its own"
    records = bench.frames[1].records
    assert len(records) == 1 and (records[0].value, records[0].flags) == (7, 3)

    lane = bench.lanes[9 % bench.sources]
    lane.send(bytes(range(40)))
    await bench.wait_idle(100)
    bench.timecode(8, 0)
    await bench.wait_frames(3, 300)
    records = bench.frames[2].records
    assert records[0].kind == REC_TCODE and records[0].value == 8
    assert records[1].kind == REC_DATA and records[1].data == bytes(range(40))
    assert int(dut.tx_sequence.value) == 3
    reassembly = bench.check_frames()
    bench.check_packets(reassembly)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def vlan_on_and_off(dut):
    """Tag present with the configured TCI only while VLAN.EN is set."""
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=256, ethertype=0x9000, mac_local=0x0A1122334455, mac_remote=0x0EAABBCCDDEE)
    rng = random.Random(3)
    for vlan, tci in ((1, 0xE123), (0, 0), (1, 0x0FFF)):
        bench.configure(vlan_en=vlan, vlan_tci=tci)
        await bench.cycles(5)
        start = len(bench.frames)
        for index in sorted({0, 12 % bench.sources, bench.sources - 1}):
            bench.lanes[index].send(random_bytes(rng, rng.randint(1, 300)))
        await bench.wait_idle(5000, 800)
        for frame in bench.frames[start:]:
            assert frame.ethertype == 0x9000
            assert frame.dst == mac_text(0x0EAABBCCDDEE) and frame.src == mac_text(0x0A1122334455)
            if vlan:
                assert frame.tci == tci, frame.tci
                assert frame.raw[12:16] == bytes([0x81, 0x00, tci >> 8, tci & 0xFF])
            else:
                assert frame.tci is None
        assert len(bench.frames) > start
    bench.config["vlan_en"] = 1
    reassembly = Reassembly()
    for frame in bench.frames:
        reassembly.apply(frame)
    bench.check_packets(reassembly)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def fill_trigger_header_length(dut):
    """A frame starts once the staged data bytes reach MAX_FRAME less 22 header
    bytes, or 26 with the tag, and not one step of four earlier."""
    bench = Bench(dut)
    flush = 2600
    max_frame = 998
    await bench.start(tunnel_en=1, flush=flush, max_frame=max_frame)
    await bench.cycles(10)
    rng = random.Random(53)
    lanes = bench.lanes[:10]
    for vlan in (0, 1):
        bench.configure(vlan_en=vlan, vlan_tci=0x0123)
        await bench.cycles(5)
        room = max_frame - (14 + 4 * vlan + 8)
        before = len(bench.frames)

        # four bytes short of a full frame, at most 108 a source to stay below the half trigger
        short = room - 4
        for index, lane in enumerate(lanes[:9]):
            count = short // 9 + (1 if index < short % 9 else 0)
            lane.send_chars(list(random_bytes(rng, count)))
        await bench.wait_idle(400)
        await bench.cycles(1000)
        started = len(bench.frames) > before or bench.beats or int(dut.m_mac_tvalid.value)
        assert not started, f"vlan {vlan}: frame started with {short} of {room} data bytes"

        # the last four bytes fill it, long before the flush timeout
        lanes[9].send_chars(list(random_bytes(rng, 4)))
        await bench.wait_idle(50)
        filled = bench.cycle
        await bench.wait_frames(before + 1, flush)
        frame = bench.frames[before]
        assert frame.start - filled < 600, f"vlan {vlan}: full frame started {frame.start - filled} cycles late"
        assert (frame.tci is not None) == bool(vlan)

        # end the packets and let the rest flush
        for lane in lanes:
            lane.send_chars([EOP])
        await bench.wait_idle(100, flush + 400)

    assert not bench.frame_errors, bench.frame_errors[:5]
    reassembly = Reassembly()
    for sequence, frame in enumerate(bench.frames):
        assert len(frame.raw) <= max_frame
        assert frame.sequence == sequence and frame.restart == (sequence == 0)
        reassembly.apply(frame)
    bench.check_packets(reassembly)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tunnel_off_mid_packet(dut):
    """Turning the tunnel off finishes the frame on the wire, drops staged data,
    counts each packet that lost data and drains the rest of open packets."""
    bench = Bench(dut)
    flush = 2600
    await bench.start(tunnel_en=1, flush=flush)
    await bench.cycles(10)
    rng = random.Random(9)

    # a frame on the wire while the tunnel turns off
    bench.mac_mode = "random"
    bench.mac_probability = 0.05
    on_wire = [bench.lanes[bench.sources - 2], bench.lanes[bench.sources - 1]]
    for lane in on_wire:
        lane.send(random_bytes(rng, 120))
    await bench.wait_idle(1000)
    bench.timecode(1, 0)
    while not int(dut.m_mac_tvalid.value) or not bench.first_beat_checked or not bench.beats:
        await RisingEdge(dut.clk)

    # staged packets that will lose data
    bench.lanes[0].send(random_bytes(rng, 10))
    bench.lanes[1].send_chars(list(random_bytes(rng, 20)))
    bench.lanes[2].send(b"")
    bench.lanes[3].send(random_bytes(rng, 10))
    bench.lanes[3].send(random_bytes(rng, 5), EEP)
    await bench.wait_idle(200, 10)
    frames_before = len(bench.frames)
    bench.configure(tunnel_en=0)
    await bench.cycles(3)
    assert int(dut.tunnel_running.value) == 0

    # the rest of the open packet is read and dropped, and a packet that
    # reaches its lane only after the turn-off is dropped and counted too
    tail = random_bytes(rng, 30)
    bench.lanes[1].send(tail)
    bench.lanes[4].send(random_bytes(rng, 12))
    await bench.wait_idle(200)
    bench.mac_mode = "always"
    await bench.wait_frames(frames_before + 1, 3000)
    await bench.cycles(400)
    assert len(bench.frames) == frames_before + 1, "frames sent after the tunnel was turned off"
    assert bench.events[EV_SPILL] == 5, f"{bench.events[EV_SPILL]} spills"
    assert int(dut.tunnel_running.value) == 0
    reassembly = bench.check_frames()
    for lane in on_wire:
        assert reassembly.packets.get(lane.index + 1) == lane.sent_packets[:1]

    # turned on again: sequence restarts, new packets go through whole
    bench.configure(tunnel_en=1)
    await bench.cycles(5)
    assert int(dut.tunnel_running.value) == 1
    assert int(dut.tx_sequence.value) == 0
    fresh = {}
    for index in (0, 1, 3, 4):
        data = random_bytes(rng, 30 + index)
        bench.lanes[index].send(data)
        fresh[index + 1] = data
    await bench.wait_idle(500)
    await bench.wait_frames(frames_before + 2, flush + 600)
    frame = bench.frames[-1]
    assert frame.sequence == 0 and frame.restart
    assert frame.session == 2 and bench.session == 2
    late = Reassembly()
    late.apply(frame)
    for port, data in fresh.items():
        assert late.packets.get(port) == [(data, EOP)], (port, late.packets.get(port))
    assert bench.events[EV_SPILL] == 5


async def wait_turned_off(bench, limit=2000):
    """Wait until the turn-off has swept every lane, seen as the spill events
    stopping for 100 cycles with the tunnel not running."""
    quiet = 0
    for _ in range(limit):
        await RisingEdge(bench.dut.clk)
        spilling = bench.spill_events and bench.spill_events[-1] >= bench.cycle - 1
        quiet = 0 if spilling or int(bench.dut.tunnel_running.value) else quiet + 1
        if quiet >= 100:
            return
    raise AssertionError("spill events still coming")


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tunnel_off_before_first_data(dut):
    """A packet cut by the turn-off before any of its data was staged is counted
    once as spilled: its first data character offered around the turn-off, after
    the lanes were swept, or held back by a lane whose end queue is full. A packet
    without data characters that is discarded is not counted."""
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=2600)
    await bench.cycles(10)
    rng = random.Random(61)
    lane = bench.lanes[1]
    expected = 0

    # first data character offered from three cycles before to five after the write
    for offset in range(-3, 6):
        bench.configure(tunnel_en=1)
        await bench.cycles(20)
        data = random_bytes(rng, 31)
        if offset < 0:
            lane.send(data)
            await bench.cycles(-offset)
            bench.configure(tunnel_en=0)
        else:
            bench.configure(tunnel_en=0)
            await bench.cycles(offset)
            lane.send(data)
        await bench.wait_idle(200)
        await wait_turned_off(bench)
        expected += 1
        assert bench.events[EV_SPILL] == expected, f"offset {offset}: {bench.events[EV_SPILL]} of {expected} spills"

    # after the sweep: a packet with data is counted, an empty one is not
    bench.lanes[3].send(random_bytes(rng, 5))
    bench.lanes[4 % bench.sources].send(b"")
    bench.lanes[0].send(b"")
    bench.lanes[0].send(random_bytes(rng, 2), EEP)
    await bench.wait_idle(200)
    await wait_turned_off(bench)
    expected += 2
    assert bench.events[EV_SPILL] == expected, f"after the sweep: {bench.events[EV_SPILL]} of {expected} spills"

    # four time-code frames wait for a stalled MAC, so nothing leaves staging and
    # the end queue of lane 0 fills; the first data character of the fifth packet
    # is held back when the tunnel turns off
    bench.configure(tunnel_en=1)
    await bench.cycles(20)
    bench.mac_mode = "stalled"
    for value in range(4):
        bench.timecode(value, 0)
        await bench.cycles(60)
    held = bench.lanes[0]
    before = len(held.sent_packets)
    for number in range(5):
        held.send(random_bytes(rng, 1 + number))
    await bench.cycles(100)
    assert held.offer is not None and held.offer < 0x100, "no data character offered"
    assert not (int(dut.s_lane_ready.value) >> held.index) & 1, "lane 0 does not hold its input"
    assert len(held.sent_packets) == before + 4
    bench.configure(tunnel_en=0)
    await bench.wait_idle(200)
    bench.mac_mode = "always"
    await bench.wait_frames(4, 2000)
    await wait_turned_off(bench)
    expected += 5
    assert bench.events[EV_SPILL] == expected, f"held input: {bench.events[EV_SPILL]} of {expected} spills"
    assert all(record.kind == REC_TCODE for frame in bench.frames for record in frame.records)
    assert not bench.frame_errors, bench.frame_errors[:3]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def random_turn_offs(dut):
    """Random traffic with gaps while the tunnel is turned off and on at random.
    Every packet that a lane accepted is delivered whole or, when it has data
    characters, counted once as spilled."""
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=300)
    bench.mac_mode = "random"
    bench.mac_probability = 0.6
    rng = random.Random(67)
    for lane in bench.lanes:
        for _ in range(40):
            length = rng.choice([0, 1, 2, 7, rng.randint(1, 300)])
            lane.send(random_bytes(rng, length), EEP if rng.random() < 0.1 else EOP)
        lane.gap = rng.choice([0.0, 0.5, 0.9])
    turn_offs = 0
    while any(not lane.idle() for lane in bench.lanes):
        await bench.cycles(rng.randint(100, 1500))
        bench.configure(tunnel_en=0)
        turn_offs += 1
        await bench.cycles(rng.randint(1, 200))
        bench.configure(tunnel_en=1)
        assert turn_offs < 200, "lanes still busy"
    await bench.cycles(3000)
    bench.mac_mode = "always"
    await bench.cycles(2000)
    assert not bench.frame_errors, bench.frame_errors[:3]

    # rebuild the packets, a new session drops the packets left open by the last
    reassembly = Reassembly()
    for frame in bench.frames:
        if frame.restart:
            reassembly.reset()
        reassembly.apply(frame)
    spilled = 0
    for lane in bench.lanes:
        delivered = deque(reassembly.packets.get(lane.index + 1, []))
        for packet in lane.sent_packets:
            if delivered and delivered[0] == packet:
                delivered.popleft()
            elif packet[0]:
                spilled += 1
        assert not delivered, f"lane {lane.index + 1}: {len(delivered)} packets delivered that were not sent"
    dut._log.info(f"{turn_offs} turn-offs, {len(bench.frames)} frames, {spilled} packets spilled")
    assert spilled > 0
    assert bench.events[EV_SPILL] == spilled, f"{bench.events[EV_SPILL]} spill events for {spilled} packets"


def frame_settings(frame):
    return (frame.dst, frame.src, frame.tci, frame.ethertype)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def frame_registers_during_build(dut):
    """The registers that shape a frame are taken when the builder starts it: a
    frame written across matches one whole setting, and is no longer than that
    setting's MAX_FRAME."""
    old = dict(mac_local=0x020000000011, mac_remote=0x020000000022, vlan_en=1, vlan_tci=0x0CA1, ethertype=0x88B5, max_frame=300)
    new = dict(mac_local=0x0A0000000033, mac_remote=0x0A0000000044, vlan_en=0, vlan_tci=0x035E, ethertype=0x88B6, max_frame=1500)

    def settings(config):
        tci = config["vlan_tci"] if config["vlan_en"] else None
        return (mac_text(config["mac_remote"]), mac_text(config["mac_local"]), tci, config["ethertype"])

    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=256, **old)
    await bench.cycles(10)
    rng = random.Random(71)
    lanes = bench.lanes[:5]

    # four frames built for a stalled MAC, the rest staged behind them
    bench.mac_mode = "stalled"
    for lane in lanes:
        for _ in range(4):
            lane.send(random_bytes(rng, 100))
    await bench.wait_idle(6000, 300)
    assert not bench.frames

    # the write lands in the cycle after the builder starts the fifth frame
    bench.mac_mode = "always"
    while int(dut.u_plan.state_reg.value) == 0:
        await RisingEdge(dut.clk)
    bench.configure(**new)
    for lane in lanes:
        lane.send(random_bytes(rng, 100))
    await bench.wait_idle(2000, 800)
    settled = len(bench.frames)

    # then writes every 37 cycles under load, alternating the two settings
    for step in range(60):
        bench.configure(**(old if step % 2 else new))
        for lane in lanes:
            if lane.idle() and rng.random() < 0.5:
                lane.send(random_bytes(rng, rng.randint(1, 200)))
        await bench.cycles(37)
    await bench.wait_idle(4000, 800)

    assert not bench.frame_errors, bench.frame_errors[:5]
    for frame in bench.frames:
        seen = frame_settings(frame)
        assert seen in (settings(old), settings(new)), f"frame {frame.sequence} mixes the settings: {seen}"
        limit = old["max_frame"] if seen == settings(old) else new["max_frame"]
        assert len(frame.raw) <= limit, f"frame {frame.sequence} of {len(frame.raw)} bytes above {limit}"
    before = [frame_settings(frame) for frame in bench.frames[:5]]
    assert before == [settings(old)] * 5, f"frames started before the write: {before}"
    after = {frame_settings(frame) for frame in bench.frames[5:settled]}
    assert after == {settings(new)}, f"frames started after the write: {after}"
    mixed = {frame_settings(frame) for frame in bench.frames[settled:]}
    assert mixed == {settings(old), settings(new)}, mixed
    reassembly = Reassembly()
    for sequence, frame in enumerate(bench.frames):
        assert frame.sequence == sequence
        reassembly.apply(frame)
    bench.check_packets(reassembly, lanes)


def stop_after_packet(lane):
    kept = deque()
    while lane.queue:
        char = lane.queue.popleft()
        kept.append(char)
        if char >= 0x100:
            break
    lane.queue = kept


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_in_mid_frame(dut):
    """A reset while a frame is on the wire: the MAC first sees the aborted frame,
    then frames numbered from zero."""
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=256)
    bench.mac_mode = "random"
    bench.mac_probability = 0.1
    rng = random.Random(17)
    for index in range(bench.sources):
        bench.lanes[index].send(random_bytes(rng, 100))
    await bench.wait_frames(1, 5000)
    while len(bench.beats) < 5:
        await RisingEdge(dut.clk)
    await bench.reset()
    await bench.cycles(2)
    bench.mac_mode = "always"
    lane = bench.lanes[1]
    data = random_bytes(rng, 50)
    lane.send(data)
    await bench.wait_frames(1, 2000)
    assert bench.abort_seen, "no aborted frame after the reset"
    frame = bench.frames[0]
    assert frame.sequence == 0 and frame.restart and frame.session == 1
    assert [(r.port, r.first, r.last, r.data) for r in frame.records] == [(2, True, True, data)]
    assert not bench.frame_errors, bench.frame_errors[:3]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def restart_flag(dut):
    """The restart flag is set in the first frame of every session, also when that frame holds only a
    time-code or the tunnel was turned on and off with no frame between. Every turn-on starts a new
    session number, and every frame of a session carries it."""
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=256)
    rng = random.Random(41)
    lane = bench.lanes[2 % bench.sources]
    for count in (1, 2, 3):
        lane.send(random_bytes(rng, 20))
        await bench.wait_frames(count, 1000)
    assert [frame.restart for frame in bench.frames] == [True, False, False]
    assert [frame.session for frame in bench.frames] == [1, 1, 1]
    assert int(dut.tx_session.value) == 1

    for step in range(3):
        bench.configure(tunnel_en=0)
        await bench.cycles(200)
        assert int(dut.tunnel_running.value) == 0
        bench.configure(tunnel_en=1)
        await bench.cycles(20)
        if step == 0:
            # on and off once more before any frame is sent
            bench.configure(tunnel_en=0)
            await bench.cycles(200)
            bench.configure(tunnel_en=1)
            await bench.cycles(20)
        before = len(bench.frames)
        if step == 1:
            bench.timecode(12, 1)
        else:
            lane.send(random_bytes(rng, 9))
        await bench.wait_frames(before + 1, 1000)
        lane.send(random_bytes(rng, 30))
        await bench.wait_frames(before + 2, 1000)
        first, second = bench.frames[before : before + 2]
        assert (first.sequence, first.restart) == (0, True), (first.sequence, first.restart)
        assert (second.sequence, second.restart) == (1, False), (second.sequence, second.restart)
        assert first.session == second.session == bench.session, (first.session, second.session, bench.session)
        if step == 1:
            assert [r.kind for r in first.records] == [REC_TCODE]
    assert bench.session == 5
    assert not bench.frame_errors, bench.frame_errors[:3]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def session_register(dut):
    """A written session number is the base of the next session: written while off, while running, in
    the start cycle and just after it, and at the top of the range."""
    bench = Bench(dut)
    await bench.start(tunnel_en=0, flush=256)
    rng = random.Random(43)
    lane = bench.lanes[1]
    assert int(dut.tx_session.value) == 0

    async def frames_of_session(count=2):
        before = len(bench.frames)
        for number in range(count):
            lane.send(random_bytes(rng, 12))
            await bench.wait_frames(before + number + 1, 1000)
        return [(frame.session, frame.sequence, frame.restart) for frame in bench.frames[before:]]

    async def turn_off():
        bench.configure(tunnel_en=0)
        await bench.cycles(200)

    # written while off
    await bench.write_session(0x1234)
    await bench.cycles(2)
    assert int(dut.tx_session.value) == 0x1234
    bench.configure(tunnel_en=1)
    await bench.cycles(5)
    assert int(dut.tx_session.value) == 0x1235
    assert await frames_of_session() == [(0x1235, 0, True), (0x1235, 1, False)]

    # written while running: frames keep their session, the next one starts from the value written
    await bench.write_session(0x4000)
    await bench.cycles(2)
    assert int(dut.tx_session.value) == 0x4000
    assert await frames_of_session() == [(0x1235, 2, False), (0x1235, 3, False)]
    await turn_off()
    bench.configure(tunnel_en=1)
    await bench.cycles(5)
    assert await frames_of_session() == [(0x4001, 0, True), (0x4001, 1, False)]
    await turn_off()

    # the transmitter starts in the cycle after the enable is first seen; a write in that cycle is the base
    dut.cfg_tunnel_en.value = 1
    bench.config["tunnel_en"] = 1
    await RisingEdge(dut.clk)
    await bench.write_session(0x0700)
    bench.session = 0x0701
    bench.session_base = 0x0701
    await bench.cycles(5)
    assert int(dut.tx_session.value) == 0x0701
    assert await frames_of_session(1) == [(0x0701, 0, True)]
    await turn_off()

    # a write one cycle later is too late for this session
    dut.cfg_tunnel_en.value = 1
    bench.config["tunnel_en"] = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await bench.write_session(0x0800)
    await bench.cycles(5)
    assert int(dut.tx_session.value) == 0x0800
    assert await frames_of_session(1) == [(0x0702, 0, True)]
    await turn_off()

    # the number wraps
    await bench.write_session(0xFFFF)
    bench.configure(tunnel_en=1)
    await bench.cycles(5)
    assert int(dut.tx_session.value) == 0
    assert await frames_of_session(1) == [(0, 0, True)]
    assert not bench.frame_errors, bench.frame_errors[:3]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def session_of_waiting_frames(dut):
    """Frames built before a turn-off that still wait for the MAC after the next turn-on keep their
    session, and the frames of the new session follow them."""
    bench = Bench(dut)
    await bench.start(tunnel_en=1, flush=256)
    rng = random.Random(47)
    await bench.cycles(10)
    lane = bench.lanes[0]
    bench.mac_mode = "stalled"
    for _ in range(2):
        lane.send(random_bytes(rng, 20))
        await bench.wait_idle(200, 400)
    assert not bench.frames
    bench.configure(tunnel_en=0)
    await bench.cycles(200)
    bench.configure(tunnel_en=1)
    await bench.cycles(20)
    lane.send(random_bytes(rng, 20))
    await bench.wait_idle(200, 400)
    assert not bench.frames
    bench.mac_mode = "always"
    await bench.wait_frames(3, 2000)
    got = [(frame.session, frame.sequence, frame.restart) for frame in bench.frames]
    assert got == [(1, 0, True), (1, 1, False), (2, 0, True)], got
    assert not bench.frame_errors, bench.frame_errors[:3]


async def saturate(dut, links):
    bench = Bench(dut)
    await bench.start(tunnel_en=1)
    bench.mac_mode = "10g"
    rng = random.Random(links)
    window = int(100e-6 * CLOCK_HZ)
    packet = 64
    for index in range(links):
        lane = bench.lanes[index]
        lane.paced = True
        lane.next_arrival = bench.cycle + rng.uniform(0, 600)
        for _ in range(window // int(packet * DATA_CYCLES) + 2):
            lane.send(random_bytes(rng, packet))
    starts = [bench.lanes[index].next_arrival for index in range(links)]
    await bench.cycles(int(max(starts)) - bench.cycle + 1)
    await bench.cycles(window)
    end = bench.cycle
    ideal = (packet + 1) / (packet * DATA_CYCLES + END_CYCLES)
    worst = 1.0
    for index in range(links):
        lane = bench.lanes[index]
        rate = lane.arrived / (end - starts[index])
        worst = min(worst, rate / ideal)
        dut._log.info(
            f"link {index + 1}: {rate * CLOCK_HZ / 1e6:.3f} Mchar/s, {100 * rate / ideal:.2f}% of line rate, "
            f"held back {lane.held:.0f} cycles"
        )
    for lane in bench.lanes:
        stop_after_packet(lane)
    await bench.wait_idle(20000, 8000)
    reassembly = bench.check_frames()
    bench.check_packets(reassembly)
    sizes = [len(frame.raw) for frame in bench.frames]
    dut._log.info(f"{links} links: {len(sizes)} frames, mean {sum(sizes) / len(sizes):.0f} bytes, worst link {100 * worst:.2f}%")
    assert bench.events[EV_SPILL] == 0
    assert worst >= 0.99, f"a link ran at {100 * worst:.2f}% of line rate"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def saturated_one_link(dut):
    await saturate(dut, 1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def saturated_four_links(dut):
    await saturate(dut, 4)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def saturated_all_links(dut):
    await saturate(dut, 24)
