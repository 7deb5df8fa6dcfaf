from dataclasses import dataclass, field

ROUTING = 0
SCHEDULE = 1
MASK = 0
PROTOCOL = 1
CLASS = 2
PROTOCOL_BITS = 3
CLASS_WORD_BITS = 24
LINKS_PER_GROUP = 6
CLASS_BITS = 4
COPIES = 4
LINKS_PER_COPY = 8
LOCAL_COPY = 3
ROUTE_FIRST = 32
ROUTE_ENTRIES = 224
ROWS = 64
SWEEP_CYCLES = 224

FOUND_USE = 0
FOUND_WINDOW = 1
FOUND_SCRUB = 2

SPILL_TABLE = 35
RX_SPILL_TABLE = 36


def route_corrected(copy):
    return 37 + copy


def route_uncorrectable(copy):
    return 41 + copy


def sched_corrected(bank):
    return 45 + bank


def sched_uncorrectable(bank):
    return 47 + bank


COUNTER_NAMES = {SPILL_TABLE: "SPILL_TABLE", RX_SPILL_TABLE: "RX_SPILL_TABLE"}
for _unit in range(COPIES):
    COUNTER_NAMES[route_corrected(_unit)] = f"ECC_ROUTE_CORRECTED_{_unit}"
    COUNTER_NAMES[route_uncorrectable(_unit)] = f"ECC_ROUTE_UNCORRECTABLE_{_unit}"
for _unit in range(2):
    COUNTER_NAMES[sched_corrected(_unit)] = f"ECC_SCHED_CORRECTED_{_unit}"
    COUNTER_NAMES[sched_uncorrectable(_unit)] = f"ECC_SCHED_UNCORRECTABLE_{_unit}"

IRQ_CORRECTED = 1 << 16
IRQ_UNCORRECTABLE = 1 << 17
IRQ_SPILL = 1 << 0


# code

def hamming_bits(k):
    r = 1
    while (1 << r) < k + r + 1:
        r += 1
    return r


def code_width(k):
    return k + hamming_bits(k) + 1


def data_positions(k):
    positions = []
    position = 3
    while len(positions) < k:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def parity(value):
    return bin(value).count("1") & 1


def encode(data, k):
    r = hamming_bits(k)
    positions = data_positions(k)
    word = data & ((1 << k) - 1)
    for j in range(r):
        bit = 0
        for i, position in enumerate(positions):
            if position >> j & 1:
                bit ^= word >> i & 1
        word |= bit << (k + j)
    return word | parity(word) << (k + r)


def decode(word, k):
    """(status, data) of a code word: ok, corrected or uncorrectable."""
    r = hamming_bits(k)
    positions = data_positions(k)
    data = word & ((1 << k) - 1)
    syndrome = 0
    for j in range(r):
        bit = word >> (k + j) & 1
        for i, position in enumerate(positions):
            if position >> j & 1:
                bit ^= data >> i & 1
        syndrome |= bit << j
    odd = parity(word & ((1 << code_width(k)) - 1))
    if not syndrome and not odd:
        return "ok", data
    if not odd:
        return "uncorrectable", None
    if syndrome == 0 or not syndrome & (syndrome - 1):
        return "corrected", data
    if syndrome in positions:
        return "corrected", data ^ 1 << positions.index(syndrome)
    return "uncorrectable", None


def status_of(flips):
    return ("ok", "corrected")[len(flips)] if len(flips) < 2 else "uncorrectable"


def flip_set(bits, width):
    """Bits a list of flips leaves inverted in a word of `width` bits. A bit
    past the word is dropped and a bit named twice is flipped back."""
    flipped = set()
    for bit in bits:
        if bit < width:
            flipped ^= {bit}
    return frozenset(flipped)


# data layout

def routing_data_bits(n_links):
    return n_links + 5


def mask_data_bits(n_links):
    return n_links + 1


def routing_data(word, n_links):
    ports = n_links + 2
    mask = word & ((1 << ports) - 1)
    return mask | (word >> 28 & 1) << ports | (word >> 29 & 1) << ports + 1 | (word >> 31 & 1) << ports + 2


def routing_word(data, n_links):
    ports = n_links + 2
    mask = data & ((1 << ports) - 1)
    return mask | (data >> ports & 1) << 28 | (data >> ports + 1 & 1) << 29 | (data >> ports + 2 & 1) << 31


def class_groups(n_links):
    return (n_links + LINKS_PER_GROUP - 1) // LINKS_PER_GROUP


def class_field(group):
    return CLASS + group


def row_fields(n_links):
    """Code words of a schedule row in the order a row use names them."""
    return [MASK, PROTOCOL] + [class_field(g) for g in range(class_groups(n_links))]


def class_links_mask(n_links):
    """Class bits of a row that exist, link l in bits 4l-1 to 4l-4."""
    return (1 << CLASS_BITS * n_links) - 1


def class_word(classes, group, n_links):
    """Window value of class mask word `group` from the class bits of a row."""
    word_bits = (1 << CLASS_WORD_BITS) - 1
    return (classes & class_links_mask(n_links)) >> CLASS_WORD_BITS * group & word_bits


def with_class_word(classes, group, word, n_links):
    """Class bits of a row after a window write of word `group`. Bits of
    links above `n_links` are not stored."""
    shift = CLASS_WORD_BITS * group
    word_bits = (1 << CLASS_WORD_BITS) - 1
    classes &= ~(word_bits << shift)
    return (classes | (word & word_bits) << shift) & class_links_mask(n_links)


def link_classes(classes, link):
    return classes >> CLASS_BITS * (link - 1) & (1 << CLASS_BITS) - 1


def routing_copies(n_links):
    return [c for c in range(3) if LINKS_PER_COPY * c < n_links] + [LOCAL_COPY]


def routing_copy(source, n_links):
    if 1 <= source <= n_links:
        return (source - 1) // LINKS_PER_COPY
    return LOCAL_COPY


# injection register

@dataclass
class Injection:
    value: int = 0

    WRITABLE = 0x3F3F37

    def write(self, value):
        self.value = value & self.WRITABLE

    @property
    def armed(self):
        return bool(self.value & 1)

    @property
    def store(self):
        return self.value >> 2 & 1

    @property
    def copy(self):
        return self.value >> 4 & 3

    def flips(self, width):
        bit_a = self.value >> 8 & 0x3F
        bit_b = self.value >> 16 & 0x3F
        return flip_set([bit_a] + ([bit_b] if self.value & 2 else []), width)

    def disarm(self):
        self.value &= ~1


def inject_value(bit_a, bit_b=None, schedule=False, copy=0, arm=True):
    value = arm | schedule << 2 | (copy & 3) << 4 | (bit_a & 0x3F) << 8
    if bit_b is not None:
        value |= 2 | (bit_b & 0x3F) << 16
    return value


# the protected stores

@dataclass(frozen=True)
class WordKey:
    store: int
    unit: int
    index: int
    field: int = MASK


@dataclass
class Finding:
    key: WordKey
    status: str
    found: int

    def priority(self):
        key = self.key
        return (self.status != "uncorrectable", key.store, key.unit, self.found, key.field)

    def log_value(self):
        key = self.key
        return (
            1
            | (self.status == "uncorrectable") << 1
            | key.store << 2
            | (key.unit & 3) << 3
            | (key.store == SCHEDULE and key.field == PROTOCOL) << 5
            | self.found << 6
            | (key.index & 0xFF) << 8
            | (key.field & 7 if key.store == SCHEDULE else 0) << 16
        )


@dataclass
class TableProtection:
    """Code word state of the routing copies and schedule banks as the bit
    positions flipped in each word, with the counters, log and interrupt
    bits the errors raise.

    The data itself stays with the router and slot models. A window write
    stores a fresh code word, so it sets the word's flips to the injected
    ones or none."""

    n_links: int
    ready: bool = True
    active_bank: int = 0
    flips: dict = field(default_factory=dict)
    counters: dict = field(default_factory=dict)
    port_spills: dict = field(default_factory=dict)
    log: int = 0
    irq: int = 0
    scrub_passes: int = 0
    injection: Injection = field(default_factory=Injection)

    @property
    def copies(self):
        return routing_copies(self.n_links)

    @property
    def groups(self):
        return class_groups(self.n_links)

    def width(self, key):
        if key.store == ROUTING:
            return code_width(routing_data_bits(self.n_links))
        if key.field == MASK:
            return code_width(mask_data_bits(self.n_links))
        if key.field == PROTOCOL:
            return code_width(PROTOCOL_BITS)
        return code_width(CLASS_WORD_BITS)

    def class_word_mapped(self, group):
        return 0 <= group < self.groups

    def status(self, key):
        return status_of(self.flips.get(key, frozenset()))

    def bad_words(self):
        return {key: status_of(f) for key, f in self.flips.items() if f}

    # reset and sweep
    def reset(self):
        self.ready = False
        self.active_bank = 0
        self.counters = {}
        self.port_spills = {}
        self.log = 0
        self.irq = 0
        self.scrub_passes = 0
        self.injection = Injection()

    def sweep(self):
        self.flips = {}
        self.ready = True

    # window writes
    def write_inject(self, value):
        self.injection.write(value)

    def route_write(self, address):
        injection = self.injection
        planted = injection.armed and injection.store == ROUTING
        for copy in self.copies:
            key = WordKey(ROUTING, copy, address)
            flips = frozenset()
            if planted and copy == injection.copy:
                flips = injection.flips(self.width(key))
            self._store(key, flips)
        if planted:
            injection.disarm()

    def sched_write(self, row, which):
        key = WordKey(SCHEDULE, 1 - self.active_bank, row, which)
        injection = self.injection
        flips = frozenset()
        if injection.armed and injection.store == SCHEDULE:
            flips = injection.flips(self.width(key))
            injection.disarm()
        self._store(key, flips)

    def _store(self, key, flips):
        if flips:
            self.flips[key] = flips
        else:
            self.flips.pop(key, None)

    def swap(self):
        self.active_bank ^= 1

    # reads
    def record(self, findings):
        """Counts, interrupt bits and log of the errors found in one cycle.
        The log considers only the first of them by priority."""
        for finding in findings:
            key = finding.key
            uncorrectable = finding.status == "uncorrectable"
            if key.store == ROUTING:
                number = route_uncorrectable(key.unit) if uncorrectable else route_corrected(key.unit)
            else:
                number = sched_uncorrectable(key.unit) if uncorrectable else sched_corrected(key.unit)
            self.count(number)
            self.irq |= IRQ_UNCORRECTABLE if uncorrectable else IRQ_CORRECTED
        if not findings:
            return
        first = min(findings, key=Finding.priority)
        if not self.log & 1 or (first.status == "uncorrectable" and not self.log >> 1 & 1):
            self.log = first.log_value()

    def read(self, key, found):
        status = self.status(key)
        if status != "ok":
            self.record([Finding(key, status, found)])
        return status

    def count(self, number, n=1):
        self.counters[number] = self.counters.get(number, 0) + n

    def clear_log(self):
        self.log = 0

    def lookup(self, source, address):
        """Status of a routing lookup: unready (answered as unmapped without
        a read), ok, corrected or uncorrectable."""
        if not self.ready:
            return "unready"
        key = WordKey(ROUTING, routing_copy(source, self.n_links), address)
        return self.read(key, FOUND_USE)

    def table_spill(self, source):
        tunnel = self.n_links + 2
        self.count(RX_SPILL_TABLE if source == tunnel else SPILL_TABLE)
        self.port_spills[source] = self.port_spills.get(source, 0) + 1
        self.irq |= IRQ_SPILL

    def window_read_route(self, address):
        """True when the read completes with pslverr (and reads zero)."""
        return self.read(WordKey(ROUTING, LOCAL_COPY, address), FOUND_WINDOW) == "uncorrectable"

    def window_read_sched(self, row, which):
        key = WordKey(SCHEDULE, 1 - self.active_bank, row, which)
        return self.read(key, FOUND_WINDOW) == "uncorrectable"

    def row_status(self, bank, row, fields=None):
        fields = row_fields(self.n_links) if fields is None else fields
        statuses = {self.status(WordKey(SCHEDULE, bank, row, f)) for f in fields}
        for status in ("uncorrectable", "corrected"):
            if status in statuses:
                return status
        return "ok"

    def row_use(self, row, bank=None):
        """A row of the active bank taken into use. Every word of the row is
        decoded and at most one event is counted, uncorrectable if any word
        is. The log names the first word of that kind in the order allowed
        mask, protocol field, class mask words."""
        bank = self.active_bank if bank is None else bank
        status = self.row_status(bank, row)
        if status == "ok":
            return status
        for which in row_fields(self.n_links):
            key = WordKey(SCHEDULE, bank, row, which)
            if self.status(key) == status:
                self.record([Finding(key, status, FOUND_USE)])
                break
        return status

    def effective_row(self, bank, row, value):
        """Row value (mask, protocol field above it) the slot engine uses.
        A bad class mask word leaves it alone."""
        return 0 if self.row_status(bank, row, (MASK, PROTOCOL)) == "uncorrectable" else value

    def effective_classes(self, bank, row, classes):
        """Class bits of a row as the slot engine uses them: the links of an
        uncorrectable class mask word read zero, and every link does when
        the allowed mask or the protocol field is uncorrectable."""
        if self.row_status(bank, row, (MASK, PROTOCOL)) == "uncorrectable":
            return 0
        for group in range(self.groups):
            if self.status(WordKey(SCHEDULE, bank, row, class_field(group))) == "uncorrectable":
                classes &= ~(((1 << CLASS_WORD_BITS) - 1) << CLASS_WORD_BITS * group)
        return classes & class_links_mask(self.n_links)

    # scrubber
    def scrub_order(self):
        order = []
        for copy in self.copies:
            order += [WordKey(ROUTING, copy, a) for a in range(ROUTE_FIRST, ROUTE_FIRST + ROUTE_ENTRIES)]
        for bank in (0, 1):
            for row in range(ROWS):
                order += [WordKey(SCHEDULE, bank, row, f) for f in row_fields(self.n_links)]
        return order

    @property
    def pass_steps(self):
        return ROUTE_ENTRIES * len(self.copies) + 2 * ROWS * (2 + self.groups)

    def scrub_step(self, key, rewritten=False):
        """One scrub read. A corrected word is written back unless a window
        write to the same word came after the read (`rewritten`)."""
        status = self.read(key, FOUND_SCRUB)
        if status == "corrected" and not rewritten:
            self.flips.pop(key, None)
        return status

    def scrub_pass(self):
        for key in self.scrub_order():
            self.scrub_step(key)
        self.scrub_passes += 1

    def counter_values(self):
        return {COUNTER_NAMES[n]: self.counters.get(n, 0) for n in COUNTER_NAMES}


def scrub_race(write_cycle, read_cycle):
    """A window write and a scrub step on one word holding a single error.
    Returns the corrected errors the scrub counts and whether the word ends
    as the window wrote it. A write before the read leaves nothing to find.
    A later one either drops the write-back or overwrites it."""
    return (0 if write_cycle < read_cycle else 1), True
