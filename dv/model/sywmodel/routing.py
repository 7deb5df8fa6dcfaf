from dataclasses import dataclass, field

EOP = 0x100
EEP = 0x101

LOGICAL_FIRST = 32


@dataclass
class RouteEntry:
    mask: int = 0
    delete: bool = False
    distribution: bool = False
    valid: bool = False

    @classmethod
    def from_word(cls, word, ports):
        return cls(
            mask=word & ((1 << ports) - 1),
            delete=bool(word >> 28 & 1),
            distribution=bool(word >> 29 & 1),
            valid=bool(word >> 31 & 1),
        )

    def word(self):
        return self.mask | self.delete << 28 | self.distribution << 29 | self.valid << 31


@dataclass
class RouteResult:
    kind: str
    ports: tuple = ()
    delete: bool = False
    reason: str = ""

    @property
    def spilled(self):
        return self.kind == "spill"


def mask_ports(mask):
    return tuple(p + 1 for p in range(mask.bit_length()) if mask >> p & 1)


def ports_mask(ports):
    mask = 0
    for p in ports:
        mask |= 1 << (p - 1)
    return mask


@dataclass
class Router:
    """Routing decisions of the router, from the leading character alone."""

    n_links: int
    table: dict = field(default_factory=dict)
    allowed: dict = field(default_factory=dict)
    protection: object = None

    @property
    def ports(self):
        return self.n_links + 2

    @property
    def local_port(self):
        return self.n_links + 1

    @property
    def tunnel_port(self):
        return self.n_links + 2

    @property
    def all_mask(self):
        return (1 << self.ports) - 1

    def allowed_mask(self, source):
        return self.allowed.get(source, self.all_mask)

    def entry(self, address):
        return self.table.get(address, RouteEntry())

    def set_entry(self, address, mask, delete=False, distribution=False, valid=True):
        self.table[address] = RouteEntry(mask & self.all_mask, delete, distribution, valid)

    def running_ports(self, links_running, tunnel_on):
        ports = {p + 1 for p in range(self.n_links) if links_running >> p & 1}
        ports.add(self.local_port)
        if tunnel_on:
            ports.add(self.tunnel_port)
        return ports

    def route(self, source, address, running=None):
        """Route a leading character.

        `running` is the set of running ports at lookup time. It decides only
        between group-adaptive and no running member."""
        if running is None:
            running = set(range(1, self.ports + 1))
        allowed = self.allowed_mask(source)
        if address == 0 or (self.ports < address < LOGICAL_FIRST):
            return RouteResult("spill", reason="address")
        if address < LOGICAL_FIRST:
            if not allowed >> (address - 1) & 1:
                return RouteResult("spill", reason="denied")
            return RouteResult("unicast", (address,), True)
        if self.protection is not None:
            status = self.protection.lookup(source, address)
            if status == "unready":
                return RouteResult("spill", reason="unmapped")
            if status == "uncorrectable":
                self.protection.table_spill(source)
                return RouteResult("spill", reason="table")
        entry = self.entry(address)
        if not entry.valid or entry.mask == 0:
            return RouteResult("spill", reason="unmapped")
        if entry.mask & ~allowed:
            return RouteResult("spill", reason="denied")
        members = mask_ports(entry.mask)
        if entry.distribution:
            return RouteResult("distribution", members, entry.delete)
        if len(members) == 1:
            return RouteResult("unicast", members, entry.delete)
        if not any(p in running for p in members):
            return RouteResult("spill", reason="no_member")
        return RouteResult("group", members, entry.delete)

    def output_chars(self, chars, result):
        """Data characters as they leave the router."""
        return list(chars[1:]) if result.delete else list(chars)


SPILL_COUNTERS = {
    "address": "SPILL_ADDR",
    "unmapped": "SPILL_UNMAPPED",
    "denied": "SPILL_DENIED",
    "no_member": "SPILL_NO_MEMBER",
    "timeout": "SPILL_TIMEOUT",
    "window": "SPILL_WINDOW",
    "table": "SPILL_TABLE",
}
