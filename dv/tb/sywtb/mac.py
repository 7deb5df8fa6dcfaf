import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamMonitor, AxiStreamSource

CLOCK_HZ = 425e6
LINE_RATE = 10e9
FRAME_OVERHEAD = 24
BEAT_BYTES = 8
RX_BEAT_CYCLES = 2.72
RX_BURST = 8


class MacTransmitModel:
    """Takes frames from m_mac_axis at 10 Gbit/s.

    Every frame also costs 20 bytes of preamble and gap and 4 bytes of FCS on
    the wire. tready follows a byte credit that gains the line rate every
    cycle and holds at most one beat when idle."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.monitor = AxiStreamMonitor(AxiStreamBus.from_prefix(dut, "m_mac_axis"), clock)
        self.credit = float(BEAT_BYTES)
        self.rate = LINE_RATE / 8 / CLOCK_HZ
        self.ready = 0
        self.throttle = True
        self.beats = 0
        dut.m_mac_axis_tready.value = 0

    async def run(self):
        dut = self.dut
        valid = dut.m_mac_axis_tvalid
        while True:
            if not int(valid.value) and self.credit >= BEAT_BYTES:
                await RisingEdge(valid)
            await RisingEdge(self.clock)
            if self.ready and int(valid.value):
                self.beats += 1
                keep = int(dut.m_mac_axis_tkeep.value)
                self.credit -= bin(keep).count("1")
                if int(dut.m_mac_axis_tlast.value):
                    self.credit -= FRAME_OVERHEAD
            self.credit = min(self.credit + self.rate, float(BEAT_BYTES))
            ready = 1 if (self.credit > 0 or not self.throttle) else 0
            if ready != self.ready:
                dut.m_mac_axis_tready.value = ready
                self.ready = ready

    def frames(self):
        result = []
        while not self.monitor.empty():
            frame = self.monitor.recv_nowait(compact=False)
            data = bytes(b for b, k in zip(frame.tdata, frame.tkeep) if k)
            user = frame.tuser[-1] if frame.tuser else 0
            result.append((data, user, frame))
        return result


class _ContractPause:
    """At most RX_BURST + n / RX_BEAT_CYCLES beats in any n cycles."""

    def __init__(self):
        self.credit = float(RX_BURST)

    def __iter__(self):
        return self

    def __next__(self):
        self.credit = min(self.credit + 1 / RX_BEAT_CYCLES, float(RX_BURST))
        if self.credit >= 1:
            self.credit -= 1
            return False
        return True


class MacReceiveModel:
    """Delivers frames on s_mac_axis within the MAC contract."""

    def __init__(self, dut, clock):
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_mac_axis"), clock)
        self.pacer = None

    async def send(self, data, bad=False):
        user = [0] * (len(data) - 1) + [1 if bad else 0]
        if self.pacer is None or self.pacer.done():
            self.source.set_pause_generator(_ContractPause())
            self.pacer = cocotb.start_soon(self._stop_pacing())
        await self.source.send(AxiStreamFrame(data, tuser=user))

    async def _stop_pacing(self):
        """The pause generator wakes every cycle, so it runs only while
        frames are queued. It restarts with a full burst allowance, which an
        idle gap of 22 cycles earns anyway."""
        await self.source.wait()
        self.source.clear_pause_generator()
        self.source.pause = False

    async def wait(self):
        await self.source.wait()
