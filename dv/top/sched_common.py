import bisect

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, ValueChange
from cocotb.utils import get_sim_time

from common import finish, setup  # noqa: F401
from sywmodel import REGS
from sywmodel.slot import SLOT_LEAD, SlotEngine  # noqa: F401
from sywtb.links import CLOCK_PS

# a code sampled in cycle t reaches the engine in t + 2, and the engine
# publishes what it starts SLOT_LEAD cycles later
CODE_TO_ENGINE = 2
CODE_TO_PUBLISHED = CODE_TO_ENGINE + SLOT_LEAD

# cycles from the completion of an APB write to its effect: mode bits in
# general, and SCHED_EN, GUARD_EN, FAIL_OPEN and SHARE_PRIO at the guards
# and the local node's start rule
WRITE_TO_EFFECT = 1
WRITE_TO_GUARD_EFFECT = 3


def output_cycle():
    """Cycle of an output that changed at the latest rising edge, numbered
    like the link bank numbers the cycle in which it samples."""
    return int(get_sim_time(unit="ps")) // CLOCK_PS + 1


class Timeline:
    """Values of one signal by cycle, from its changes."""

    def __init__(self, initial=0):
        self.cycles = [-1]
        self.values = [initial]

    def add(self, cycle, value):
        if self.cycles[-1] == cycle:
            self.values[-1] = value
        elif self.values[-1] != value:
            self.cycles.append(cycle)
            self.values.append(value)

    def at(self, cycle):
        return self.values[bisect.bisect_right(self.cycles, cycle) - 1]

    def changes(self, start=None, end=None):
        return [
            (c, v)
            for c, v in zip(self.cycles, self.values)
            if (start is None or c >= start) and (end is None or c <= end)
        ]


class SlotWatch:
    """The published outputs of the slot engine instance, by hierarchical
    reference: slot starts with their index and row, epoch starts, synced,
    closing and both rows by cycle."""

    def __init__(self, dut):
        self.slot = dut.u_slot
        self.clk = dut.clk
        self.slot_starts = []
        self.epoch_starts = []
        self.row_cur = Timeline()
        self.row_next = Timeline()
        self.synced = Timeline()
        self.closing = Timeline()
        for coroutine in (self._starts(), self._level(self.slot.row_cur, self.row_cur),
                          self._level(self.slot.row_next, self.row_next),
                          self._level(self.slot.synced, self.synced),
                          self._level(self.slot.closing, self.closing)):
            cocotb.start_soon(coroutine)

    async def _starts(self):
        slot = self.slot
        clk = self.clk
        while True:
            await RisingEdge(slot.slot_start)
            cycle = output_cycle()
            # values read at a rising edge are those of the cycle that ends
            # there, so a start held into the next cycle is a second start
            await RisingEdge(clk)
            while int(slot.slot_start.value):
                self.slot_starts.append(
                    (cycle, int(slot.slot_index.value), int(slot.row_cur.value))
                )
                if int(slot.epoch_start.value):
                    self.epoch_starts.append(cycle)
                await RisingEdge(clk)
                cycle += 1

    async def _level(self, signal, timeline):
        value = signal.value
        if value.is_resolvable:
            timeline.add(output_cycle() - 1, int(value))
        while True:
            await ValueChange(signal)
            value = signal.value
            if value.is_resolvable:
                timeline.add(output_cycle(), int(value))

    def allowed(self, port, cycle):
        return bool(self.row_cur.at(cycle) >> (port - 1) & 1)

    def window(self, port, cycle):
        """Start window of a guarded port while synchronized."""
        if not self.allowed(port, cycle):
            return False
        return not self.closing.at(cycle) or bool(self.row_next.at(cycle) >> (port - 1) & 1)

    def slot_bounds(self, start=None, end=None):
        """(start, end, index, row) of every published slot between two
        consecutive slot starts."""
        result = []
        starts = [s for s in self.slot_starts if (start is None or s[0] >= start)]
        for (c0, k, row), (c1, _, _) in zip(starts, starts[1:]):
            if end is not None and c1 > end:
                break
            result.append((c0, c1, k, row))
        return result


async def configure_slots(tb, dts_cycles, cts, k=2, tol=16, dts_frac=0):
    await tb.write(REGS.DTS_FRAC, dts_frac)
    await tb.write(REGS.DTS_INT, dts_cycles)
    await tb.write(REGS.CTS, cts)
    await tb.write(REGS.K, k)
    await tb.write(REGS.TOL, tol)


async def write_rows(tb, rows, protocols=None):
    for r, mask in enumerate(rows):
        await tb.write(REGS.SCHED_MASK(r), mask)
        if protocols is not None:
            stream = protocols[r]
            word = 0 if stream is None else (stream & 3) | REGS.SCHED_PROTO_VALID
            await tb.write(REGS.SCHED_PROTO(r), word)


async def swap_tables(tb):
    await tb.write(REGS.SWAP, 1)


class ApbWatch:
    """Cycle in which each APB access completes (psel, penable and pready
    high), so that a mode change is known to the cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.completions = []
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.s_apb_penable)
            cycle = output_cycle()
            while True:
                await ReadOnly()
                if not int(dut.s_apb_psel.value) or not int(dut.s_apb_penable.value):
                    break
                if int(dut.s_apb_pready.value):
                    self.completions.append((cycle, int(dut.s_apb_paddr.value),
                                             int(dut.s_apb_pwrite.value)))
                    break
                await RisingEdge(dut.clk)
                cycle += 1

    def last_write(self, address):
        for cycle, addr, write in reversed(self.completions):
            if addr == address and write:
                return cycle
        return None


def report(tb, name, value):
    tb.log.info(f"measured {name}: {value}")
