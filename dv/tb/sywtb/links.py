import random

import cocotb
from collections import deque

from cocotb.triggers import Event, First, RisingEdge, ValueChange
from cocotb.utils import get_sim_time

CLOCK_MHZ = 425.0
CLOCK_PS = 2352
EOP = 0x100
EEP = 0x101
CHAR_MASK = 0x1FF


def char_cycles(rate_mbps):
    """Cycles per data character and per end marker at a link rate."""
    return CLOCK_MHZ * 10 / rate_mbps, CLOCK_MHZ * 4 / rate_mbps


def paced(next_time, cycle):
    """Base of the next character time. The fraction is kept while the
    character went at its earliest cycle, so the mean rate is exact."""
    return next_time if cycle - next_time < 1 else float(cycle)


class SentPacket:
    def __init__(self, link, chars, tag=None):
        self.link = link
        self.chars = list(chars)
        self.tag = tag
        self.accepted = []
        self.lead_cycle = None
        self.cut = None

    @property
    def data(self):
        return [c for c in self.chars if c < 0x100]


class ReceivedPacket:
    def __init__(self, port, first_valid):
        self.port = port
        self.chars = []
        self.end = None
        self.first_valid = first_valid
        self.first_cycle = None
        self.end_cycle = None
        self.stopped = False


class LinkSource:
    def __init__(self, link, rate):
        self.link = link
        self.data_cycles, self.end_cycles = char_cycles(rate)
        self.queue = deque()
        self.packet = None
        self.index = 0
        self.valid = False
        self.char = 0
        self.next_time = 0.0
        self.sent = []
        self.in_packet = False

    def idle(self):
        return not self.queue and self.packet is None and not self.valid


class LinkSink:
    def __init__(self, link, rate):
        self.link = link
        self.data_cycles, self.end_cycles = char_cycles(rate)
        self.next_time = 0.0
        self.ready = False
        self.pause_until = 0
        self.current = None
        self.packets = []
        self.stall_probability = 0.0
        self.stall_cycles = (1, 40)


class LinkBank:
    """Codec models of every link, driven from one coroutine that samples and
    drives the packed vectors once a cycle.

    A transfer is counted at the rising edge where valid and ready were both
    high. `cycle` counts rising edges since the bank started.

    The bank sleeps through cycles in which nothing moves. A test that hooks
    the per-cycle work and needs those cycles too sets `always_awake`."""

    def __init__(self, dut, n_links, rate=400.0, seed=1, always_awake=False):
        self.dut = dut
        self.always_awake = always_awake
        self.n = n_links
        self.random = random.Random(seed)
        self.sources = [LinkSource(l, rate) for l in range(1, n_links + 1)]
        self.sinks = [LinkSink(l, rate) for l in range(1, n_links + 1)]
        self.wake = Event()
        self.running = (1 << n_links) - 1
        self.in_reset = True
        self.release_cycle = None
        self.error_pulse = 0
        self.tc_pending = []
        self.tc_sent = []
        self.tc_received = []
        self.valid_rise = {}
        self._s_valid = 0
        self._s_data = 0
        self._m_ready = 0
        self._m_valid_prev = 0
        self._written = {}
        for name in ("s_link_valid", "s_link_data", "m_link_ready", "link_error",
                     "tc_rx_tick", "tc_rx_value", "tc_rx_flags"):
            self._write(name, 0, force=True)
        self._write("link_running", self.running, force=True)

    @property
    def cycle(self):
        """Index of the latest rising edge, from the simulation time."""
        return int(get_sim_time(unit="ps")) // CLOCK_PS

    def _quiet(self):
        if self.always_awake:
            return False
        if self.error_pulse or self.tc_pending or self._m_valid_prev or self._s_valid:
            return False
        if self._written.get("link_error") or self._written.get("tc_rx_tick"):
            return False
        if self._m_ready != self.running and not self.in_reset:
            return False
        return all(s.idle() for s in self.sources) and all(k.current is None for k in self.sinks)

    def stay_awake(self, on=True):
        self.always_awake = on
        self.wake.set()

    # stimulus
    def send(self, link, chars, tag=None):
        self.wake.set()
        packet = SentPacket(link, chars, tag)
        self.sources[link - 1].queue.append(packet)
        return packet

    def set_running(self, link, on):
        self.wake.set()
        bit = 1 << (link - 1)
        self.running = self.running | bit if on else self.running & ~bit

    def error(self, link):
        self.wake.set()
        self.error_pulse |= 1 << (link - 1)

    def time_code(self, link, value, flags=0):
        self.wake.set()
        self.tc_pending.append((link, value, flags))

    def idle(self):
        return all(s.idle() for s in self.sources)

    def abandon(self, link):
        """Drop the rest of the packet in progress, as a codec does on a
        disconnect."""
        source = self.sources[link - 1]
        if source.packet is not None:
            source.packet.cut = source.index
            source.packet = None
        source.valid = False
        source.in_packet = False

    def sink_pause(self, link, probability, cycles=(1, 40)):
        sink = self.sinks[link - 1]
        sink.stall_probability = probability
        sink.stall_cycles = cycles

    def reset_state(self):
        """The router was reset: nothing is in flight from its point of view."""
        self._m_valid_prev = 0
        for source in self.sources:
            source.valid = False
        for sink in self.sinks:
            if sink.current is not None:
                sink.current.stopped = True
                sink.packets.append(sink.current)
                sink.current = None

    def _write(self, name, value, force=False):
        if force or self._written.get(name) != value:
            getattr(self.dut, name).value = value
            self._written[name] = value

    # per-cycle work
    async def run(self):
        dut = self.dut
        clk = dut.clk
        self._reset_value = int(dut.rst_n.value)
        self._tick_seen = False
        cocotb.start_soon(self._watch(dut.rst_n, "_reset_value"))
        cocotb.start_soon(self._watch(dut.tc_tx_tick, "_tick_seen"))
        valid = dut.m_link_valid
        while True:
            if self._quiet():
                self.wake.clear()
                await First(ValueChange(valid), self.wake.wait())
            await RisingEdge(clk)
            cycle = self.cycle
            in_reset = not self._reset_value
            if in_reset and not self.in_reset:
                self.release_cycle = None
                self.reset_state()
            elif self.in_reset and not in_reset:
                self.release_cycle = cycle
            self.in_reset = in_reset
            if not in_reset:
                self._sample(cycle)
            self._prepare(cycle)

    async def _watch(self, signal, name):
        """Keeps a flag of a signal that changes rarely, so the per-cycle
        loop does not read it."""
        while True:
            await ValueChange(signal)
            if name == "_reset_value":
                self._reset_value = int(signal.value)
            else:
                self._tick_seen = True
            self.wake.set()

    def _sample(self, cycle):
        dut = self.dut
        accepted = self._s_valid & int(dut.s_link_ready.value) if self._s_valid else 0
        while accepted:
            low = accepted & -accepted
            self._accept(self.sources[low.bit_length() - 1], cycle)
            accepted ^= low
        m_valid = int(dut.m_link_valid.value)
        rise = m_valid & ~self._m_valid_prev
        self._m_valid_prev = m_valid
        while rise:
            low = rise & -rise
            self.valid_rise.setdefault(low.bit_length(), []).append(cycle)
            rise ^= low
        taken = m_valid & self._m_ready
        if taken:
            data = int(dut.m_link_data.value)
            while taken:
                low = taken & -taken
                index = low.bit_length() - 1
                self._take(self.sinks[index], data >> (9 * index) & CHAR_MASK, cycle)
                taken ^= low
        ticks = int(dut.tc_tx_tick.value) if self._tick_seen else 0
        if ticks:
            values = int(dut.tc_tx_value.value)
            flags = int(dut.tc_tx_flags.value)
            for index in range(self.n):
                if ticks >> index & 1:
                    self.tc_received.append(
                        (cycle, index + 1, values >> (6 * index) & 0x3F, flags >> (2 * index) & 3)
                    )
        else:
            self._tick_seen = False

    def _accept(self, source, cycle):
        packet = source.packet
        char = source.char
        source.valid = False
        if packet is None:
            return
        packet.accepted.append((cycle, char))
        if source.index == 0:
            packet.lead_cycle = cycle
        source.index += 1
        source.in_packet = char < 0x100
        source.next_time = paced(source.next_time, cycle) + (
            source.data_cycles if char < 0x100 else source.end_cycles
        )
        if source.index >= len(packet.chars):
            source.packet = None

    def _take(self, sink, char, cycle):
        if sink.current is None:
            sink.current = ReceivedPacket(sink.link, self.valid_rise.get(sink.link, [None])[-1])
            sink.current.first_cycle = cycle
        if char >= 0x100:
            sink.current.end = char
            sink.current.end_cycle = cycle
            sink.packets.append(sink.current)
            sink.current = None
        else:
            sink.current.chars.append(char)
        sink.next_time = paced(sink.next_time, cycle) + (
            sink.data_cycles if char < 0x100 else sink.end_cycles
        )
        sink.ready = False

    def _prepare(self, cycle):
        error = self.error_pulse
        self.error_pulse = 0
        pending = error
        while pending:
            low = pending & -pending
            self.abandon(low.bit_length())
            pending ^= low
        s_valid = 0
        s_data = self._s_data
        m_ready = 0
        for index in range(self.n):
            bit = 1 << index
            running = bool(self.running & bit)
            source = self.sources[index]
            if not running:
                if source.valid or source.packet is not None:
                    self.abandon(index + 1)
            elif not self.in_reset:
                if not source.valid and source.packet is None and source.queue:
                    source.packet = source.queue.popleft()
                    source.index = 0
                    source.packet.chars_sent_from = cycle
                    source.sent.append(source.packet)
                if not source.valid and source.packet is not None and cycle + 1 >= source.next_time:
                    source.valid = True
                    source.char = source.packet.chars[source.index]
            if source.valid:
                s_valid |= bit
                s_data = s_data & ~(CHAR_MASK << (9 * index)) | source.char << (9 * index)

            sink = self.sinks[index]
            if not running:
                if sink.current is not None:
                    sink.current.stopped = True
                    sink.packets.append(sink.current)
                    sink.current = None
                sink.next_time = max(sink.next_time, cycle)
            elif not self.in_reset and cycle + 1 >= sink.next_time and cycle >= sink.pause_until:
                if sink.stall_probability and self.random.random() < sink.stall_probability:
                    sink.pause_until = cycle + self.random.randint(*sink.stall_cycles)
                else:
                    m_ready |= bit
        self._s_valid = s_valid
        self._s_data = s_data
        self._m_ready = m_ready

        tick = value = flags = 0
        if self.tc_pending and not self.in_reset:
            seen = 0
            rest = []
            for link, v, f in self.tc_pending:
                bit = 1 << (link - 1)
                if seen & bit:
                    rest.append((link, v, f))
                    continue
                seen |= bit
                tick |= bit
                value |= v << (6 * (link - 1))
                flags |= f << (2 * (link - 1))
                self.tc_sent.append((cycle + 1, link, v, f))
            self.tc_pending = rest
        self._write("s_link_valid", s_valid)
        self._write("s_link_data", s_data)
        self._write("m_link_ready", m_ready)
        self._write("link_running", self.running)
        self._write("link_error", error)
        self._write("tc_rx_tick", tick)
        if tick:
            self._write("tc_rx_value", value)
            self._write("tc_rx_flags", flags)
