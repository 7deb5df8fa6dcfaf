from cocotb.triggers import FallingEdge, RisingEdge

from sywmodel import REGS
from sywmodel.ecc import (
    CLASS,
    COUNTER_NAMES,
    IRQ_CORRECTED,
    IRQ_UNCORRECTABLE,
    MASK,
    PROTOCOL,
    class_groups,
    class_word,
    with_class_word,
)

ECC_IRQ = IRQ_CORRECTED | IRQ_UNCORRECTABLE
ECC_LOG_BITS = 0x7FFFF


def sched_address(row, which):
    if which == MASK:
        return REGS.SCHED_MASK(row)
    if which == PROTOCOL:
        return REGS.SCHED_PROTO(row)
    return REGS.SCHED_CLASS(row, which - CLASS)


async def port_mode(tb, port, guard=False, fail_open=False, per_protocol=False, la_two=False,
                    tc_rx=True, tc_tx=True):
    value = (
        guard * REGS.PORT_CTRL_GUARD_EN
        | fail_open * REGS.PORT_CTRL_FAIL_OPEN
        | tc_rx * REGS.PORT_CTRL_TC_RX_EN
        | tc_tx * REGS.PORT_CTRL_TC_TX_EN
        | per_protocol * REGS.PORT_CTRL_PER_PROTOCOL
        | la_two * REGS.PORT_CTRL_LA_TWO
    )
    await tb.write(REGS.PORT_CTRL(port), value)
    tb.tcode.rx_enable[port] = tc_rx
    tb.tcode.tx_enable[port] = tc_tx


async def set_guard_class(tb, identifier, klass, valid=True):
    await tb.write(REGS.GMAP(identifier), klass & 3 | valid * REGS.GMAP_VALID)


async def class_counters(tb, links):
    """Per-link CLASS and UNCLASSIFIED counters and the two global ones."""
    values = {
        "GUARD_CLASS": await tb.read(REGS.GCNT(REGS.GCNT_GUARD_CLASS)),
        "GUARD_UNCLASSIFIED": await tb.read(REGS.GCNT(REGS.GCNT_GUARD_UNCLASSIFIED)),
    }
    for link in links:
        values[("CLASS", link)] = await tb.read(REGS.PCNT_CLASS(link))
        values[("UNCLASSIFIED", link)] = await tb.read(REGS.PCNT_UNCLASSIFIED(link))
    return values


async def clear_class_counters(tb, links):
    await tb.write(REGS.GCNT(REGS.GCNT_GUARD_CLASS), 0)
    await tb.write(REGS.GCNT(REGS.GCNT_GUARD_UNCLASSIFIED), 0)
    for link in links:
        await tb.write(REGS.PCNT_CLASS(link), 0)
        await tb.write(REGS.PCNT_UNCLASSIFIED(link), 0)


# raw bus access

async def apb_access(tb, address, value=None):
    """One APB access driven here, so that a pslverr completion is seen and
    the setup phase falls in a chosen cycle. Returns (prdata, pslverr, the
    cycle in which the access completed)."""
    dut = tb.dut
    dut.s_apb_paddr.value = address
    dut.s_apb_pwrite.value = value is not None
    dut.s_apb_pwdata.value = 0 if value is None else value & 0xFFFFFFFF
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_pprot.value = 0
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if int(dut.s_apb_pready.value):
            break
    else:
        raise AssertionError(f"APB access to {address:#06x} never completed")
    data = int(dut.s_apb_prdata.value)
    error = bool(int(dut.s_apb_pslverr.value))
    await RisingEdge(dut.clk)
    done = tb.cycle
    # the APB host drives pwrite only for its writes, so a write left on the
    # bus here would turn its next read into a write
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_pwdata.value = 0
    dut.s_apb_paddr.value = 0
    return data, error, done


# checks against the model

async def counter_errors(tb, label):
    errors = []
    want = tb.protection.counter_values()
    for number, name in COUNTER_NAMES.items():
        seen = await tb.read(REGS.GCNT(number))
        if seen != want[name]:
            errors.append(f"{label}: counter {name} {seen}, model {want[name]}")
    return errors


async def log_irq_errors(tb, label, irq_bits=ECC_IRQ):
    errors = []
    log = await tb.read(REGS.ECC_LOG)
    if log & ECC_LOG_BITS != tb.protection.log:
        errors.append(f"{label}: ECC_LOG {log:#06x}, model {tb.protection.log:#06x}")
    irq = await tb.read(REGS.IRQ_STATUS)
    if irq & irq_bits != tb.protection.irq & irq_bits:
        errors.append(f"{label}: IRQ_STATUS {irq:#x} under {irq_bits:#x}, model {tb.protection.irq & irq_bits:#x}")
    return errors


async def clear_log_irq(tb):
    await tb.write(REGS.ECC_LOG, 1)
    await tb.write(REGS.IRQ_STATUS, 0xFFFFFFFF)
    tb.protection.clear_log()
    tb.protection.irq = 0


async def clear_ecc(tb):
    """Only the table error counters, the log and the interrupt bits, which
    takes a few cycles where clearing every counter takes hundreds."""
    for number in COUNTER_NAMES:
        await tb.write(REGS.GCNT(number), 0)
        tb.protection.counters.pop(number, None)
    await clear_log_irq(tb)


async def clear_all(tb):
    await tb.clear_counters()
    tb.protection.counters = {}
    tb.protection.port_spills = {}
    await clear_log_irq(tb)


async def route_read_errors(tb, address, label):
    """Window read through copy 3 against the model: the word, or pslverr
    and zero for an uncorrectable word."""
    data, error, _ = await apb_access(tb, REGS.ROUTE(address))
    failed = tb.protection.window_read_route(address)
    entry = tb.router.entry(address)
    want = 0 if failed else entry.word()
    if error != failed or data != want:
        return [f"{label}: read of entry {address}: {data:#010x} pslverr {int(error)},"
                f" model {want:#010x} pslverr {int(failed)}"]
    return []


async def sched_read_errors(tb, banks, row, which, label):
    data, error, _ = await apb_access(tb, sched_address(row, which))
    failed = tb.protection.window_read_sched(row, which)
    want = 0 if failed else banks.field(banks.shadow, row, which)
    if error != failed or data != want:
        return [f"{label}: read of row {row} field {which}: {data:#x} pslverr {int(error)},"
                f" model {want:#x} pslverr {int(failed)}"]
    return []


async def inject_errors(tb, label):
    value = await tb.read(REGS.ECC_INJECT)
    if value != tb.protection.injection.value:
        return [f"{label}: ECC_INJECT reads {value:#x}, model {tb.protection.injection.value:#x}"]
    return []


# schedule banks

class Banks:
    """Row contents of both physical banks as the test wrote them. Class
    bits are kept per row with link l in bits 4l-1 to 4l-4."""

    def __init__(self, tb):
        self.tb = tb
        self.rows = {0: [(0, 0)] * 64, 1: [(0, 0)] * 64}
        self.classes = {0: [0] * 64, 1: [0] * 64}

    @property
    def shadow(self):
        return 1 - self.tb.protection.active_bank

    @property
    def active(self):
        return self.tb.protection.active_bank

    def field(self, bank, row, which):
        if which >= CLASS:
            return class_word(self.classes[bank][row], which - CLASS, self.tb.n)
        return self.rows[bank][row][which]

    def value(self, bank, row):
        allowed, protocol = self.rows[bank][row]
        return allowed | protocol << self.tb.local_port

    def effective(self, bank, row):
        return self.tb.protection.effective_row(bank, row, self.value(bank, row))

    def effective_classes(self, bank, row):
        return self.tb.protection.effective_classes(bank, row, self.classes[bank][row])

    async def write(self, row, which, value, inject=None):
        tb = self.tb
        if inject is not None:
            await tb.inject(inject)
        await tb.write(sched_address(row, which), value)
        if which >= CLASS:
            classes = self.classes[self.shadow][row]
            self.classes[self.shadow][row] = with_class_word(classes, which - CLASS, value, tb.n)
        else:
            fields = list(self.rows[self.shadow][row])
            fields[which] = value
            self.rows[self.shadow][row] = tuple(fields)
        tb.protection.sched_write(row, which)

    async def write_classes(self, row, classes):
        for group in range(class_groups(self.tb.n)):
            await self.write(row, CLASS + group, class_word(classes, group, self.tb.n))

    async def write_all(self, rows):
        for row, (allowed, protocol) in enumerate(rows):
            await self.write(row, MASK, allowed)
            await self.write(row, PROTOCOL, protocol)

    async def swap(self, limit=40000):
        """Swap request, then SWAP_PENDING polled until it falls."""
        tb = self.tb
        await tb.write(REGS.SWAP, 1)
        start = tb.cycle
        while tb.cycle - start < limit:
            if not await tb.read(REGS.STATUS) & REGS.STATUS_SWAP_PENDING:
                tb.protection.swap()
                return True
            await tb.clocks(50)
        return False


async def status_bank_errors(tb, label):
    status = await tb.read(REGS.STATUS)
    bank = int(bool(status & REGS.STATUS_ACTIVE_BANK))
    if bank != tb.protection.active_bank:
        return [f"{label}: STATUS.ACTIVE_BANK {bank}, model {tb.protection.active_bank}"]
    return []


async def scrub_passes(tb, passes, interval, limit_factor=3):
    """Runs the scrubber until SCRUB_PASS has advanced by `passes`. Returns
    the cycles each pass took."""
    start = await tb.read(REGS.SCRUB_PASS)
    steps = tb.protection.pass_steps
    limit = (passes + 1) * steps * interval * limit_factor
    begin = tb.cycle
    marks = []
    last = start
    while tb.cycle - begin < limit:
        await tb.clocks(max(16, interval * 8))
        value = await tb.read(REGS.SCRUB_PASS)
        if value != last:
            marks += [tb.cycle] * ((value - last) & 0xFFFFFFFF)
            last = value
        if (value - start) & 0xFFFFFFFF >= passes:
            break
    return last, marks
