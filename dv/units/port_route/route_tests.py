import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

N_LINKS = 24
N_PORTS = N_LINKS + 2
AW = 8
SW = 2
ALL = (1 << N_PORTS) - 1
LK_OK, LK_UNMAPPED, LK_DENIED, LK_NO_MEMBER = range(4)


def copy_of(source):
    return source // 8 if source < N_LINKS else 3


def expected(entry, allowed, running):
    """(status, mask, delete, multi) of a lookup from the routing rules."""
    mask, delete, multi, valid = entry
    if not valid or mask == 0:
        return (LK_UNMAPPED,)
    if mask & ~allowed:
        return (LK_DENIED,)
    if multi or bin(mask).count("1") == 1:
        return (LK_OK, mask, delete, multi)
    members = mask & running
    if members == 0:
        return (LK_NO_MEMBER,)
    return (LK_OK, members, delete, multi)


def entry_word(entry):
    mask, delete, multi, valid = entry
    return mask | (delete << N_PORTS) | (multi << (N_PORTS + 1)) | (valid << (N_PORTS + 2))


class RouteEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.table = {a: (0, 0, 0, 0) for a in range(32, 256)}
        self.allowed = [ALL] * N_PORTS
        self.running = ALL
        self.pending = [[] for _ in range(N_PORTS)]  # addresses waiting per source
        self.in_flight = {}  # cycle -> list of (source, expected)
        self.accepts = []  # (cycle, source)
        self.table_op = None  # (write, address, data)
        self.table_done = []
        self.errors = []
        self.responses = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.lookup_valid.value = 0
        dut.lookup_addr.value = 0
        dut.tbl_req.value = 0
        dut.tbl_write.value = 0
        dut.tbl_addr.value = 0
        dut.tbl_wdata.value = 0
        self.drive_config()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_config(self):
        word = 0
        for source, allowed in enumerate(self.allowed):
            word |= allowed << (N_PORTS * source)
        self.dut.cfg_allowed.value = word
        self.dut.port_running.value = self.running

    def lookup_expectation(self, source, address):
        return expected(self.table[address], self.allowed[source], self.running)

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.drive_config()
        valid = 0
        addr = 0
        for source in range(N_PORTS):
            if self.pending[source]:
                valid |= 1 << source
                addr |= self.pending[source][0] << (AW * source)
        dut.lookup_valid.value = valid
        dut.lookup_addr.value = addr
        if self.table_op:
            write, address, data = self.table_op
            dut.tbl_req.value = 1
            dut.tbl_write.value = write
            dut.tbl_addr.value = address
            dut.tbl_wdata.value = data
        else:
            dut.tbl_req.value = 0
        await Timer(1, unit="ns")

        ready = int(dut.lookup_ready.value)
        resp_valid = int(dut.resp_valid.value)
        resp_mask = int(dut.resp_mask.value)
        resp_delete = int(dut.resp_delete.value)
        resp_multi = int(dut.resp_multi.value)
        resp_status = int(dut.resp_status.value)

        # responses due now
        due = dict(self.in_flight.pop(self.cycle, []))
        for source in range(N_PORTS):
            seen = (resp_valid >> source) & 1
            if source in due:
                want = due[source]
                if not seen:
                    self.errors.append(f"cycle {self.cycle}: no response for source {source + 1}")
                    continue
                status = (resp_status >> (SW * source)) & 3
                got = (status,)
                if status == LK_OK:
                    got = (status, (resp_mask >> (N_PORTS * source)) & ALL, (resp_delete >> source) & 1,
                           (resp_multi >> source) & 1)
                options = want if isinstance(want, list) else [want]
                if got not in options:
                    self.errors.append(f"cycle {self.cycle}: source {source + 1} got {got}, expected {options}")
                self.responses += 1
            elif seen:
                self.errors.append(f"cycle {self.cycle}: unexpected response for source {source + 1}")

        # lookups taken now
        for source in range(N_PORTS):
            if (ready >> source) & 1:
                if not self.pending[source]:
                    self.errors.append(f"cycle {self.cycle}: ready without a lookup on source {source + 1}")
                    continue
                address = self.pending[source].pop(0)
                want = self.lookup_expectation(source, address)
                if self.table_op and self.table_op[0] and self.table_op[1] == address:
                    self.errors.append(f"cycle {self.cycle}: lookup taken in a table write cycle")
                self.in_flight.setdefault(self.cycle + 2, []).append((source, want))
                self.accepts.append((self.cycle, source))

        if self.table_op and int(dut.tbl_ack.value):
            write, address, data = self.table_op
            self.table_done.append((self.cycle, write, address, int(dut.tbl_rdata.value)))
            if write:
                self.table[address] = (data & ALL, (data >> N_PORTS) & 1, (data >> (N_PORTS + 1)) & 1,
                                       (data >> (N_PORTS + 2)) & 1)
            self.table_op = None
        self.cycle += 1

    async def table_access(self, write, address, data=0):
        self.table_op = (write, address, data)
        start = self.cycle
        while self.table_op:
            await self.step()
            assert self.cycle - start < 50, "table access not acknowledged"
        return self.table_done[-1]

    async def drain(self):
        for _ in range(200):
            if not any(self.pending) and not self.in_flight:
                break
            await self.step()
        await self.step()
        assert not any(self.pending), "lookups left waiting"
        assert not self.errors, "\n".join(self.errors[:10])


def random_entry(rng):
    mask = rng.choice([0, 1 << rng.randrange(N_PORTS), rng.randrange(1 << N_PORTS),
                       (1 << rng.randrange(N_PORTS)) | (1 << rng.randrange(N_PORTS))])
    return (mask, rng.randrange(2), int(rng.random() < 0.3), int(rng.random() < 0.9))


@cocotb.test()
async def table_window(dut):
    """Writes acknowledged in their cycle, reads one cycle later with the entry."""
    env = RouteEnv(dut, 1)
    await env.start()
    rng = random.Random(2)
    entries = {a: random_entry(rng) for a in rng.sample(range(32, 256), 80)}
    for address, entry in entries.items():
        start = env.cycle
        done = await env.table_access(1, address, entry_word(entry))
        assert done[0] == start, "write acknowledged late"
    for address in range(32, 256):
        start = env.cycle
        done = await env.table_access(0, address)
        assert done[0] == start + 1, f"read acknowledged in cycle {done[0] - start}"
        want = entries.get(address, (0, 0, 0, 0))
        if want[3]:
            assert done[3] == entry_word(want), f"entry {address}: read {done[3]:#x}, wrote {entry_word(want):#x}"
        else:
            assert (done[3] >> (N_PORTS + 2)) & 1 == 0, f"entry {address} reads valid after reset"


@cocotb.test()
async def random_lookups(dut):
    """Every source, random table, masks and running ports, table traffic mixed in."""
    env = RouteEnv(dut, 3)
    await env.start()
    rng = random.Random(4)
    for address in range(32, 256):
        entry = random_entry(rng)
        await env.table_access(1, address, entry_word(entry))
    for trial in range(4):
        env.allowed = [rng.choice([ALL, rng.randrange(1 << N_PORTS)]) for _ in range(N_PORTS)]
        env.running = rng.randrange(1 << N_PORTS)
        for _ in range(600):
            for source in range(N_PORTS):
                if not env.pending[source] and rng.random() < 0.4:
                    env.pending[source].append(rng.randrange(32, 256))
            if rng.random() < 0.05 and not env.table_op:
                env.table_op = (0, rng.randrange(32, 256), 0)
            await env.step()
        await env.drain()
    per_copy = [0] * 4
    for _, source in env.accepts:
        per_copy[copy_of(source)] += 1
    dut._log.info("%d lookups checked, per copy %s", env.responses, per_copy)
    assert env.responses > 5000


@cocotb.test()
async def arbitration(dut):
    """All sources of each copy waiting at once: one lookup per copy per cycle, round-robin."""
    env = RouteEnv(dut, 5)
    await env.start()
    await env.table_access(1, 77, entry_word((0b10, 0, 0, 1)))
    cycles = 160
    for source in range(N_PORTS):
        env.pending[source] = [77] * 1000
    start = env.cycle
    for _ in range(cycles):
        await env.step()
    for source in range(N_PORTS):
        env.pending[source] = env.pending[source][:1]
    await env.drain()
    window = [(c, s) for c, s in env.accepts if start <= c < start + cycles]
    for copy in range(4):
        members = [s for s in range(N_PORTS) if copy_of(s) == copy]
        order = [s for _, s in window if copy_of(s) == copy]
        assert len(order) == cycles, f"copy {copy}: {len(order)} lookups in {cycles} cycles"
        counts = {s + 1: order.count(s) for s in members}
        dut._log.info("copy %d: lookups per source %s", copy, counts)
        assert max(counts.values()) - min(counts.values()) <= 1
        # every source is served once in each round of len(members) lookups
        for first in range(0, cycles - len(members), len(members)):
            assert sorted(order[first:first + len(members)]) == members, order[first:first + len(members)]


@cocotb.test()
async def write_meets_lookup(dut):
    """A lookup of an entry written in the same or the next cycle sees old or new whole."""
    env = RouteEnv(dut, 6)
    await env.start()
    old = (0b0000110, 1, 0, 1)
    new = (0b1000000, 0, 1, 1)
    for offset in (0, 1, 2):
        for source in (0, 9, 20, 24, 25):
            await env.table_access(1, 90, entry_word(old))
            env.pending[source] = [90]
            both = [env.lookup_expectation(source, 90), expected(new, env.allowed[source], env.running)]
            for _ in range(offset):
                await env.step()
            env.table_op = (1, 90, entry_word(new))
            # either entry is acceptable
            env.lookup_expectation = lambda s, a, both=both: both
            while env.table_op:
                await env.step()
            await env.drain()
            env.lookup_expectation = RouteEnv.lookup_expectation.__get__(env)
    dut._log.info("%d lookups met a write of their entry", env.responses)
