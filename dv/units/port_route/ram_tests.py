import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer


def parameters(dut):
    return int(dut.WORDS.value), int(dut.WIDTH.value)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await FallingEdge(dut.clk)


def check_structure(dut):
    want = os.environ.get("RAM_EXPECT", "model")
    if want == "model":
        assert hasattr(dut, "g_model"), "behavioral model expected"
        return
    assert hasattr(dut, "g_macro"), "macro tiling expected"
    rows, cols = (int(v) for v in want.split("x"))
    macro = dut.g_macro
    assert int(macro.ROWS.value) == rows and int(macro.COLS.value) == cols, (
        f"tiling {int(macro.ROWS.value)}x{int(macro.COLS.value)}, expected {rows}x{cols}")
    dut._log.info("tiled as %d rows by %d columns of macro %d", rows, cols, int(macro.MACRO.value))


def check_read(dut, cycle, expect):
    """rdata against the (address, word) of the read of the cycle before.
    Returns the number of reads checked."""
    if expect is None:
        return 0
    got = int(dut.rdata.value)
    assert got == expect[1], f"cycle {cycle}: word {expect[0]} read {got:#x}, expected {expect[1]:#x}"
    return 1


@cocotb.test()
async def one_port_random(dut):
    """Random reads and writes against a dictionary, data the cycle after the read."""
    check_structure(dut)
    words, width = parameters(dut)
    rng = random.Random(1)
    memory = {}
    await start(dut)
    expect = None
    reads = 0
    for cycle in range(6000):
        await FallingEdge(dut.clk)
        reads += check_read(dut, cycle, expect)
        expect = None
        address = rng.randrange(words)
        op = rng.random()
        dut.addr.value = address
        dut.wdata.value = rng.getrandbits(width)
        if op < 0.4 or (op < 0.8 and address not in memory):
            dut.ce.value = 1
            dut.we.value = 1
            await Timer(1, unit="ns")
            memory[address] = int(dut.wdata.value)
        elif op < 0.8:
            dut.ce.value = 1
            dut.we.value = 0
            expect = (address, memory[address])
        else:
            dut.ce.value = 0
            dut.we.value = rng.randrange(2)
    dut._log.info("%d reads checked", reads)
    assert reads > 1000


def row_enables(dut):
    """Read enables of the macro rows, or nothing for the behavioral model."""
    if not hasattr(dut, "g_macro"):
        return None, []
    macro = dut.g_macro
    return int(macro.M_WORDS.value), [macro.g_row[row].row_ren for row in range(int(macro.ROWS.value))]


@cocotb.test()
async def two_port_random(dut):
    """Random masked writes and reads in the same cycles against a dictionary.
    A tiled RAM reads only the row of the requested word, and no row without a read."""
    check_structure(dut)
    row_words, enables = row_enables(dut)
    words, width = parameters(dut)
    rng = random.Random(2)
    memory = {}
    await start(dut)
    expect = None
    reads = 0
    full = (1 << width) - 1
    for cycle in range(6000):
        await FallingEdge(dut.clk)
        reads += check_read(dut, cycle, expect)
        expect = None
        dut.ren.value = 0
        dut.wen.value = 0
        raddr = rng.randrange(words)
        waddr = rng.randrange(words)
        wdata = rng.getrandbits(width)
        mask = full if waddr not in memory else rng.choice([full, rng.getrandbits(width)])
        dut.raddr.value = raddr
        dut.waddr.value = waddr
        dut.wdata.value = wdata
        dut.wmask.value = mask
        if raddr in memory and rng.random() < 0.6:
            dut.ren.value = 1
            # a read of the word written in the same cycle returns the old word
            expect = (raddr, memory[raddr])
        if rng.random() < 0.5:
            dut.wen.value = 1
            memory[waddr] = (memory.get(waddr, 0) & ~mask) | (wdata & mask)
        if enables:
            await Timer(1, unit="ns")
            for row, enable in enumerate(enables):
                wanted = int(expect is not None and raddr // row_words == row)
                assert int(enable.value) == wanted, f"cycle {cycle}: row {row} read enable {int(enable.value)}"
    dut._log.info("%d reads checked", reads)
    assert reads > 1000


@cocotb.test()
async def fifo_random(dut):
    """Random push and pop against a queue, count and flags."""
    width = int(dut.WIDTH.value)
    depth = 1 << int(dut.DEPTH_LOG2.value)
    rng = random.Random(3)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.rst_n.value = 0
    dut.s_valid.value = 0
    dut.m_ready.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    queue = []
    moved = 0
    pending = None
    for cycle in range(5000):
        await FallingEdge(dut.clk)
        assert int(dut.count.value) == len(queue), f"cycle {cycle}: count {int(dut.count.value)}, held {len(queue)}"
        assert int(dut.s_ready.value) == (len(queue) < depth)
        assert int(dut.m_valid.value) == (len(queue) > 0)
        if queue:
            assert int(dut.m_data.value) == queue[0]
        phase = (cycle // 500) % 3
        push_rate, pop_rate = [(0.9, 0.3), (0.3, 0.9), (0.8, 0.8)][phase]
        if pending is None and rng.random() < push_rate:
            pending = rng.getrandbits(width)
        dut.s_valid.value = int(pending is not None)
        dut.s_data.value = pending or 0
        dut.m_ready.value = int(rng.random() < pop_rate)
        await Timer(1, unit="ns")
        pop = int(dut.m_valid.value) and int(dut.m_ready.value)
        push = pending is not None and int(dut.s_ready.value)
        if pop:
            queue.pop(0)
            moved += 1
        if push:
            queue.append(pending)
            pending = None
    dut._log.info("%d words through the fifo", moved)
    assert moved > 1000
