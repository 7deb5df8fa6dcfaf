import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

GROUP = 6
WAIT_BOUND = GROUP  # a request is taken within six cycles of its rise


class Bench:
    """Drives the guards' side of the lookups by the contract: a request and
    its identifier are held until the acknowledge and dropped in the cycle
    after it. Keeps its own copy of the map, by cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.links = int(os.environ["SYW_N_LINKS"])
        self.map = [0] * 256
        self.history = {}
        self.cycle = 0
        self.req = [0] * self.links
        self.pid = [0] * self.links
        self.rise = [None] * self.links
        self.release = [False] * self.links
        self.results = []
        self.waits = []

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 10, unit="ns").start())
        d.rst_n.value = 0
        d.map_write.value = 0
        d.map_addr.value = 0
        d.map_wdata.value = 0
        d.lk_req.value = 0
        d.lk_pid.value = 0
        for _ in range(3):
            await RisingEdge(d.clk)
        await FallingEdge(d.clk)
        d.rst_n.value = 1
        self.map = [0] * 256
        await RisingEdge(d.clk)

    def request(self, link, pid):
        assert not self.req[link]
        self.req[link] = 1
        self.pid[link] = pid
        self.rise[link] = self.cycle + 1

    async def step(self, write=None, read=None):
        """Finish the current cycle and run the next one with an optional map
        write (addr, data) and window read address. Returns the read data."""
        d = self.dut
        await ReadOnly()
        self.cycle += 1
        ack = int(d.lk_ack.value)
        result = int(d.lk_result.value)
        for link in range(self.links):
            if ack >> link & 1:
                assert self.req[link], f"ack of link {link + 1} without a request"
                taken = self.cycle - 1
                wait = taken - self.rise[link]
                assert 0 <= wait < WAIT_BOUND, f"link {link + 1} taken {wait} cycles after its rise"
                want = self.history[taken][self.pid[link]]
                got = result >> (3 * link) & 7
                assert got == want, f"link {link + 1} pid {self.pid[link]}: {got} expected {want}"
                self.results.append((link, self.pid[link], got))
                self.waits.append(wait)
                self.release[link] = True
        await FallingEdge(d.clk)
        for link in range(self.links):
            if self.release[link] and not ack >> link & 1:
                self.req[link] = 0
                self.release[link] = False
        self.history[self.cycle] = list(self.map)
        d.lk_req.value = sum(r << link for link, r in enumerate(self.req))
        d.lk_pid.value = sum(p << (8 * link) for link, p in enumerate(self.pid))
        d.map_write.value = int(write is not None)
        data = None
        if write is not None:
            d.map_addr.value, d.map_wdata.value = write
        elif read is not None:
            d.map_addr.value = read
        if read is not None or write is not None:
            await ReadOnly()
            data = int(d.map_rdata.value)
        if write is not None:
            self.map[write[0]] = write[1]
        await RisingEdge(d.clk)
        return data

    def pending(self):
        return any(self.req)

    async def fill_map(self, rng):
        for addr in range(256):
            await self.step(write=(addr, rng.randrange(8)))

    async def settle(self):
        while self.pending():
            await self.step()


@cocotb.test()
async def map_window(dut):
    b = Bench(dut)
    await b.start()
    for addr in range(256):
        assert await b.step(read=addr) == 0, f"entry {addr} not cleared by reset"
    rng = random.Random(5)
    await b.fill_map(rng)
    for addr in rng.sample(range(256), 256):
        assert await b.step(read=addr) == b.map[addr], f"entry {addr}"
    # the window read shows the entry before a write in the same cycle
    data = await b.step(write=(17, b.map[17] ^ 5))
    assert data == b.history[b.cycle][17]
    dut._log.info("map: 256 entries clear after reset, written and read back")


@cocotb.test()
async def group_contends(dut):
    """Every link of every group raises its request in one cycle."""
    b = Bench(dut)
    await b.start()
    rng = random.Random(7)
    await b.fill_map(rng)
    for link in range(b.links):
        b.request(link, rng.randrange(256))
    await b.settle()
    assert sorted(r[0] for r in b.results) == list(range(b.links))
    groups = [min(GROUP, b.links - first) for first in range(0, b.links, GROUP)]
    assert max(b.waits) == max(groups) - 1, f"longest wait {max(b.waits)}"
    dut._log.info("%d links at once: every result matches, longest wait %d cycles", b.links, max(b.waits))


@cocotb.test()
async def take_at_map_write(dut):
    b = Bench(dut)
    await b.start()
    await b.step(write=(40, 0b101))
    await b.step(write=(41, 0b110))
    # the request rises in the cycle of the write to its entry
    b.request(0, 40)
    await b.step(write=(40, 0b111))
    await b.settle()
    assert b.results[-1] == (0, 40, 0b101), b.results[-1]
    b.request(0, 40)
    await b.settle()
    assert b.results[-1] == (0, 40, 0b111), b.results[-1]
    dut._log.info("take in the cycle of a map write reads the old entry")


@cocotb.test()
async def random_lookups(dut):
    b = Bench(dut)
    await b.start()
    rng = random.Random(11)
    await b.fill_map(rng)
    for _ in range(4000):
        for link in range(b.links):
            if not b.req[link] and rng.random() < 0.3:
                b.request(link, rng.choice([rng.randrange(256), 3, 200]))
        write = (rng.choice([3, 200, rng.randrange(256)]), rng.randrange(8)) if rng.random() < 0.2 else None
        await b.step(write=write)
    await b.settle()
    assert len(b.results) > 1000
    dut._log.info("random: %d lookups, longest wait %d cycles", len(b.results), max(b.waits))
