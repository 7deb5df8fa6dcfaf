import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotb.utils import get_sim_time

from slot_bench import ZEROED_INPUTS
from sywmodel.ecc import code_width, decode, encode, flip_set

PERIOD = 10
STEPS = PERIOD * 1000
LEAD = 3
SWEEP = 64
ROWS = 64
DTS = 1024
CTS = 4
FRAC = 256

MASK, PROTO = 0, 1
USE, WINDOW, SCRUB = 0, 1, 2
OK, FIXED, BAD = "ok", "corrected", "uncorrectable"


class Tables:
    """Both banks as stored code words, and what each access must report."""

    def __init__(self, n_links):
        self.n = n_links
        self.width = [n_links + 1, 3]
        self.code = [[[0, 0] for _ in range(ROWS)] for _ in range(2)]

    def field_of(self, row_value, field):
        return row_value >> (0 if field == MASK else self.n + 1) & ((1 << self.width[field]) - 1)

    def row_of(self, mask, proto):
        return mask | proto << (self.n + 1)

    def write(self, bank, row, field, data, flips=()):
        word = encode(data, self.width[field])
        for bit in flip_set(flips, code_width(self.width[field])):
            word ^= 1 << bit
        self.code[bank][row][field] = word

    def read(self, bank, row, field):
        """(data, status) of a stored word, data zero when uncorrectable."""
        status, data = decode(self.code[bank][row][field], self.width[field])
        return (0 if data is None else data), status

    def use(self, bank, row):
        """Published row and the one event of a row use, or None."""
        mask, mask_status = self.read(bank, row, MASK)
        proto, proto_status = self.read(bank, row, PROTO)
        statuses = [mask_status, proto_status]
        value = 0 if BAD in statuses else self.row_of(mask, proto)
        for kind in (BAD, FIXED):
            if kind in statuses:
                return value, (bank, kind, row, statuses.index(kind), USE)
        return value, None

    def scrub(self, bank, row, field):
        data, status = self.read(bank, row, field)
        if status == FIXED:
            self.code[bank][row][field] = encode(data, self.width[field])
        return status


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.n = len(dut.sch_wdata) - 4
        self.tables = Tables(self.n)
        self.events = []
        self.published = []
        self.taken = []
        self.active = 0

    def cycle(self):
        return int(get_sim_time(unit="step")) // STEPS

    async def goto(self, n):
        """Move into cycle n, after its rising edge, where its inputs are driven."""
        now = int(get_sim_time(unit="step"))
        target = n * STEPS + STEPS // 5
        assert target >= now, f"cycle {n} is already past"
        if target > now:
            await Timer(target - now, unit="step")

    def sig(self, name):
        return int(getattr(self.dut, name).value)

    async def start(self, wait_ready=True):
        d = self.dut
        now = int(get_sim_time(unit="step"))
        await Timer(STEPS - now % STEPS + STEPS, unit="step")
        cocotb.start_soon(Clock(d.clk, PERIOD, unit="ns", impl="gpi").start())
        for name in ZEROED_INPUTS:
            getattr(d, name).value = 0
        d.sch_wmask.value = 0
        d.cfg_master.value = 0
        d.cfg_dts.value = DTS * FRAC
        d.cfg_cts.value = CTS
        d.cfg_k.value = 2
        d.cfg_tol.value = 16
        d.rst_n.value = 0
        await self.goto(self.cycle() + 4)
        d.rst_n.value = 1
        self.release = self.cycle()
        cocotb.start_soon(self._monitor())
        if wait_ready:
            await self.goto(self.release + SWEEP - 1)
            assert self.sig("sch_ready") == 0, "tables ready before the sweep is over"
            await self.goto(self.release + SWEEP)
            assert self.sig("sch_ready") == 1, "tables ready after 64 cycles of sweep"

    async def _monitor(self):
        d = self.dut
        while True:
            await FallingEdge(d.clk)
            await ReadOnly()
            n = self.cycle()
            corrected = int(d.ecc_corrected.value)
            bad = int(d.ecc_uncorrectable.value)
            rows = int(d.ecc_row.value)
            fields = int(d.ecc_field.value)
            found = int(d.ecc_found.value)
            for b in range(2):
                if corrected >> b & 1 or bad >> b & 1:
                    assert not (corrected >> b & 1 and bad >> b & 1), f"two kinds at {n}"
                    kind = BAD if bad >> b & 1 else FIXED
                    self.events.append((n, (b, kind, rows >> 6 * b & 63, fields >> b & 1,
                                            found >> 2 * b & 3)))
            if int(d.slot_start.value):
                self.published.append((n, int(d.slot_index.value), int(d.row_cur.value),
                                       int(d.epoch_start.value)))
            if int(d.inj_taken.value):
                self.taken.append(n)

    def mask_bits(self, field):
        if field == MASK:
            return (1 << (self.n + 1)) - 1
        return 7 << (self.n + 1)

    def place(self, field, data):
        return data << (0 if field == MASK else self.n + 1)

    async def write(self, row, field, data, flips=None, cycle=None):
        """Window write of one field of the shadow bank, with an armed error."""
        d = self.dut
        n = self.cycle() if cycle is None else cycle
        await self.goto(n)
        data &= (1 << self.tables.width[field]) - 1
        d.sch_row.value = row
        d.sch_wdata.value = self.place(field, data)
        d.sch_wmask.value = self.mask_bits(field)
        d.sch_write.value = 1
        if flips is not None:
            d.inj_arm.value = 1
            d.inj_bit_a.value = flips[0]
            d.inj_bit_b.value = flips[-1]
            d.inj_double.value = int(len(flips) > 1)
        await self.goto(n + 1)
        d.sch_write.value = 0
        d.inj_arm.value = 0
        d.inj_double.value = 0
        d.sch_wmask.value = 0
        if flips is not None:
            assert self.taken and self.taken[-1] == n, f"inj_taken with the write in cycle {n}"
        if int(d.sch_ready.value):
            self.tables.write(1 - self.active, row, field, data, flips or [])
        return n

    async def read(self, row, field, cycle=None):
        """Window read of one field; (data, err, cycle of the read)."""
        d = self.dut
        n = self.cycle() if cycle is None else cycle
        await self.goto(n)
        d.sch_row.value = row
        d.sch_wmask.value = self.mask_bits(field)
        d.sch_read.value = 1
        await self.goto(n + 1)
        d.sch_read.value = 0
        d.sch_wmask.value = 0
        await FallingEdge(d.clk)
        await ReadOnly()
        value = self.tables.field_of(int(d.sch_rdata.value), field)
        err = int(d.sch_err.value)
        await self.goto(n + 2)
        return value, err, n

    async def expect_read(self, row, field, label):
        """Read a field and compare data, error flag and event with the model."""
        bank = 1 - self.active
        data, status = self.tables.read(bank, row, field)
        value, err, n = await self.read(row, field)
        assert err == int(status == BAD), f"{label}: sch_err {err}, model {status}"
        assert value == data, f"{label}: read {value:#x}, model {data:#x}"
        seen = self.events_at(n + 1)
        want = [] if status == OK else [(bank, status, row, field, WINDOW)]
        assert seen == want, f"{label}: events {seen}, want {want}"
        return status

    def events_at(self, first, last=None):
        last = first if last is None else last
        return [e for c, e in self.events if first <= c <= last]

    async def swap(self, epoch_cycle):
        """Request a swap and wait for the internal epoch start at epoch_cycle."""
        d = self.dut
        await self.goto(self.cycle())
        d.swap_req.value = 1
        await self.goto(self.cycle() + 1)
        d.swap_req.value = 0
        await self.goto(epoch_cycle + 1)
        assert self.sig("swap_pending") == 0 and self.sig("active_bank") == 1 - self.active
        self.active = 1 - self.active

    async def step(self):
        """One scrub step; (cycle of the step, cycle busy fell, wrap seen)."""
        d = self.dut
        await self.goto(self.cycle())
        while self.sig("scrub_busy"):
            await self.goto(self.cycle() + 1)
        n = self.cycle()
        d.scrub_step.value = 1
        await self.goto(n + 1)
        d.scrub_step.value = 0
        assert self.sig("scrub_busy") == 1, "busy after the step"
        while self.sig("scrub_busy"):
            assert self.cycle() < n + 40, "scrub step does not finish"
            await self.goto(self.cycle() + 1)
        return n, self.cycle(), self.sig("scrub_wrap")

    async def scrub_pass(self, first=0, words=2 * ROWS * 2):
        """Scrub `words` words in order from word `first` and check each event
        with the model."""
        wraps = []
        for index in range(first, first + words):
            bank, row, field = index >> 7, index >> 1 & 63, index & 1
            status = self.tables.scrub(bank, row, field)
            n, fell, wrap = await self.step()
            seen = [e for e in self.events_at(n, fell) if e[4] == SCRUB]
            want = [] if status == OK else [(bank, status, row, field, SCRUB)]
            assert seen == want, f"scrub of bank {bank} row {row} field {field}: {seen}, want {want}"
            if wrap:
                wraps.append(index)
        return wraps


def flips_of(case, width):
    """Bits to flip for a single or double error, spread over the word."""
    if case == "single":
        return [width - 2]
    return [1, width - 1]


async def fill(b, rows, seed):
    """Write every field of the shadow bank with a pattern."""
    for row in rows:
        mask = (row * 0x2F5 + seed * 0x1357) & ((1 << (b.n + 1)) - 1)
        proto = (row + seed) & 7
        await b.write(row, MASK, mask)
        await b.write(row, PROTO, proto)


def published_rows(b, first, last):
    return [(n, s, r, e) for n, s, r, e in b.published if first <= n <= last]


async def check_slot(b, start, k):
    """Check the published row and the row-use event of slot k of the master
    epoch that starts internally in cycle `start`."""
    internal = start + k * DTS
    row_value, event = b.tables.use(b.active, k)
    await b.goto(max(b.cycle() + 1, internal + LEAD + 1))
    seen = published_rows(b, internal + LEAD, internal + LEAD)
    assert seen == [(internal + LEAD, k, row_value, int(k == 0))], \
        f"slot {k} at {internal}: published {seen}, want row {row_value:#x}"
    uses = [e for e in b.events_at(internal) if e[4] == USE]
    want = [] if event is None else [event]
    assert uses == want, f"slot {k} at {internal}: row-use events {uses}, want {want}"


async def epoch(b, start):
    for k in range(CTS):
        await check_slot(b, start, k)


@cocotb.test()
async def sweep_and_window_fields(dut):
    b = Bench(dut)
    await b.start(wait_ready=False)
    await b.goto(b.release + 10)
    assert b.sig("sch_ready") == 0
    # a write during the sweep is ignored
    dut.sch_row.value = 5
    dut.sch_wdata.value = (1 << (b.n + 4)) - 1
    dut.sch_wmask.value = (1 << (b.n + 4)) - 1
    dut.sch_write.value = 1
    await b.goto(b.release + 11)
    dut.sch_write.value = 0
    dut.sch_wmask.value = 0
    await b.goto(b.release + SWEEP - 1)
    assert b.sig("sch_ready") == 0
    await b.goto(b.release + SWEEP)
    assert b.sig("sch_ready") == 1 and b.sig("active_bank") == 0
    for row in range(ROWS):
        for field in (MASK, PROTO):
            assert await b.expect_read(row, field, f"swept row {row}") == OK
    await fill(b, range(ROWS), 3)
    for row in (0, 1, 31, 63):
        for field in (MASK, PROTO):
            await b.expect_read(row, field, f"row {row} field {field}")
    # one field written leaves the other
    await b.write(7, MASK, 0)
    await b.expect_read(7, PROTO, "protocol field kept")
    assert b.events == []


@cocotb.test()
async def timeline_during_sweep(dut):
    """Master mode from the second cycle after reset: slot 0 uses the reset
    row 0, and row 1 is fetched only after the sweep (checker), as zero."""
    b = Bench(dut)
    await b.start(wait_ready=False)
    m = b.release + 2
    await b.goto(m)
    dut.cfg_master.value = 1
    await b.goto(b.release + SWEEP)
    assert b.sig("sch_ready") == 1
    for k in range(2):
        await check_slot(b, m, k)
    assert published_rows(b, m + LEAD, m + LEAD + DTS) == [
        (m + LEAD, 0, 0, 1), (m + LEAD + DTS, 1, 0, 0)]
    assert b.events == []


@cocotb.test()
async def code_words_as_specified(dut):
    """Stored words bit for bit: per bank the mask code word, then the
    protocol code word above it, bank 1 in the upper half of the RAM word."""
    b = Bench(dut)
    await b.start()
    storage = dut.u_bank.u_ram.g_model.storage_reg
    mask_w, proto_w = (code_width(w) for w in b.tables.width)
    bank_w = mask_w + proto_w
    for row, (mask, proto) in enumerate([(1, 0), (0x15, 5), ((1 << (b.n + 1)) - 1, 7), (0, 2)]):
        await b.write(row, MASK, mask)
        await b.write(row, PROTO, proto)
        await b.goto(b.cycle() + 1)
        word = int(storage[row].value)
        bank1 = word >> bank_w
        assert word & ((1 << bank_w) - 1) == 0, f"row {row}: bank 0 not zero"
        assert bank1 & ((1 << mask_w) - 1) == encode(mask, b.n + 1), f"row {row}: mask code word"
        assert bank1 >> mask_w == encode(proto, 3), f"row {row}: protocol code word"
    assert b.events == []


@cocotb.test()
async def injection_in_both_fields_and_banks(dut):
    b = Bench(dut)
    await b.start()
    m = b.cycle() + 5
    await b.goto(m)
    dut.cfg_master.value = 1
    for bank_round in range(2):
        for field in (MASK, PROTO):
            width = code_width(b.tables.width[field])
            for case in ("single", "double"):
                row = 10 + 4 * field + (case == "double")
                await b.write(row, field, 5 + row)
                await b.write(row, field, 5 + row, flips=flips_of(case, width))
                status = await b.expect_read(row, field, f"{case} in field {field}")
                assert status == (FIXED if case == "single" else BAD)
                await b.expect_read(row, 1 - field, "other field clean")
        # a bit outside the word and a double on one bit flip nothing
        await b.write(20, PROTO, 3, flips=[code_width(3)])
        await b.write(21, MASK, 9, flips=[4, 4])
        assert await b.expect_read(20, PROTO, "outside the word") == OK
        assert await b.expect_read(21, MASK, "same bit twice") == OK
        if bank_round == 0:
            now = b.cycle()
            next_epoch = m + ((now - m) // (CTS * DTS) + 1) * CTS * DTS
            await b.swap(next_epoch)
    assert len(b.taken) == 2 * (2 * 2 + 2)


async def swap_then_master(b):
    """Swap the banks while unsynchronized, so that bank 1 is active, and enter
    master mode; returns the cycle in which master mode is entered."""
    await b.goto(b.cycle() + 2)
    b.dut.swap_req.value = 1
    await b.goto(b.cycle() + 1)
    b.dut.swap_req.value = 0
    m = b.cycle() + 5
    await b.goto(m)
    b.dut.cfg_master.value = 1
    b.active = 1
    return m

@cocotb.test()
async def row_use_corrected_and_closed(dut):
    b = Bench(dut)
    await b.start()
    await fill(b, range(CTS), 1)
    # slot 1 corrected, slot 2 closed by the protocol field, slot 3 by the
    # mask, row 0 corrected in the mask
    await b.write(1, MASK, 0x15, flips=[3])
    await b.write(2, PROTO, 5, flips=[0, 6])
    await b.write(3, MASK, 0x7, flips=[2, 9])
    await b.write(0, MASK, 0x3, flips=[0])
    m = await swap_then_master(b)
    for e in range(2):
        await epoch(b, m + e * CTS * DTS)
    assert b.sig("active_bank") == 1


@cocotb.test()
async def row_zero_of_active_bank_uncorrectable(dut):
    """Row 0 of the active bank closes slot 0 of every epoch. The repair
    sequence of the specification (schedule written into the shadow bank,
    swap, bad row written again) clears it, and a scrub pass then finds no
    error."""
    b = Bench(dut)
    await b.start()
    await fill(b, range(CTS), 2)
    await b.write(0, PROTO, 2, flips=[1, 2])
    m = await swap_then_master(b)
    await epoch(b, m)
    await epoch(b, m + CTS * DTS)

    # repair sequence
    await fill(b, range(CTS), 2)
    await b.swap(m + 2 * CTS * DTS)
    await epoch(b, m + 2 * CTS * DTS)
    await b.write(0, PROTO, 2)
    await b.expect_read(0, PROTO, "old active row 0 rewritten")
    await b.swap(m + 3 * CTS * DTS)
    await epoch(b, m + 3 * CTS * DTS)
    assert b.tables.use(b.active, 0)[1] is None

    # after the repair a full scrub pass finds nothing
    assert all(b.tables.read(bank, row, field)[1] == OK
               for bank in range(2) for row in range(ROWS) for field in (MASK, PROTO))
    assert await b.scrub_pass() == [2 * ROWS * 2 - 1]
    assert not [e for _, e in b.events if e[4] == SCRUB]


@cocotb.test()
async def double_errors_in_both_fields(dut):
    """A row with both fields uncorrectable reports the mask first. After the
    mask is written the protocol field still reports, and writing it repairs."""
    b = Bench(dut)
    await b.start()
    row = 2
    await b.write(row, MASK, 0x11, flips=[0, 1])
    await b.write(row, PROTO, 2, flips=[0, 1])
    await b.expect_read(row, MASK, "mask bad")
    await b.expect_read(row, PROTO, "protocol bad")
    value, event = b.tables.use(1, row)
    assert value == 0 and event == (1, BAD, row, MASK, USE)
    await b.write(row, MASK, 0x11)
    await b.expect_read(row, MASK, "mask repaired")
    await b.expect_read(row, PROTO, "protocol still bad")
    value, event = b.tables.use(1, row)
    assert value == 0 and event == (1, BAD, row, PROTO, USE)

    # row use of that row in the active bank
    await fill(b, [r for r in range(CTS) if r != row], 4)
    m = await swap_then_master(b)
    await epoch(b, m)
    # protocol repaired through a swap and a rewrite
    await fill(b, range(CTS), 4)
    await b.swap(m + CTS * DTS)
    await b.write(row, MASK, 0x11)
    await b.write(row, PROTO, 2)
    await b.expect_read(row, PROTO, "protocol repaired")
    await b.swap(m + 2 * CTS * DTS)
    await epoch(b, m + 2 * CTS * DTS)
    assert b.tables.use(b.active, row) == (b.tables.row_of(0x11, 2), None)


@cocotb.test()
async def scrub_pass_repairs_held_rows(dut):
    """Single errors in held rows of the active bank are repaired within one
    pass, and the next row uses find them clean; double errors stay."""
    b = Bench(dut)
    await b.start()
    await fill(b, range(ROWS), 5)
    await b.write(0, MASK, 0x0A, flips=[4])
    await b.write(1, PROTO, 3, flips=[6])
    await b.write(2, MASK, 0x06, flips=[0, 5])
    await b.write(40, PROTO, 1, flips=[2])
    m = await swap_then_master(b)
    await b.goto(m + 2)
    # errors in the new shadow bank too
    await b.write(63, PROTO, 4, flips=[1])
    await b.write(62, MASK, 0x1, flips=[1, 3])
    await epoch(b, m)
    # bank 0 and row 0 of bank 1 before the next epoch start, row 1 of bank 1
    # while it is the prefetched row
    start = m + CTS * DTS
    assert await b.scrub_pass(0, 2 * ROWS + 2) == []
    assert b.cycle() < start
    await b.goto(start + 10)
    assert b.dut.u_bank.ahead_row_reg.value == 1
    wraps = await b.scrub_pass(2 * ROWS + 2, 2 * ROWS - 2)
    assert wraps == [2 * ROWS * 2 - 1], f"scrub_wrap after steps {wraps}"
    assert b.cycle() < start + DTS
    assert b.tables.use(1, 0)[1] is None and b.tables.use(1, 1)[1] is None
    for k in range(CTS):
        await check_slot(b, start, k)
    assert b.tables.use(1, 2)[1] is not None
    await b.expect_read(63, PROTO, "shadow row repaired")
    await b.expect_read(62, MASK, "shadow double error left")
    # a second pass finds only the double errors
    wraps = await b.scrub_pass()
    assert wraps == [2 * ROWS * 2 - 1]


@cocotb.test()
async def write_back_dropped_at_every_offset(dut):
    """A window write of the scrubbed word, or of the other field of its row,
    at each offset from the step: the word ends as written, and the scrubber
    reports what it read."""
    b = Bench(dut)
    await b.start()
    # bank 1 is the shadow bank, so the scrubber is moved there first
    await b.scrub_pass(words=2 * ROWS)
    index = 2 * ROWS
    for offset in range(7):
        for same in (True, False):
            bank, row, field = index >> 7, index >> 1 & 63, index & 1
            await b.write(row, field, 2 + offset, flips=[1])
            await b.write(row, 1 - field, 1)
            assert b.tables.read(bank, row, field)[1] == FIXED
            target = field if same else 1 - field
            new = 5 + offset
            n = b.cycle() + 3
            await b.goto(n)
            dut.scrub_step.value = 1
            if offset == 0:
                await b.write(row, target, new, cycle=n)
            await b.goto(n + 1)
            dut.scrub_step.value = 0
            if offset:
                await b.write(row, target, new, cycle=n + offset)
            while b.sig("scrub_busy"):
                assert b.cycle() < n + 40, "scrub step does not finish"
                await b.goto(b.cycle() + 1)
            # the read is in the first cycle after the step without a window
            # write; a corrected word is written back unless the window wrote
            # the same field after the read
            write_cycle = n + offset
            read_cycle = n + 2 if write_cycle == n + 1 else n + 1
            read_new = same and write_cycle < read_cycle
            events = [e for e in b.events_at(n, b.cycle()) if e[4] == SCRUB]
            if read_new:
                assert events == [], f"offset {offset}: scrub read the new word: {events}"
            else:
                assert events == [(bank, FIXED, row, field, SCRUB)], f"offset {offset}: {events}"
                b.tables.scrub(bank, row, field)
            await b.expect_read(row, field, f"offset {offset} same {same}")
            await b.expect_read(row, 1 - field, f"offset {offset} same {same}, other field")
            index += 1


@cocotb.test()
async def read_event_delayed_by_row_use(dut):
    """A window read event on the bank a row use reports in the same cycle
    comes one cycle later."""
    b = Bench(dut)
    await b.start()
    await b.write(0, MASK, 0x3, flips=[2])
    await b.write(9, PROTO, 1, flips=[0, 3])
    await b.goto(b.cycle() + 2)
    m = b.cycle() + 10
    await b.goto(m)
    dut.cfg_master.value = 1
    # swap at the next epoch start, when row 0 comes from bank 1
    await b.goto(m + 100)
    dut.swap_req.value = 1
    await b.goto(m + 101)
    dut.swap_req.value = 0
    e = m + CTS * DTS
    value, err, n = await b.read(9, PROTO, cycle=e - 1)
    assert err == 1 and value == 0
    await b.goto(e + 3)
    assert b.events_at(e) == [(1, FIXED, 0, MASK, USE)], b.events_at(e)
    assert b.events_at(e + 1) == [(1, BAD, 9, PROTO, WINDOW)], b.events_at(e - 2, e + 3)
    b.active = 1
