import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from port_env import TABLE_INPUTS
from sywmodel.ecc import code_width, encode, flip_set, routing_copies, routing_copy, routing_data_bits, status_of

AW = 8
SW = 3
FW = 2
ENTRIES = 224
FIRST = 32
LAST = FIRST + ENTRIES - 1
LK_OK, LK_UNMAPPED, LK_DENIED, LK_NO_MEMBER, LK_TABLE = range(5)
FOUND_USE, FOUND_WINDOW, FOUND_SCRUB = range(3)
CLEAN, CORRECTED, UNCORRECTABLE = "ok", "corrected", "uncorrectable"


class Size:
    """Widths of the unit, from the width of its lookup ports."""

    def __init__(self, dut):
        self.n_ports = len(dut.lookup_valid)
        self.n_links = self.n_ports - 2
        self.all = (1 << self.n_ports) - 1
        self.data_w = routing_data_bits(self.n_links)
        self.code_w = code_width(self.data_w)
        self.copies = routing_copies(self.n_links)

    def copy_of(self, source):
        return routing_copy(source + 1, self.n_links)

    def sources(self, copy):
        return [s for s in range(self.n_ports) if self.copy_of(s) == copy]

    def outcome(self, bit_a, bit_b, double):
        """What a decode finds in a word stored with these flips."""
        return status_of(flip_set([bit_a] + ([bit_b] if double else []), self.code_w))

    def entry_word(self, entry):
        mask, delete, multi, valid = entry
        n = self.n_ports
        return mask | (delete << n) | (multi << (n + 1)) | (valid << (n + 2))

    def entry_of(self, word):
        n = self.n_ports
        return (word & self.all, (word >> n) & 1, (word >> (n + 1)) & 1, (word >> (n + 2)) & 1)

    def random_entry(self, rng):
        n = self.n_ports
        mask = rng.choice([0, 1 << rng.randrange(n), rng.randrange(1 << n),
                           (1 << rng.randrange(n)) | (1 << rng.randrange(n))])
        return (mask, rng.randrange(2), int(rng.random() < 0.3), int(rng.random() < 0.9))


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


class RouteEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.size = Size(dut)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.table = {a: (0, 0, 0, 0) for a in range(FIRST, LAST + 1)}
        self.bad = {c: {} for c in range(4)}  # copy -> address -> CORRECTED or UNCORRECTABLE
        self.allowed = [self.size.all] * self.size.n_ports
        self.running = self.size.all
        self.pending = [[] for _ in range(self.size.n_ports)]  # addresses waiting per source
        self.in_flight = {}  # cycle -> list of (source, expected)
        self.accepts = []  # (cycle, source)
        self.table_op = None  # (write, address, data, injection (copy, bit_a, bit_b, double) or None)
        self.read_issued = None
        self.table_done = []  # (cycle, write, address, rdata, err)
        self.errors = []
        self.responses = 0
        self.ready = False
        self.ready_cycle = None
        self.ecc_due = []  # (cycle, copy, kind, address, found)
        self.ecc_seen = []
        self.scrub_steps = 0
        self.scrub = None  # running step of the scrub model
        self.scrub_position = (0, 0)
        self.scrub_log = []  # (copy, address, read cycle, result)
        self.wrap_due = set()
        self.wraps = []
        self.inject_taken = []

    async def start(self, wait_ready=True):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        await self.reset(wait_ready)

    async def reset(self, wait_ready=True):
        dut = self.dut
        dut.rst_n.value = 0
        dut.lookup_valid.value = 0
        dut.lookup_addr.value = 0
        for name in TABLE_INPUTS:
            getattr(dut, name).value = 0
        self.drive_config()
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        # the first cycle out of reset (cycle 0) passes without a step
        self.cycle = 1
        self.ready = False
        self.ready_cycle = None
        self.table = {a: (0, 0, 0, 0) for a in range(FIRST, LAST + 1)}
        self.bad = {c: {} for c in range(4)}
        self.in_flight = {}
        self.ecc_due = []
        self.read_issued = None
        self.scrub = None
        self.scrub_steps = 0
        self.scrub_position = (0, 0)
        self.wrap_due = set()
        if wait_ready:
            while not self.ready:
                await self.step()

    def drive_config(self):
        word = 0
        for source, allowed in enumerate(self.allowed):
            word |= allowed << (self.size.n_ports * source)
        self.dut.cfg_allowed.value = word
        self.dut.port_running.value = self.running

    def lookup_expectation(self, source, address):
        return expected(self.table[address], self.allowed[source], self.running)

    def copy_free(self, copy, ready, window_access):
        return not window_access and not any((ready >> s) & 1 for s in self.size.sources(copy))

    async def step(self):
        dut = self.dut
        size = self.size
        n = size.n_ports
        await FallingEdge(dut.clk)
        self.drive_config()
        valid = 0
        addr = 0
        for source in range(n):
            if self.pending[source]:
                valid |= 1 << source
                addr |= self.pending[source][0] << (AW * source)
        dut.lookup_valid.value = valid
        dut.lookup_addr.value = addr
        injection = None
        if self.table_op:
            write, address, data, injection = self.table_op
            dut.tbl_req.value = 1
            dut.tbl_write.value = write
            dut.tbl_addr.value = address
            dut.tbl_wdata.value = data
        else:
            dut.tbl_req.value = 0
        dut.inj_arm.value = int(injection is not None)
        if injection:
            copy, bit_a, bit_b, double = injection
            dut.inj_copy.value = copy
            dut.inj_bit_a.value = bit_a
            dut.inj_bit_b.value = bit_b
            dut.inj_double.value = int(double)
        step_now = self.scrub_steps > 0 and self.scrub is None and self.ready
        dut.scrub_step.value = int(step_now)
        await Timer(1, unit="ns")

        ready = int(dut.lookup_ready.value)
        resp_valid = int(dut.resp_valid.value)
        resp_mask = int(dut.resp_mask.value)
        resp_delete = int(dut.resp_delete.value)
        resp_multi = int(dut.resp_multi.value)
        resp_status = int(dut.resp_status.value)
        ack = int(dut.tbl_ack.value)
        err = int(dut.tbl_err.value)
        tbl_ready = int(dut.tbl_ready.value)
        taken = int(dut.inj_taken.value)
        busy = int(dut.scrub_busy.value)
        wrap = int(dut.scrub_wrap.value)
        ecc = [int(getattr(dut, name).value) for name in
               ("ecc_corrected", "ecc_uncorrectable", "ecc_index", "ecc_found")]

        # sweep
        if self.ready and not tbl_ready:
            self.errors.append(f"cycle {self.cycle}: tbl_ready fell")
        if tbl_ready and not self.ready:
            self.ready_cycle = self.cycle
        self.ready = bool(tbl_ready)

        # responses due now
        due = dict(self.in_flight.pop(self.cycle, []))
        for source in range(n):
            seen = (resp_valid >> source) & 1
            if source in due:
                want = due[source]
                if not seen:
                    self.errors.append(f"cycle {self.cycle}: no response for source {source + 1}")
                    continue
                status = (resp_status >> (SW * source)) & 7
                got = (status,)
                if status == LK_OK:
                    got = (status, (resp_mask >> (n * source)) & size.all, (resp_delete >> source) & 1,
                           (resp_multi >> source) & 1)
                elif any(len(option) == 2 for option in (want if isinstance(want, list) else [want])):
                    got = (status, (resp_mask >> (n * source)) & size.all)
                options = want if isinstance(want, list) else [want]
                if got not in options:
                    self.errors.append(f"cycle {self.cycle}: source {source + 1} got {got}, expected {options}")
                self.responses += 1
            elif seen:
                self.errors.append(f"cycle {self.cycle}: unexpected response for source {source + 1}")

        # lookups taken now
        for source in range(n):
            if (ready >> source) & 1:
                if not self.pending[source]:
                    self.errors.append(f"cycle {self.cycle}: ready without a lookup on source {source + 1}")
                    continue
                address = self.pending[source].pop(0)
                copy = size.copy_of(source)
                # no read before the sweep, and no use of a bad entry: mask 0
                if not self.ready:
                    want = (LK_UNMAPPED, 0)
                elif self.bad[copy].get(address) == UNCORRECTABLE:
                    want = (LK_TABLE, 0)
                else:
                    want = self.lookup_expectation(source, address)
                if self.ready and address in self.bad[copy]:
                    self.ecc_due.append((self.cycle + 2, copy, self.bad[copy][address], address, FOUND_USE))
                if self.table_op and self.table_op[0] and ack:
                    self.errors.append(f"cycle {self.cycle}: lookup taken in a table write cycle")
                self.in_flight.setdefault(self.cycle + 2, []).append((source, want))
                self.accepts.append((self.cycle, source))

        # window
        write_now = None
        read_now = False
        want_ack = 0
        if self.table_op:
            write, address, data, injection = self.table_op
            if write:
                want_ack = int(self.ready)
            elif self.read_issued is not None:
                want_ack = 1
            elif self.ready:
                read_now = True
                self.read_issued = self.cycle
        if ack != want_ack:
            self.errors.append(f"cycle {self.cycle}: tbl_ack {ack}, expected {want_ack}")
        want_taken = int(bool(want_ack and self.table_op[0] and self.table_op[3] is not None))
        if taken != want_taken:
            self.errors.append(f"cycle {self.cycle}: inj_taken {taken}, expected {want_taken}")
        if taken:
            self.inject_taken.append(self.cycle)
        want_err = 0
        if want_ack and not self.table_op[0]:
            address = self.table_op[1]
            if self.bad[3].get(address) == UNCORRECTABLE:
                want_err, want_rdata = 1, 0
            else:
                want_rdata = size.entry_word(self.table[address])
            if address in self.bad[3]:
                self.ecc_due.append((self.cycle + 1, 3, self.bad[3][address], address, FOUND_WINDOW))
            rdata = int(dut.tbl_rdata.value)
            if rdata != want_rdata:
                self.errors.append(f"cycle {self.cycle}: entry {address} read {rdata:#x}, expected {want_rdata:#x}")
        if err != want_err:
            self.errors.append(f"cycle {self.cycle}: tbl_err {err}, expected {want_err}")
        if want_ack and self.table_op[0]:
            write_now = self.table_op[1]

        # scrubber
        if busy != int(self.scrub is not None):
            self.errors.append(f"cycle {self.cycle}: scrub_busy {busy}, expected {int(self.scrub is not None)}")
        if wrap != int(self.cycle in self.wrap_due):
            self.errors.append(f"cycle {self.cycle}: scrub_wrap {wrap}, expected {int(self.cycle in self.wrap_due)}")
        if wrap:
            self.wraps.append(self.cycle)
        self.scrub_model(ready, write_now is not None or read_now, write_now)
        if step_now:
            copy, index = self.scrub_position
            self.scrub = dict(copy=copy, address=FIRST + index, phase="read", read=None)
            self.scrub_steps -= 1

        # window results enter the model
        if want_ack:
            write, address, data, injection = self.table_op
            self.table_done.append((self.cycle, write, address, int(dut.tbl_rdata.value), err))
            if write:
                self.table[address] = size.entry_of(data)
                for copy in range(4):
                    self.bad[copy].pop(address, None)
                if injection and injection[0] in size.copies:
                    outcome = size.outcome(*injection[1:])
                    if outcome != CLEAN:
                        self.bad[injection[0]][address] = outcome
            self.table_op = None
            self.read_issued = None

        # errors found
        seen = []
        for copy in range(4):
            corrected = (ecc[0] >> copy) & 1
            uncorrectable = (ecc[1] >> copy) & 1
            if corrected or uncorrectable:
                kind = UNCORRECTABLE if uncorrectable else CORRECTED
                if corrected and uncorrectable:
                    kind = "both"
                seen.append((self.cycle, copy, kind, (ecc[2] >> (AW * copy)) & 0xFF, (ecc[3] >> (FW * copy)) & 3))
        want = sorted(e for e in self.ecc_due if e[0] == self.cycle)
        self.ecc_due = [e for e in self.ecc_due if e[0] != self.cycle]
        if sorted(seen) != want:
            self.errors.append(f"cycle {self.cycle}: errors reported {sorted(seen)}, expected {want}")
        self.ecc_seen.extend(seen)
        self.cycle += 1

    def scrub_model(self, ready, window_access, write_now):
        """One cycle of the running scrub step: read in the first free cycle of
        its copy, decode in the next, write back a corrected word in a later
        free cycle unless a window write to the entry came first."""
        step = self.scrub
        if step is None:
            return
        copy, address = step["copy"], step["address"]
        free = self.copy_free(copy, ready, window_access)
        result = None
        if step["phase"] == "read":
            if free:
                step["phase"] = "decode"
                step["read"] = self.cycle
        elif step["phase"] == "decode":
            found = self.bad[copy].get(address)
            if found:
                self.ecc_due.append((self.cycle + 1, copy, found, address, FOUND_SCRUB))
            if found != CORRECTED:
                result = found or CLEAN
            elif write_now == address:
                result = "dropped"
            else:
                step["phase"] = "write"
        elif write_now == address:
            result = "dropped"
        elif free:
            result = "repaired"
            self.bad[copy].pop(address, None)
        if result:
            self.scrub_log.append((copy, address, step["read"], result))
            self.scrub = None
            index = address - FIRST
            if index == ENTRIES - 1:
                copies = self.size.copies
                following = copies[(copies.index(copy) + 1) % len(copies)]
                if copy == 3:
                    self.wrap_due.add(self.cycle + 1)
                self.scrub_position = (following, 0)
            else:
                self.scrub_position = (copy, index + 1)

    async def table_access(self, write, address, data=0, injection=None):
        self.table_op = (write, address, data, injection)
        start = self.cycle
        while self.table_op:
            await self.step()
            assert self.cycle - start < 400, "table access not acknowledged"
        return self.table_done[-1]

    async def drain(self):
        for _ in range(400):
            if not any(self.pending) and not self.in_flight and not self.ecc_due and self.scrub is None \
                    and not self.scrub_steps:
                break
            await self.step()
        await self.step()
        assert not any(self.pending), "lookups left waiting"
        assert self.scrub is None and not self.scrub_steps, "scrub step not finished"
        self.check()

    def check(self):
        assert not self.errors, "\n".join(self.errors[:10])


def stored_word(dut, copy, index):
    """Code word held by one RAM copy, read through the model's hierarchy."""
    return int(dut.g_copy[copy].g_used.u_table.g_model.storage_reg[index].value)


@cocotb.test()
async def table_window(dut):
    """Coded entries through the window: writes acknowledged in their cycle,
    reads one cycle later, and every copy holding the entry's code word."""
    env = RouteEnv(dut, 1)
    await env.start()
    size = env.size
    rng = random.Random(2)
    entries = {a: size.random_entry(rng) for a in rng.sample(range(FIRST, LAST + 1), 80)}
    for address, entry in entries.items():
        start = env.cycle
        done = await env.table_access(1, address, size.entry_word(entry))
        assert done[0] == start, "write acknowledged late"
    for address in range(FIRST, LAST + 1):
        start = env.cycle
        done = await env.table_access(0, address)
        assert done[0] == start + 1, f"read acknowledged in cycle {done[0] - start}"
    await env.drain()
    for copy in size.copies:
        for address in range(FIRST, LAST + 1):
            want = encode(size.entry_word(entries.get(address, (0, 0, 0, 0))), size.data_w)
            got = stored_word(dut, copy, address - FIRST)
            assert got == want, f"copy {copy} entry {address}: stored {got:#x}, code word {want:#x}"
    dut._log.info("%d entries checked in %d copies, code word %d bits", ENTRIES, len(size.copies), size.code_w)


@cocotb.test()
async def random_lookups(dut):
    """Every source, random table, masks and running ports, table traffic mixed in."""
    env = RouteEnv(dut, 3)
    await env.start()
    size = env.size
    rng = random.Random(4)
    for address in range(FIRST, LAST + 1):
        await env.table_access(1, address, size.entry_word(size.random_entry(rng)))
    for _ in range(4):
        env.allowed = [rng.choice([size.all, rng.randrange(1 << size.n_ports)]) for _ in range(size.n_ports)]
        env.running = rng.randrange(1 << size.n_ports)
        for _ in range(600):
            for source in range(size.n_ports):
                if not env.pending[source] and rng.random() < 0.4:
                    env.pending[source].append(rng.randrange(FIRST, LAST + 1))
            if rng.random() < 0.05 and not env.table_op:
                env.table_op = (0, rng.randrange(FIRST, LAST + 1), 0, None)
            await env.step()
        await env.drain()
    per_copy = [0] * 4
    for _, source in env.accepts:
        per_copy[size.copy_of(source)] += 1
    dut._log.info("%d lookups checked, per copy %s", env.responses, per_copy)
    assert env.responses > 200 * size.n_ports


@cocotb.test()
async def arbitration(dut):
    """All sources of each copy waiting at once: one lookup per copy per cycle, round-robin."""
    env = RouteEnv(dut, 5)
    await env.start()
    size = env.size
    await env.table_access(1, 77, size.entry_word((0b10, 0, 0, 1)))
    cycles = 160
    for source in range(size.n_ports):
        env.pending[source] = [77] * 1000
    start = env.cycle
    for _ in range(cycles):
        await env.step()
    for source in range(size.n_ports):
        env.pending[source] = env.pending[source][:1]
    await env.drain()
    window = [(c, s) for c, s in env.accepts if start <= c < start + cycles]
    for copy in size.copies:
        members = size.sources(copy)
        order = [s for _, s in window if size.copy_of(s) == copy]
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
    size = env.size
    old = (0b000110, 1, 0, 1)
    new = (0b100000, 0, 1, 1)
    sources = [size.sources(c)[0] for c in size.copies] + [size.n_ports - 1]
    for offset in (0, 1, 2):
        for source in sources:
            await env.table_access(1, 90, size.entry_word(old))
            env.pending[source] = [90]
            both = [env.lookup_expectation(source, 90), expected(new, env.allowed[source], env.running)]
            for _ in range(offset):
                await env.step()
            env.table_op = (1, 90, size.entry_word(new), None)
            # either entry is acceptable
            env.lookup_expectation = lambda s, a, both=both: both
            while env.table_op:
                await env.step()
            await env.drain()
            env.lookup_expectation = RouteEnv.lookup_expectation.__get__(env)
    dut._log.info("%d lookups met a write of their entry", env.responses)


@cocotb.test()
async def sweep(dut):
    """After reset the table is ready after 224 cycles; lookups meanwhile are
    unmapped with the usual timing, and a window write waits for the sweep."""
    env = RouteEnv(dut, 7)
    size = env.size
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for round_number in range(2):
        await env.reset(wait_ready=False)
        rng = random.Random(8 + round_number)
        entry = (1 << rng.randrange(size.n_ports), 0, 0, 1)
        env.table_op = (1, 100, size.entry_word(entry), None)
        while env.cycle < ENTRIES + 40:
            for source in range(size.n_ports):
                if not env.pending[source] and rng.random() < 0.6:
                    env.pending[source].append(rng.choice([100, rng.randrange(FIRST, LAST + 1)]))
            await env.step()
        await env.drain()
        assert env.ready_cycle == ENTRIES, f"tbl_ready in cycle {env.ready_cycle} after reset"
        writes = [d for d in env.table_done if d[1] and d[2] == 100]
        assert writes and writes[-1][0] == ENTRIES, f"window write acknowledged in cycle {writes[-1][0]}"
        early = [c for c, _ in env.accepts if c < ENTRIES]
        assert len(early) > ENTRIES, "too few lookups during the sweep"
        env.accepts = []
        env.table_done = []
        dut._log.info("round %d: %d lookups answered during the sweep", round_number, len(early))
    for copy in size.copies:
        for index in range(ENTRIES):
            want = encode(size.entry_word(env.table[FIRST + index]), size.data_w)
            assert stored_word(dut, copy, index) == want, f"copy {copy} entry {FIRST + index} after the sweep"


INJECTION_BITS = [
    # bit_a, bit_b, double; bit numbers past the word are taken from the top of the range
    (0, 0, False), (5, 0, False), ("check", 0, False), ("parity", 0, False), (63, 0, False),
    ("outside", 0, False), (3, 9, True), (0, "parity", True), ("check", 2, True), (4, 4, True),
    (7, 63, True), ("outside", 60, True),
]


def injection_bits(size, spec):
    def resolve(bit):
        if bit == "check":
            return size.data_w + 1
        if bit == "parity":
            return size.code_w - 1
        if bit == "outside":
            return size.code_w
        return bit

    return resolve(spec[0]), resolve(spec[1]), spec[2]


@cocotb.test()
async def injection(dut):
    """Single and double flips into each copy; lookups from every copy and a
    window read see a clean, corrected or uncorrectable word as predicted."""
    env = RouteEnv(dut, 9)
    await env.start()
    size = env.size
    rng = random.Random(10)
    cases = [injection_bits(size, spec) for spec in INJECTION_BITS]
    cases += [(rng.randrange(64), rng.randrange(64), rng.random() < 0.5) for _ in range(12)]
    counts = {CLEAN: 0, CORRECTED: 0, UNCORRECTABLE: 0}
    for copy in range(4):
        for bit_a, bit_b, double in cases:
            address = rng.randrange(FIRST, LAST + 1)
            entry = size.random_entry(rng)
            entry = (entry[0] or 1, entry[1], entry[2], 1)
            start = env.cycle
            done = await env.table_access(1, address, size.entry_word(entry), (copy, bit_a, bit_b, double))
            assert done[0] == start and env.inject_taken[-1] == start, "inj_taken not in the write cycle"
            outcome = size.outcome(bit_a, bit_b, double) if copy in size.copies else CLEAN
            counts[outcome] += 1
            for _ in range(2):
                for reader in size.copies:
                    env.pending[rng.choice(size.sources(reader))].append(address)
                await env.drain()
                await env.table_access(0, address)
            await env.drain()
            found = [e for e in env.ecc_seen if e[3] == address and e[0] > start]
            if outcome == CLEAN:
                assert not found, f"copy {copy} bits {bit_a} {bit_b} {double}: errors {found}"
            else:
                kinds = {e[2] for e in found}
                assert kinds == {outcome} and {e[1] for e in found} == {copy}, found
                assert len(found) == (4 if copy == 3 else 2), found
            # repair by writing the entry again
            await env.table_access(1, address, size.entry_word(entry))
    dut._log.info("injections by outcome: %s, errors reported %d", counts, len(env.ecc_seen))
    assert counts[CORRECTED] and counts[UNCORRECTABLE] and counts[CLEAN]


@cocotb.test()
async def scrub_repair(dut):
    """The scrubber reads copy 0 from its first entry, repairs corrected words
    and leaves uncorrectable ones, with lookups competing for the copy."""
    env = RouteEnv(dut, 11)
    await env.start()
    size = env.size
    rng = random.Random(12)
    plan = {FIRST + 2: (1, 0, False), FIRST + 5: (2, 7, True), FIRST + 9: ("parity", 0, False),
            FIRST + 12: ("check", 0, False), FIRST + 14: (0, 0, True)}
    for address, spec in plan.items():
        bit_a, bit_b, double = injection_bits(size, spec)
        entry = (1 << rng.randrange(size.n_ports), 1, 0, 1)
        await env.table_access(1, address, size.entry_word(entry), (0, bit_a, bit_b, double))
    env.scrub_steps = 20
    sources = size.sources(0)
    while env.scrub_steps or env.scrub:
        for source in sources:
            if not env.pending[source] and rng.random() < 0.3:
                env.pending[source].append(rng.randrange(FIRST, LAST + 1))
        await env.step()
    await env.drain()
    results = {address: result for _, address, _, result in env.scrub_log}
    assert [a for _, a, _, _ in env.scrub_log] == list(range(FIRST, FIRST + 20)), env.scrub_log
    for address, spec in plan.items():
        want = {CLEAN: CLEAN, CORRECTED: "repaired", UNCORRECTABLE: UNCORRECTABLE}[
            size.outcome(*injection_bits(size, spec))]
        assert results[address] == want, f"entry {address}: {results[address]}, expected {want}"
    scrub_found = [e for e in env.ecc_seen if e[4] == FOUND_SCRUB]
    faulty = [a for a, spec in plan.items() if size.outcome(*injection_bits(size, spec)) != CLEAN]
    assert sorted(e[3] for e in scrub_found) == sorted(faulty), scrub_found
    # repaired words read clean, uncorrectable ones stay
    mark = env.cycle
    for address in plan:
        env.pending[sources[0]].append(address)
        await env.drain()
    for address, spec in plan.items():
        after = [e for e in env.ecc_seen if e[3] == address and e[4] == FOUND_USE and e[0] > mark]
        if size.outcome(*injection_bits(size, spec)) == UNCORRECTABLE:
            assert after and after[-1][2] == UNCORRECTABLE, f"entry {address} {after}"
        else:
            assert not after, f"entry {address} still reports {after}"
    dut._log.info("scrub log %s", env.scrub_log[:15])


@cocotb.test()
async def write_back_dropped(dut):
    """A window write to the scrubbed entry at every offset from the scrub read
    to after the write-back: the window's word always stands."""
    env = RouteEnv(dut, 13)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    size = env.size
    hold = 3
    address = FIRST
    results = []
    for offset in range(hold + 3):
        await env.reset()
        old = (0b01, 0, 0, 1)
        new = (0b10, 1, 0, 1)
        await env.table_access(1, address, size.entry_word(old), (0, 2, 0, False))
        source = size.sources(0)[0]
        if offset == 0:
            # the window write takes the cycle the read would have used
            env.scrub_steps = 1
            await env.step()
            env.table_op = (1, address, size.entry_word(new), (0, 4, 0, False))
            await env.step()
        else:
            env.scrub_steps = 1
            while env.scrub is None or env.scrub["phase"] == "read":
                await env.step()
            # the read was in the cycle just stepped; lookups hold off the write-back
            env.pending[source] = [FIRST + 50] * hold
            for _ in range(offset - 1):
                await env.step()
            env.table_op = (1, address, size.entry_word(new), (0, 4, 0, False))
        while env.table_op or env.scrub:
            await env.step()
        await env.drain()
        read_cycle, result = env.scrub_log[-1][2], env.scrub_log[-1][3]
        write_cycle = [d[0] for d in env.table_done if d[1] and d[2] == address][-1]
        results.append((offset, write_cycle - read_cycle, result))
        # the lookup must find the window's entry, not the old one
        env.pending[source].append(address)
        await env.drain()
    dut._log.info("offset, window write after the read, scrub result: %s", results)
    kinds = {r for _, _, r in results}
    assert "dropped" in kinds and "repaired" in kinds, results


@cocotb.test()
async def scrub_wrap(dut):
    """A whole pass: copy 0, then the other copies that exist, and scrub_wrap
    after the last word of copy 3 only."""
    env = RouteEnv(dut, 14)
    await env.start()
    size = env.size
    rng = random.Random(15)
    marked = set()
    for copy in size.copies:
        # a window write writes every copy, so each copy gets its own entries
        for address in (FIRST + copy, FIRST + 10 + rng.randrange(100), LAST - copy):
            await env.table_access(1, address, size.entry_word((1, 0, 0, 1)), (copy, 1, 0, False))
            marked.add((copy, address))
    total = ENTRIES * len(size.copies)
    env.scrub_steps = total + 3
    sources = size.sources(3)
    while env.scrub_steps or env.scrub:
        if not env.pending[sources[0]] and rng.random() < 0.2:
            env.pending[sources[0]].append(rng.randrange(FIRST, LAST + 1))
        await env.step()
    await env.drain()
    order = [(c, a) for c, a, _, _ in env.scrub_log]
    want = [(c, a) for c in size.copies for a in range(FIRST, LAST + 1)] + [(size.copies[0], a)
                                                                             for a in range(FIRST, FIRST + 3)]
    assert order == want, "scrub order differs from copy 0, the other copies, copy 3"
    assert len(env.wraps) == 1, env.wraps
    scrub_found = sorted((e[1], e[3]) for e in env.ecc_seen if e[4] == FOUND_SCRUB)
    assert scrub_found == sorted(marked), scrub_found
    dut._log.info("pass of %d steps at %d links, wrap in cycle %d", total, size.n_links, env.wraps[0])
