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

# code words of a row: allowed mask, protocol field, then class mask word g
# as CLASS + g, numbered as in ECC_LOG.WORD
MASK, PROTO, CLASS = 0, 1, 2
CLASS_WORD_BITS = 24
GROUP_LINKS = 6
USE, WINDOW, SCRUB = 0, 1, 2
OK, FIXED, BAD = "ok", "corrected", "uncorrectable"


class Tables:
    """Both banks as stored code words, and what each access must report."""

    def __init__(self, n_links):
        self.n = n_links
        self.groups = (n_links + GROUP_LINKS - 1) // GROUP_LINKS
        self.words = CLASS + self.groups
        self.width = [n_links + 1, 3] + [CLASS_WORD_BITS] * self.groups
        self.code = [[[0] * self.words for _ in range(ROWS)] for _ in range(2)]

    def links(self, word):
        """Links 0-based whose class masks class word `word` holds."""
        first = GROUP_LINKS * (word - CLASS)
        return range(first, min(first + GROUP_LINKS, self.n))

    def kept_bits(self, word):
        """Data bits that a window write stores: a class word drops the links
        above N_LINKS."""
        if word < CLASS:
            return (1 << self.width[word]) - 1
        return (1 << 4 * len(self.links(word))) - 1

    def field_of(self, row_value, word):
        return row_value >> (0 if word == MASK else self.n + 1) & ((1 << self.width[word]) - 1)

    def row_of(self, mask, proto):
        return mask | proto << (self.n + 1)

    def write(self, bank, row, word, data, flips=()):
        data &= self.kept_bits(word)
        code = encode(data, self.width[word])
        for bit in flip_set(flips, code_width(self.width[word])):
            code ^= 1 << bit
        self.code[bank][row][word] = code

    def read(self, bank, row, word):
        """(data, status) of a stored word, data zero when uncorrectable."""
        status, data = decode(self.code[bank][row][word], self.width[word])
        return (0 if data is None else data), status

    def use(self, bank, row):
        """Published row, published class masks and the one event of a row
        use, or None."""
        reads = [self.read(bank, row, word) for word in range(self.words)]
        statuses = [status for _, status in reads]
        closed = BAD in statuses[:CLASS]
        value = 0 if closed else self.row_of(reads[MASK][0], reads[PROTO][0])
        classes = 0
        if not closed:
            for word in range(CLASS, self.words):
                data, status = reads[word]
                if status != BAD:
                    first = self.links(word)[0]
                    classes |= (data & self.kept_bits(word)) << 4 * first
        for kind in (BAD, FIXED):
            if kind in statuses:
                return value, classes, (bank, kind, row, statuses.index(kind), USE)
        return value, classes, None

    def scrub(self, bank, row, word):
        data, status = self.read(bank, row, word)
        if status == FIXED:
            self.code[bank][row][word] = encode(data, self.width[word])
        return status

    def position(self, index):
        """(bank, row, word) of scrub step `index` of a pass of the schedule."""
        return index // (ROWS * self.words), index // self.words % ROWS, index % self.words

    @property
    def pass_steps(self):
        return 2 * ROWS * self.words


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
        d.cfg_backbone.value = 0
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
            words = int(d.ecc_field.value)
            found = int(d.ecc_found.value)
            for b in range(2):
                if corrected >> b & 1 or bad >> b & 1:
                    assert not (corrected >> b & 1 and bad >> b & 1), f"two kinds at {n}"
                    kind = BAD if bad >> b & 1 else FIXED
                    self.events.append((n, (b, kind, rows >> 6 * b & 63, words >> 3 * b & 7,
                                            found >> 2 * b & 3)))
            if int(d.slot_start.value):
                self.published.append((n, int(d.slot_index.value), int(d.row_cur.value),
                                       int(d.row_cur_class.value), int(d.epoch_start.value)))
            if int(d.inj_taken.value):
                self.taken.append(n)

    def select(self, word):
        """sch_wmask and sch_class_sel naming one word."""
        if word == MASK:
            return (1 << (self.n + 1)) - 1, 0
        if word == PROTO:
            return 7 << (self.n + 1), 0
        return 0, 1 << (word - CLASS)

    def class_slice(self, word, value):
        return value >> CLASS_WORD_BITS * (word - CLASS) & ((1 << CLASS_WORD_BITS) - 1)

    async def write(self, row, word, data, flips=None, cycle=None):
        """Window write of one word of the shadow bank, with an armed error."""
        d = self.dut
        n = self.cycle() if cycle is None else cycle
        await self.goto(n)
        data &= (1 << self.tables.width[word]) - 1
        wmask, class_sel = self.select(word)
        d.sch_row.value = row
        if word < CLASS:
            d.sch_wdata.value = data << (0 if word == MASK else self.n + 1)
        else:
            # the port holds only the links that exist
            wide = data << CLASS_WORD_BITS * (word - CLASS)
            d.sch_class_wdata.value = wide & ((1 << 4 * self.n) - 1)
        d.sch_wmask.value = wmask
        d.sch_class_sel.value = class_sel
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
        d.sch_class_sel.value = 0
        if flips is not None:
            assert self.taken and self.taken[-1] == n, f"inj_taken with the write in cycle {n}"
        if int(d.sch_ready.value):
            self.tables.write(1 - self.active, row, word, data, flips or [])
        return n

    async def read(self, row, word, cycle=None):
        """Window read of one word; (data, err, cycle of the read). Class mask
        words outside the one named must read zero."""
        d = self.dut
        n = self.cycle() if cycle is None else cycle
        await self.goto(n)
        wmask, class_sel = self.select(word)
        d.sch_row.value = row
        d.sch_wmask.value = wmask
        d.sch_class_sel.value = class_sel
        d.sch_read.value = 1
        await self.goto(n + 1)
        d.sch_read.value = 0
        d.sch_wmask.value = 0
        d.sch_class_sel.value = 0
        await FallingEdge(d.clk)
        await ReadOnly()
        classes = int(d.sch_class_rdata.value)
        if word < CLASS:
            value = self.tables.field_of(int(d.sch_rdata.value), word)
            others = classes
        else:
            value = self.class_slice(word, classes)
            others = classes & ~(((1 << CLASS_WORD_BITS) - 1) << CLASS_WORD_BITS * (word - CLASS))
        err = int(d.sch_err.value)
        await self.goto(n + 2)
        assert others == 0, f"row {row} word {word}: class words not named read {others:#x}"
        return value, err, n

    async def expect_read(self, row, word, label):
        """Read a word and compare data, error flag and event with the model."""
        bank = 1 - self.active
        data, status = self.tables.read(bank, row, word)
        value, err, n = await self.read(row, word)
        assert err == int(status == BAD), f"{label}: sch_err {err}, model {status}"
        assert value == data, f"{label}: read {value:#x}, model {data:#x}"
        seen = self.events_at(n + 1)
        want = [] if status == OK else [(bank, status, row, word, WINDOW)]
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

    async def scrub_pass(self, first=0, words=None):
        """Scrub `words` words in order from step `first` and check each event
        with the model."""
        words = self.tables.pass_steps if words is None else words
        wraps = []
        for index in range(first, first + words):
            bank, row, word = self.tables.position(index % self.tables.pass_steps)
            status = self.tables.scrub(bank, row, word)
            n, fell, wrap = await self.step()
            seen = [e for e in self.events_at(n, fell) if e[4] == SCRUB]
            want = [] if status == OK else [(bank, status, row, word, SCRUB)]
            assert seen == want, f"scrub of bank {bank} row {row} word {word}: {seen}, want {want}"
            if wrap:
                wraps.append(index)
        return wraps


def flips_of(case, width):
    """Bits to flip for a single or double error, spread over the word."""
    if case == "single":
        return [width - 2]
    return [1, width - 1]


def class_pattern(b, row, word, seed):
    return (row * 0x9E3779 + word * 0x5A5A5 + seed * 0x13579B) & b.tables.kept_bits(word)


async def fill(b, rows, seed):
    """Write every word of the shadow bank with a pattern."""
    for row in rows:
        mask = (row * 0x2F5 + seed * 0x1357) & ((1 << (b.n + 1)) - 1)
        proto = (row + seed) & 7
        await b.write(row, MASK, mask)
        await b.write(row, PROTO, proto)
        for word in range(CLASS, b.tables.words):
            await b.write(row, word, class_pattern(b, row, word, seed))


def published_rows(b, first, last):
    return [p for p in b.published if first <= p[0] <= last]


async def check_slot(b, start, k):
    """Check the published row, its class masks and the row-use event of slot
    k of the master epoch that starts internally in cycle `start`."""
    internal = start + k * DTS
    row_value, classes, event = b.tables.use(b.active, k)
    await b.goto(max(b.cycle() + 1, internal + LEAD + 1))
    seen = published_rows(b, internal + LEAD, internal + LEAD)
    want = [(internal + LEAD, k, row_value, classes, int(k == 0))]
    assert seen == want, f"slot {k} at {internal}: published {seen}, want {want}"
    uses = [e for e in b.events_at(internal) if e[4] == USE]
    want = [] if event is None else [event]
    assert uses == want, f"slot {k} at {internal}: row-use events {uses}, want {want}"


async def epoch(b, start, cts=CTS):
    for k in range(cts):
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
    dut.sch_class_wdata.value = (1 << 4 * b.n) - 1
    dut.sch_class_sel.value = (1 << b.tables.groups) - 1
    dut.sch_write.value = 1
    await b.goto(b.release + 11)
    dut.sch_write.value = 0
    dut.sch_wmask.value = 0
    dut.sch_class_sel.value = 0
    await b.goto(b.release + SWEEP - 1)
    assert b.sig("sch_ready") == 0
    await b.goto(b.release + SWEEP)
    assert b.sig("sch_ready") == 1 and b.sig("active_bank") == 0
    for row in range(ROWS):
        for word in range(b.tables.words):
            assert await b.expect_read(row, word, f"swept row {row}") == OK
    await fill(b, range(ROWS), 3)
    for row in (0, 1, 31, 63):
        for word in range(b.tables.words):
            await b.expect_read(row, word, f"row {row} word {word}")
    # one word written leaves the others
    await b.write(7, MASK, 0)
    await b.write(8, CLASS, 0)
    for word in range(b.tables.words):
        await b.expect_read(7, word, f"row 7 word {word} after a mask write")
        await b.expect_read(8, word, f"row 8 word {word} after a class word write")
    assert b.events == []


@cocotb.test()
async def class_words_of_every_group(dut):
    """Every class mask word written alone and read back, its neighbours in
    the row kept, and the links above N_LINKS not stored."""
    b = Bench(dut)
    await b.start()
    groups = b.tables.groups
    for row in (3, 40):
        await b.write(row, MASK, 0x5)
        await b.write(row, PROTO, 6)
        for word in range(CLASS, b.tables.words):
            await b.write(row, word, (1 << CLASS_WORD_BITS) - 1)
        for word in range(b.tables.words):
            await b.expect_read(row, word, f"row {row} word {word} all ones")
        for word in range(CLASS, b.tables.words):
            await b.write(row, word, 0x111111 * (word - CLASS + 1))
            for other in range(b.tables.words):
                await b.expect_read(row, other, f"row {row} word {other} after word {word}")
    last = CLASS + groups - 1
    value, _, _ = await b.read(3, last)
    assert value == b.tables.kept_bits(last) & 0x111111 * groups, f"last class word read {value:#x}"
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
        (m + LEAD, 0, 0, 0, 1), (m + LEAD + DTS, 1, 0, 0, 0)]
    assert b.events == []


@cocotb.test()
async def code_words_as_specified(dut):
    """Stored words bit for bit: per bank the mask code word, the protocol code
    word above it and the class mask code words above that, bank 1 in the
    upper half of the RAM word."""
    b = Bench(dut)
    await b.start()
    storage = dut.u_bank.u_ram.g_model.storage_reg
    widths = [code_width(w) for w in b.tables.width]
    bank_w = sum(widths)
    full = (1 << CLASS_WORD_BITS) - 1
    for row, (mask, proto, classes) in enumerate([(1, 0, 0x000001), (0x15, 5, 0x80C0A5),
                                                  ((1 << (b.n + 1)) - 1, 7, full), (0, 2, 0x5A5A5A)]):
        await b.write(row, MASK, mask)
        await b.write(row, PROTO, proto)
        for word in range(CLASS, b.tables.words):
            await b.write(row, word, classes ^ (word - CLASS))
        await b.goto(b.cycle() + 1)
        stored = int(storage[row].value)
        bank1 = stored >> bank_w
        assert stored & ((1 << bank_w) - 1) == 0, f"row {row}: bank 0 not zero"
        assert stored >> 2 * bank_w == 0, f"row {row}: bits above both banks"
        datas = [mask, proto] + [(classes ^ (word - CLASS)) & b.tables.kept_bits(word)
                                 for word in range(CLASS, b.tables.words)]
        offset = 0
        for word, data in enumerate(datas):
            got = bank1 >> offset & ((1 << widths[word]) - 1)
            assert got == encode(data, b.tables.width[word]), f"row {row}: code word {word} {got:#x}"
            offset += widths[word]
    assert b.events == []


@cocotb.test()
async def injection_in_every_word_and_bank(dut):
    b = Bench(dut)
    await b.start()
    m = b.cycle() + 5
    await b.goto(m)
    dut.cfg_master.value = 1
    words = b.tables.words
    for bank_round in range(2):
        for word in range(words):
            width = code_width(b.tables.width[word])
            for case in ("single", "double"):
                row = 10 + 2 * word + (case == "double")
                await b.write(row, word, 5 + row)
                await b.write(row, word, 5 + row, flips=flips_of(case, width))
                status = await b.expect_read(row, word, f"{case} in word {word}")
                assert status == (FIXED if case == "single" else BAD)
                for other in range(words):
                    if other != word:
                        await b.expect_read(row, other, f"word {other} beside a {case} in {word}")
        # a bit outside the word and a double on one bit flip nothing
        row = 10 + 2 * words
        await b.write(row, PROTO, 3, flips=[code_width(3)])
        await b.write(row + 1, MASK, 9, flips=[4, 4])
        await b.write(row + 2, CLASS, 0x30, flips=[code_width(CLASS_WORD_BITS)])
        await b.write(row + 3, words - 1, 0x21, flips=[7, 7])
        assert await b.expect_read(row, PROTO, "outside the word") == OK
        assert await b.expect_read(row + 1, MASK, "same bit twice") == OK
        assert await b.expect_read(row + 2, CLASS, "outside the class word") == OK
        assert await b.expect_read(row + 3, words - 1, "same class word bit twice") == OK
        if bank_round == 0:
            now = b.cycle()
            next_epoch = m + ((now - m) // (CTS * DTS) + 1) * CTS * DTS
            await b.swap(next_epoch)
    assert len(b.taken) == 2 * (2 * words + 4)


@cocotb.test()
async def spare_class_bits(dut):
    """Flips in the data bits of links above N_LINKS: one is corrected and two
    are uncorrectable, like any other bit of the word."""
    b = Bench(dut)
    await b.start()
    last = b.tables.words - 1
    spare = 4 * len(b.tables.links(last))
    if spare == CLASS_WORD_BITS:
        dut._log.info("no spare class bits at %d links", b.n)
        return
    await b.write(5, last, 0xFFF, flips=[spare])
    await b.write(6, last, 0xABC, flips=[spare, CLASS_WORD_BITS - 1])
    assert await b.expect_read(5, last, "spare bit flipped") == FIXED
    assert await b.expect_read(6, last, "two spare bits flipped") == BAD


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
async def class_word_errors_at_row_use(dut):
    """An uncorrectable class mask word zeroes the classes of its own links
    only, while the allowed mask, the protocol field and the other class words
    are used as decoded. The event names the first word of the reported kind
    in the order mask, protocol field, class words. Row 0 is used from its
    held copy at the epoch start and the others from the row fetched ahead."""
    b = Bench(dut)
    await b.start()
    words = b.tables.words
    last = words - 1
    width = code_width(CLASS_WORD_BITS)
    rows = 2 * (words - CLASS) + 5
    dut.cfg_cts.value = rows
    await fill(b, range(rows), 6)
    row = 0
    # each class word uncorrectable, then each corrected, one a row
    for word in range(CLASS, words):
        await b.write(row, word, class_pattern(b, row, word, 6), flips=[2, width - 3])
        await b.write(row + 1, word, class_pattern(b, row + 1, word, 6), flips=[width - 4])
        row += 2
    # a corrected mask before an uncorrectable class word: the class word
    await b.write(row, MASK, 0x9, flips=[1])
    await b.write(row, last, class_pattern(b, row, last, 6), flips=[0, 5])
    # an uncorrectable protocol field and class word: the protocol field
    await b.write(row + 1, PROTO, 4, flips=[0, 1])
    await b.write(row + 1, CLASS, class_pattern(b, row + 1, CLASS, 6), flips=[3, 4])
    # two uncorrectable class words: the lower one, and both closed
    await b.write(row + 2, CLASS, class_pattern(b, row + 2, CLASS, 6), flips=[8, 9])
    await b.write(row + 2, last, class_pattern(b, row + 2, last, 6), flips=[10, 11])
    # a corrected class word beside a corrected mask: the mask
    await b.write(row + 3, last, class_pattern(b, row + 3, last, 6), flips=[12])
    await b.write(row + 3, MASK, 0x6, flips=[2])
    # the last row is clean
    events = [b.tables.use(1, k)[2] for k in range(rows)]
    assert all(events[:-1]) and events[-1] is None
    m = await swap_then_master(b)
    for e in range(2):
        await epoch(b, m + e * rows * DTS, rows)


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
    assert b.tables.use(b.active, 0)[2] is None

    # after the repair a full scrub pass finds nothing
    assert all(b.tables.read(bank, row, word)[1] == OK
               for bank in range(2) for row in range(ROWS) for word in range(b.tables.words))
    assert await b.scrub_pass() == [b.tables.pass_steps - 1]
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
    value, _, event = b.tables.use(1, row)
    assert value == 0 and event == (1, BAD, row, MASK, USE)
    await b.write(row, MASK, 0x11)
    await b.expect_read(row, MASK, "mask repaired")
    await b.expect_read(row, PROTO, "protocol still bad")
    value, _, event = b.tables.use(1, row)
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
    for word in range(CLASS, b.tables.words):
        await b.write(row, word, 0)
    await b.expect_read(row, PROTO, "protocol repaired")
    await b.swap(m + 2 * CTS * DTS)
    await epoch(b, m + 2 * CTS * DTS)
    assert b.tables.use(b.active, row) == (b.tables.row_of(0x11, 2), 0, None)


@cocotb.test()
async def scrub_pass_repairs_held_rows(dut):
    """Single errors in held rows of the active bank, class mask words among
    them, are repaired within one pass, and the next row uses find them
    clean; double errors stay."""
    b = Bench(dut)
    await b.start()
    words = b.tables.words
    last = words - 1
    await fill(b, range(ROWS), 5)
    await b.write(0, MASK, 0x0A, flips=[4])
    await b.write(0, last, class_pattern(b, 0, last, 5), flips=[11])
    await b.write(1, PROTO, 3, flips=[6])
    await b.write(1, CLASS, class_pattern(b, 1, CLASS, 5), flips=[27])
    await b.write(2, MASK, 0x06, flips=[0, 5])
    await b.write(3, last, class_pattern(b, 3, last, 5), flips=[0, 29])
    await b.write(40, PROTO, 1, flips=[2])
    await b.write(41, last, class_pattern(b, 41, last, 5), flips=[1])
    m = await swap_then_master(b)
    await b.goto(m + 2)
    # errors in the new shadow bank too
    await b.write(63, PROTO, 4, flips=[1])
    await b.write(62, MASK, 0x1, flips=[1, 3])
    await b.write(61, CLASS, 0x3, flips=[20])
    await check_slot(b, m, 0)
    # bank 0, then row 0 of bank 1 before the next epoch start
    start = m + CTS * DTS
    assert await b.scrub_pass(0, ROWS * words) == []
    for k in range(1, CTS):
        await check_slot(b, m, k)
    assert await b.scrub_pass(ROWS * words, words) == []
    assert b.cycle() < start, "scrub of row 0 ran past the epoch start"
    # row 1 of bank 1 while it is the prefetched row
    await b.goto(start + 10)
    assert b.dut.u_bank.ahead_row_reg.value == 1
    assert await b.scrub_pass((ROWS + 1) * words, words) == []
    assert b.cycle() < start + DTS, "scrub of row 1 ran past the start of slot 1"
    assert b.tables.use(1, 0)[2] is None and b.tables.use(1, 1)[2] is None
    for k in range(CTS):
        await check_slot(b, start, k)
    wraps = await b.scrub_pass((ROWS + 2) * words, (ROWS - 2) * words)
    assert wraps == [b.tables.pass_steps - 1], f"scrub_wrap after steps {wraps}"
    assert b.tables.use(1, 2)[2] is not None and b.tables.use(1, 3)[2] is not None
    await b.expect_read(63, PROTO, "shadow row repaired")
    await b.expect_read(61, CLASS, "shadow class word repaired")
    await b.expect_read(62, MASK, "shadow double error left")
    # a second pass finds only the double errors
    wraps = await b.scrub_pass()
    assert wraps == [b.tables.pass_steps - 1]


@cocotb.test()
async def scrub_pass_length(dut):
    """A pass has 128 x (2 + G) steps, wrap only after the last, and the next
    pass starts again at bank 0 row 0 with the allowed mask."""
    b = Bench(dut)
    await b.start()
    steps = b.tables.pass_steps
    assert steps == 128 * (2 + b.tables.groups)
    dut._log.info("schedule scrub pass of %d steps at %d links", steps, b.n)
    # errors in the first and the last word of bank 1, the shadow bank
    await b.write(0, MASK, 1, flips=[0])
    await b.write(ROWS - 1, b.tables.words - 1, 2, flips=[5])
    wraps = await b.scrub_pass(0, steps + 1)
    assert wraps == [steps - 1], f"wrap after steps {wraps}"
    scrubbed = [e for _, e in b.events if e[4] == SCRUB]
    assert scrubbed == [(1, FIXED, 0, MASK, SCRUB), (1, FIXED, ROWS - 1, b.tables.words - 1, SCRUB)], scrubbed


@cocotb.test()
async def write_back_dropped_at_every_offset(dut):
    """A window write of the scrubbed word, or of the next word of its row,
    at each offset from the step: the word ends as written, and the scrubber
    reports what it read."""
    b = Bench(dut)
    await b.start()
    words = b.tables.words
    # bank 1 is the shadow bank, so the scrubber is moved there first
    await b.scrub_pass(words=ROWS * words)
    index = ROWS * words
    for offset in range(7):
        for same in (True, False):
            bank, row, word = b.tables.position(index)
            other = (word + 1) % words
            await b.write(row, word, 2 + offset, flips=[1])
            await b.write(row, other, 1)
            assert b.tables.read(bank, row, word)[1] == FIXED
            target = word if same else other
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
            # the same word after the read
            write_cycle = n + offset
            read_cycle = n + 2 if write_cycle == n + 1 else n + 1
            read_new = same and write_cycle < read_cycle
            events = [e for e in b.events_at(n, b.cycle()) if e[4] == SCRUB]
            if read_new:
                assert events == [], f"offset {offset}: scrub read the new word: {events}"
            else:
                assert events == [(bank, FIXED, row, word, SCRUB)], f"offset {offset}: {events}"
                b.tables.scrub(bank, row, word)
            await b.expect_read(row, word, f"offset {offset} same {same}")
            await b.expect_read(row, other, f"offset {offset} same {same}, next word")
            index += 1


@cocotb.test()
async def read_event_delayed_by_row_use(dut):
    """A window read event on the bank a row use reports in the same cycle
    comes one cycle later."""
    b = Bench(dut)
    await b.start()
    await b.write(0, MASK, 0x3, flips=[2])
    await b.write(9, PROTO, 1, flips=[0, 3])
    await b.write(9, CLASS, 0x7, flips=[4, 9])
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
    value, err, n = await b.read(9, CLASS, cycle=e - 1)
    assert err == 1 and value == 0
    await b.goto(e + 3)
    assert b.events_at(e) == [(1, FIXED, 0, MASK, USE)], b.events_at(e)
    assert b.events_at(e + 1) == [(1, BAD, 9, CLASS, WINDOW)], b.events_at(e - 2, e + 3)
    b.active = 1
